# Mamey-DMC

Mamey-DMC is a two-channel LPDDR5-class memory controller in Verilog-2005.
Four AXI4 ports (CPU cluster 128 bits, NPU 256 bits, camera and display 128
bits, audio island 64 bits) feed two x16 channels at up to 4,800 MT/s on a
600 MHz controller clock. Registers sit on APB4, and each channel ends at a
command-level PHY interface with one command slot per cycle. Every timing
value and mode-register address is loaded by software into one of four timing
sets, each with a shadow and a committed copy.

## Block diagram

```
 AXI port 0..3                                   channel 0..1
 +-----------+   +---------+   +---------+   +--------------------------------+   PHY
 | port      |-->| hazard  |-->| QoS     |-->| txn queue -> scheduler S1/S2   |--> command slot
 | front end |   | tracker |   | arbiter |   |      bank timing engine        |
 | addr map  |   +---------+   +---------+   |  refresh  power  calibration   |
 | wr buffer |<------------- write data read at launch ------ PHY interface   |--> write data
 | rd return |<------------- read data into reorder buffer ---     unit      |<-- read data
 +-----------+                               +--------------------------------+
        APB4 -> register block (timing sets) -> frequency-change sequencer --> PHY and clock manager handshakes
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/mdc.f`, include files in `rtl/include/` |
| `dv/` | testbench: unit testbenches (`dv/unit/`), top-level harness and models (`dv/tb/`), tests (`dv/tests/`), bound checkers (`dv/checkers/`), formal (`dv/formal/`), Murphi models (`dv/model/`), mutant table (`dv/mutants/`) |
| `doc/` | interface specification, design description, design review |
| `syn/` | OpenROAD flow configuration, SDC and report scripts |
| `sw/` | C register header `mdc_regs.h` |
| `scripts/` | test runner and mutant script |

## Building and testing

The test command, which CI runs, is

```
make ci
```

It runs, as jobs shared out over the machine's cores by
`scripts/run_tests.sh`: `make lint` (Verilator -Wall and slang), `make elab`
(Yosys elaboration with latch, loop and driver checks), every task of
`make formal` (SymbiYosys), every unit testbench and every listed top-level
test on fixed seeds, and every row of the mutant table, then one count of
the whole table that fails on any open row. The tests run once, on
models built with line and branch coverage, and `scripts/coverage.py` then
checks the coverage figures of `make coverage` on that data, so `make ci`
also fails on a missed coverage figure. Tests listed in
`dv/known_failures.txt` still run, and their failure is printed as known.
`make model`, `make synth`, `make pnr` and `make gate` run outside CI.

A single command runs everything CI runs. It needs Verilator 5, slang, Yosys
with `read_slang`, GNU make and a C++ compiler on PATH, and uses ccache when it
is installed. `make model` also needs the Debian package `rumur`, and
`make synth` and `make pnr` need the OpenROAD flow scripts at `$FLOW_HOME`.
`make synth DESIGN=<module>` synthesizes one unit with the same configuration
and SDC.

`make pnr` lays out the design unit by unit from the same configuration and
SDC, one run per line of `syn/pnr_runs.txt`, because the whole block is far
over 40,000 cells; `make pnr-report` prints the table of the runs made. The
transaction queue is laid out at 16 entries and the scheduler at 8 (parameter
overrides `DEPTH` and `IDX_W`), and the hazard tracker at 4 waiting reads per
port (`RD_DEPTH`), against 48 and 16 in the product. The port front end
(about 75,000 cells) is laid out through its units with the parameters of
port 0: the address split, the read command FIFO, the read return path, the
write buffer and the write response unit, so its own glue has no run. The
channel wrapper and the top level have no run, because they hold every other
unit (about 160,000 and 650,000 cells). Port and `rst_n` delays are referred
to the register clocks once the clock tree is built, with the insertion
spread of each corner, and hold is timed with 20 ps of clock uncertainty
against 50 ps for setup (Design Description, section 9.1). Hold into the
register-file macros is repaired on global-route parasitics with 30 ps more
uncertainty at their clock pins, which is taken off before routing, so
sign-off uses the SDC's figures (`syn/macro_hold.tcl`).
`make gate` runs the X-start reset check on `mdc_top` in Icarus and the
top-level tests `smoke` and `refresh_pb` in Verilator, on flop models of its
own, with twelve units replaced by netlists that `make gate-netlists`
synthesizes and flattens: `mdc_timing`, `mdc_refresh`, `mdc_power`,
`mdc_calib`, `mdc_phy_if`, `mdc_hazard`, `mdc_qos_arb`, `mdc_tick`,
`mdc_txq`, `mdc_port_fe`, `mdc_regs` and `mdc_sched`. A unit whose instances
set parameters gets one netlist per parameter set of `syn/gate_params.txt`
(four for the port front end) inside a shell that checks the instance's
parameters (Design Description, section 9.4). The full `mdc_top` netlist is
used in neither check.

## Features

The features below are built and run in the tests of this source.

- Four AXI4 slave ports (128, 256, 128 and 64 bits) with INCR, WRAP and FIXED
  bursts up to 256 beats, narrow and unaligned transfers, byte strobes, DECERR
  at or above capacity, SLVERR for illegal bursts and an early write response.
- Cross-port same-address ordering through a per-channel hazard tracker, and
  a per-channel QoS arbiter with token buckets, display urgency and aging.
- Register-selected address map with XOR bank hashing, up to 16 Gb per channel.
- Per-channel 48-entry transaction queue with dependency and age matrices, and
  a two-stage scheduler with row-hit first, read and write batching, open,
  closed and adaptive page policy, starvation and urgency overrides.
- Bank timing engine with per-bank, per-group and channel-wide counters and an
  exact next-cycle legality for every command, including the command in the
  slot register.
- PHY interface unit with write-data launch at the programmed delay, read
  capture behind an input register with window check and out-of-step
  recovery. Every PHY and clock-manager handshake input is registered at the
  block boundary.
- All-bank and per-bank refresh with postponement, pull-in and MR4 polling,
  with one tick source that follows time across set-point switches, the
  all-bank refreshes of both channels issued in the same cycle, and status
  bits with interrupts for programming that cannot meet every deadline
  (REF_UNMET) or guarantee progress of queued traffic (PROG_UNMET).
- Frequency-change sequencer for both channels with held commits, refused
  second requests, a hardware overhead counter (SWITCH_CYC) and device
  initialization from the boot set point. A recovery handshake with each PHY
  brings the devices to a known state from any state a reset can leave them
  in (banks open, power-down, self-refresh, mid-switch, mid-refresh).
- Power-down and self-refresh on idle time that only traffic restarts, so
  self-refresh is reached at every set point, held off by chunks waiting at
  the ports and by pending urgent display reads, ZQ calibration, retraining
  and PHY update handshakes.
- APB4 register block with four timing sets, each with a shadow and a
  committed copy, status, interrupts and per-channel event counters.

The specification is `doc/interface.rst`. The C register header is
`sw/mdc_regs.h`.

## Measured results

The figures below were measured by the top-level tests at the top set point
(600 MHz). The throughput tests program a read window of two cycles (RWIN 1)
there. Each throughput target is measured with per-bank refresh at the
nominal rate and with refresh off, and counts as met only on the refresh-on
figure. The PHY model returns every read burst of a run at one offset inside
its read window, as a trained PHY does: at the start of the window in
`top-perf_*` and at its end in `top-perf_*_late`. Each test runs on traffic
seeds 1 and 2 (`make top-NAME`, and `make test`). The throughput tests
program AMAP0 0x00100A02 and AMAP1 0x03020908, so the channel changes every
128 bytes and consecutive 128-byte blocks of a channel rotate through the
bank groups. The mix also programs SCHED0 0x200C1020 (write batches from 32
to 16 write entries) and the adaptive page policy.

| Target | Requirement | Refresh on, seed 1 / 2, window start and end | Refresh off, seed 1 / 2, window start and end | Make targets | Result |
|---|---|---|---|---|---|
| Sequential read, NPU port over both channels | at least 27.2 bytes per cycle (85%) | 31.90 on all four (99.7%) | 31.73 on all four (99.2%) | `top-perf_seq_npu_ref`, `top-perf_seq_npu` and their `_late` copies | met |
| Sequential read, CPU port over one channel | at least 13.6 bytes per cycle (85%) | 15.91 at the start and 15.92 at the end of the window (99.4% or more) | 15.87 on all four (99.2%) | `top-perf_seq_cpu_ref`, `top-perf_seq_cpu` and their `_late` copies | met |
| Four-port random mix, two reads per write, half row hits | at least 20.8 bytes per cycle (65%) | 22.81 / 22.86 at the start, 22.95 / 22.84 at the end (71.2% or more) | 23.17 / 23.40 at the start, 23.18 / 22.88 at the end | `top-perf_mix_ref`, `top-perf_mix` and their `_late` copies | met |

The mix prints each channel's data-bus cycles by class and the buffer table
described in the verification plan (section 2.4). In the refresh-on mix on
seed 1 with the offset at the start of the window, channel 0 moved data in
72.6% of the window and lost 10.4% to CA occupancy (a column command waiting
for the command bus after an ACT), 8.2% to write-to-read turnaround, 3.5% to
tCCD_L, 2.9% to row-command timing and the rest in classes under 1.3% each.
Its 1,054 ACT, 2,904 column commands, 263 PRE and 29 other commands took
66.3% of the command slots, 0.91 slots per data cycle.

| Target | Requirement | Measured | Make target | Result |
|---|---|---|---|---|
| Set-point switch overhead (Interface Specification, section 13.3) | at most 64 cycles | worst 17 cycles over 10 back-to-back switches, 15 over all 12 ordered pairs, 11 with refresh postponed to its limit, 8 in the single switch | `top-fsp_back_to_back`, `top-fsp_all_pairs`, `top-fsp_ref_postponed`, `top-fsp_switch` | met |
| Directed back-to-back pattern set on the first legal cycle | at least 98% | 100% (91 of 91) in the rule-group set; 98.26% (9,987 of 10,164) in the full set over both bank organizations, both channels, set points 0 and 3, the maintenance commands and the sequencer's commands | `top-perf_b2b`, `top-perf_b2b_full` | met |

The sequencer's unit test (`make unit-fsp_seq`) measured a worst overhead of
22 cycles over its switches (seeds 1 to 3), and checks on each channel that
every command of a switch after its PREA is presented on its first legal
cycle, or two cycles after the sequencer's previous command where the
timing rules allow it sooner. SWITCH_CYC
is compared with the testbench's own count on every switch of the top-level
tests.

The checks below are run by `make ci`, except the models, synthesis and
layout, which run outside CI (`make model`, `make synth`, `make pnr`).

| Check | Result |
|---|---|
| Timing engine never releases a command early, across swaps of the active set (SymbiYosys, abc pdr) | ACT, PRE and PREA, column commands, REFPB and REFAB, MR and ZQ, power-down and self-refresh proved unbounded at 3-bit counters (power group also at 4 bits), with the set allowed to change at every swap point; BMC of every output to depth 16 (`make formal`) |
| No command while the sequencer holds a PHY in a frequency change | proved unbounded for 2 and 3 channels, BMC to depth 40 |
| Read return: every read completes exactly once, in AXI ID order | whole bursts and held responses proved unbounded (abc pdr); the other six properties bounded, no failure to depth 12 (64-bit port, 4 transactions, 4 slots per channel) |
| Transaction queue: no entry lost or duplicated, same-address accesses with a write leave in arrival order | proved unbounded at 4 entries |
| Hazard tracker: the same for chunks | bounded, no failure to depth 11 at full pool size |
| Progress: a request issues within 24 cycles of its starvation limit | bounded, no failure to depth 30, with every command legal; the service bound of the Interface Specification, section 11.6, is also checked by a concurrent assertion in every top-level test (`mdc_progress_chk`) |
| Reset-value mutants M19, M33 and M60 equivalent to the design | proved unbounded by miters from reset with `rst_n` free (`make formal-reset_equiv_m19`, `make formal-reset_equiv_m33`, `make formal-reset_equiv_m60`) |
| Ordering message model and scheduler pipeline model (rumur, `make model`) | no error, no deadlock (824,304 and 259,818 states); the pipeline model departs from the scheduler at the points listed in `dv/model/README.rst` |
| Line and branch coverage over the tests (`make coverage`, also in `make ci`) | 94.8% of lines and 99.5% of branches, no exclusions, 37 of 37 cover properties hit |
| Mutants (49 one-line faults, deliberate test bugs, `dv/mutants/mutants.tsv`) | M06 waived with its reason in `dv/mutants/waived.txt`; M33 and M60 proved equivalent (`dv/mutants/equivalent.txt`); the other 46 killed in `make ci`, which prints the counts and fails on any open row. M19 changes a reset value that reaches no output (its proof still holds) and is killed by the scheduler checker's comparison of the slot copies. M61 removes the starvation hold of section 11.3 |
| Channel synthesis, ASAP7 slow corner, 600 MHz (`make synth DESIGN=mdc_chan`) | 159,121 cells, worst flop-to-flop slack +76.9 ps, from the power state to the heads' open-bank flops; -181.3 ps from inputs timed 500 ps into the cycle (see known issues) |
| Full-size synthesis, ASAP7 slow corner, 600 MHz (`make synth`) | not run on this source; 676,060 cells and -550.9 ps on an earlier source, missed (see known issues) |

On an earlier source the random top-level tests were also run outside CI on seeds 3 to 28.
`top-fsp_all_pairs`, `top-fsp_ref_headroom` and `top-fsp_train_mid_drain`
passed seeds 1 to 28, the other set-point tests passed their listed seeds,
and the AXI, reset, QoS, soak and urgent-display tests passed every seed run.

### Layout runs

`make pnr` lays out one run per line of `syn/pnr_runs.txt`. A run passes
with every net routed, no DRC violation of the router and no negative setup
or hold slack at the slow (WC) and fast (BC) corners, with `rst_n` timed,
under the constraints of the Design Description, section 9.1 (20 ps of hold
uncertainty, the port delays' insertion spread taken inside each corner).
The table below is the one record of the layout runs. Slack is in
picoseconds, setup at WC and hold at BC. Source is the commit whose RTL was
laid out, or "earlier source" for a unit that has changed since a run whose
commit was not recorded.

| Make target | Cells | Setup WC | Hold BC | Source | Result |
|---|---|---|---|---|---|
| `make pnr RUNS=mdc_power` | 839 | 225.2 | 25.9 | earlier source | pass |
| `make pnr RUNS=mdc_fsp_seq` | 1,036 | 417.5 | 17.5 | 5485426 | pass |
| `make pnr RUNS=mdc_calib` | 1,166 | 353.1 | 16.0 | 60ada62 | pass |
| `make pnr RUNS=mdc_port_bresp` | 2,375 | 494.9 | 19.9 | earlier source | pass |
| `make pnr RUNS=mdc_qos_arb` | 3,049 | 70.2 | 19.5 | earlier source | pass |
| `make pnr RUNS=mdc_addr_map` | 2,979 | 381.2 | 18.1 | f444d83 | pass |
| `make pnr RUNS=mdc_port_split` | 3,881 | 354.1 | 19.7 | f444d83 | pass |
| `make pnr RUNS=mdc_port_fifo_rd` | 8,413 | 296.1 | 20.8 | f5eb50f | pass |
| `make pnr RUNS=mdc_tick` | 5,119 | 36.1 | 18.9 | f444d83 | pass |
| `make pnr RUNS=mdc_refresh` | 10,919 | 48.2 | 15.8 | d047d99 | pass |
| `make pnr RUNS=mdc_port_wbuf` | 10,106 | 17.0 | 12.1 | f5eb50f | pass |
| `make pnr RUNS=mdc_phy_if` | 9,872 | 243.3 | 14.6 | 60ada62 | pass |
| `make pnr RUNS=mdc_hazard_rd4` | 25,366 | 49.3 | 17.8 | f444d83 | pass |
| `make pnr RUNS=mdc_timing` | 24,928 | 16.1 | 15.3 | 82c9688 | pass |
| `make pnr RUNS=mdc_txq_d16` | 13,651 | 188.7 | 19.0 | f444d83 | pass |
| `make pnr RUNS=mdc_sched_d8` | 25,803 | -17.2 | 18.6 | ebf2d08 | miss |
| `make pnr RUNS=mdc_rd_return` | 27,656 | 138.9 | 17.3 | f5eb50f | pass |
| `make pnr RUNS=mdc_regs` | 68,867 | -96.8 | 9.1 | ebf2d08 | miss |
| `make pnr-place RUNS=mdc_pick_loop` (place only) | 110,024 | -458.9 after placement, before timing repair | not reached | earlier source | miss |

The notes below go with the rows.

- `mdc_refresh` took 23 min and 4.2 GB, `mdc_timing` 1 h 33 min and 7.8 GB
  at the peak, `mdc_fsp_seq` 14 min and 1.5 GB. The calibration manager has
  changed since its run.
- `mdc_hazard_rd4` took 2 h 22 min and 8.6 GB at the peak and `mdc_txq_d16`
  1 h 22 min and 4.6 GB.
- The rows of `mdc_port_wbuf` and `mdc_rd_return` (the two units with
  register-file macros) come from the flow with this configuration run from
  global routing on, on the placement and clock tree of a run of the same
  configuration: 31 min and 4.5 GB, and 1 h 22 min and 9.5 GB. Hold repair
  put in 1,113 and 533 buffers. Without the extra macro margin the write
  buffer missed hold at BC by 3.6 ps on a macro data pin, whose library hold
  is 50 ps, because the clock wire to the macro came out later after
  extraction than in the global-route estimate. `mdc_port_fifo_rd` (the read
  command FIFO of port 0) ran the whole flow in 30 min and 3.3 GB.
- The rows of `mdc_sched_d8` and `mdc_regs` come from a full `make pnr` of
  commit ebf2d08, whose RTL of both units is that of this source. Both
  routed with no DRC violation and miss setup at WC: the scheduler by
  17.2 ps (TNS -310.4 ps, 46 min, 8.6 GB) and the register block by 96.8 ps
  (TNS -5,917.9 ps, 1 h 35 min, 19.2 GB). Neither was run again on this
  source.
- The port front end as one block (port 0, 74,942 cells) routed in that
  same run and missed hold by 85.6 ps at BC and 3.5 ps at WC (TNS
  -20,255.1 ps), in 2 h 46 min and 22.8 GB. Its clock tree puts 140 ps of
  insertion spread between its 44 register-file macros, and that spread
  enters the hold of every input. Seven other clock-tree settings, each run
  through clock-tree synthesis only (level balancing, macro cluster sizes of
  2 and 3, cluster diameters from 1 to 30 um, a buffer every 20 or 40 um),
  left the spread between 138 and 248 ps at WC, and a macro cluster size of
  1 crashed the tool. The block is therefore laid out through its units.
- `mdc_pick_loop` holds the scheduler at depth 48 with the timing engine.
  After placement 696 endpoints fail, on paths from the first stage's
  per-bank choice to the heads' pick order, not through the slot register.
  The figure after timing repair was not reached.
- The channel wrapper and the top level have no run (see Building and
  testing), and neither has the glue of the port front end.

### Long soak

The long soak runs outside CI as one test per refresh mode, each for 200,000
cycles and its read-back, with every feature on (Verification Plan, section
2.6). A run is started by `make top-soak_long_ab SEED=<n>` (all-bank) or
`make top-soak_long_pb SEED=<n>` (per-bank). The runs below were made on
this source, in the plain build with the simulator arguments of the make
target, at most six at a time and under a limit of 25 minutes each. The
device model counts refresh time from the clock and the clock-manager model
changes the period at its acknowledge (Interface Specification, section
4.6). Cycles is the cycle count the test prints at its end.

The table below gives every run that finished.

| Seed | Test | Cycles | Result |
|---|---|---|---|
| 1 | `top-soak_long_pb` | 204,264 | passing |
| 2 | `top-soak_long_pb` | 203,756 | passing |
| 3 | `top-soak_long_pb` | 203,785 | passing |
| 4 | `top-soak_long_pb` | 203,898 | passing |
| 5 | `top-soak_long_pb` | 204,177 | passing |
| 6 | `top-soak_long_pb` | 203,584 | passing |
| 7 | `top-soak_long_pb` | 203,821 | passing |
| 8 | `top-soak_long_pb` | 205,309 | passing |
| 9 | `top-soak_long_pb` | 203,419 | passing |
| 10 | `top-soak_long_pb` | 203,784 | passing |
| 1 | `top-soak_long_ab` | 203,581 | passing |
| 2 | `top-soak_long_ab` | 204,170 | passing |
| 3 | `top-soak_long_ab` | 203,729 | passing |
| 4 | `top-soak_long_ab` | 203,897 | passing |
| 5 | `top-soak_long_ab` | 203,442 | passing |

## Known issues

Each line below is a missed target, a failing test, a missing feature or a
weakness that is known. The failing tests stay in `make test` and are listed
in `dv/known_failures.txt`. This source is not a release: timing closure of
the whole block at 600 MHz is not shown, two unit layouts miss, the glue of
three blocks has no layout, and the gate-level smoke test has not run with
the port front end netlists.

- A port's regulated share is guaranteed per channel, not at the port
  (Interface Specification, section 10.4), and `top-qos_share` checks it
  per channel. Port 0 (RATE 32) moves 4,851 chunks at its AXI interface on
  seed 1 against 4,968 for a head at both channels throughout, because most
  of the 24 transactions that its master keeps outstanding wait on a backed-up
  channel 0 and it has a head at the arbiter of channel 1 in only 46.6% of
  the window.
- The port-level monitor of section 12.7 (`mdc_join_mon`, Verification
  Plan, section 1.3) does not apply the force by age of section 12.2, so it
  uses no deadline through bank age. It only counts, without
  judging, a lone REFAB inside the other channel's wait, and it takes its
  debts from the device model. These can hide a split but never fail a
  legal REFAB. The sequencer checker's section 12.7 assertion is the
  internal form and takes the engines' own join flags as its condition.
- Two idle channels that pull in with a row open can issue their REFABs
  apart. The PREA of a pull-in ends the engine's idle state (section 12.2),
  so the pull-in is withdrawn until the idle count passes REF0.IDLE again,
  and precharges on different cycles give REFABs on different cycles, which
  section 12.7 allows. `top-split_pullin_apart` gives 138 lone REFABs and 76
  pairs in 99 rounds on seeds 1 and 2, all judged legal by the join monitor.
- The scheduler pipeline model of `make model` explores only the
  oldest-entry head choice. The row-hit-first choice, the starvation and
  urgency classes, the starvation hold of the batch direction (Interface
  Specification, section 11.3), the row-hit rule of a traffic PRE and the
  bank-group rule of the ACT and PRE class are left out, and it reads queue state two cycles
  old (`dv/model/README.rst`, section 3.5, with a run at three cycles).
- A joined refresh that the other channel is ready for is requested forced,
  so the block's check that a pull-in stops under traffic no longer covers
  refreshes joined as a pull-in.
- Found by reasoning, with no test: in per-bank mode the entry bound W of
  section 15.2 names no close-out of the last traffic commands. One such
  close-out can still run when the idle time reaches a very short threshold,
  for about tWTP - D - SR_IDLE cycles (about 13 - SR_IDLE at the top set
  point). The all-bank bound covers it through C, and the tests use SR_IDLE
  of 700 or more.
- Queued reads are guaranteed to progress only inside the progress condition
  of section 12.8, which STATUS.PROG_UNMET and its interrupt report. Its
  per-bank rows and its rows with writes queued are sufficient, not exact.
  At the top set point the reset SCHED0 (batch length 32) is outside the
  per-bank row with writes (at most 19), so PROG_UNMET is 1 in per-bank mode
  there. The rows with writes do not cover direction turns for urgent
  display reads. `top-ref_prog_row`, `top-ref_prog_unmet` and
  `top-ref_prog_pb` check the flag on both sides of the rows and the read
  progress bound at the all-bank row.
- Timing closure at 600 MHz is not shown for the whole block. Inside the
  channel every path from a flop to a flop meets it before placement:
  `make synth DESIGN=mdc_chan` on this source gives 159,121 cells and a
  worst flop-to-flop slack of +76.9 ps at the slow corner, from the
  power-state register to the heads' open-bank flops of the scheduler. The
  same run reports -181.3 ps from channel inputs that it times 500 ps into
  the cycle (`cfg_ctrl` into the heads' row-hit flops), which the register
  block drives from flops, and those paths are timed against their real
  sources only in the full design. Synthesis figures of one source move by
  up to about 100 ps between runs. `make synth` on the full design was not
  run on this source; its last run, on an earlier source, gave 676,060
  cells and -550.9 ps. Legality from registers, the plan's step that the
  channel figure did not need, is not built, and one bank-group copy of a
  slot class bit drives up to 96 pins in the timing engine. The pick loop
  after placement is in the layout table (Layout runs above).
- `make pnr` fails on `mdc_sched_d8` (setup -17.2 ps at WC) and `mdc_regs`
  (setup -96.8 ps at WC), figures of a full run of the RTL of this source
  (Layout runs above).
- The port front end as one block misses hold by 85.6 ps at BC, from
  140 ps of clock insertion spread between its macros, and is laid out
  through its units, so its glue has no layout (Layout runs above).
- The pick loop at full scheduler depth (`make pnr-place
  RUNS=mdc_pick_loop`) misses setup after placement, and its figure after
  timing repair was not reached (Layout runs above).
- The channel wrapper and the top level cannot be laid out on this machine.
- Gate level (`make gate`) was run on netlists that `make gate-netlists`
  synthesized from the RTL of this source for twelve units, the port front
  end once per port. The queue, scheduler, register block, tick and port
  front ends run inside shells that check their instances' parameters
  against the synthesized ones (Design Description, section 9.4). The
  netlists have 1,272 (`mdc_power`) to 75,189 cells (`mdc_port_fe` of port
  1), with 62,245 for the queue, 69,591 for the scheduler, 59,455 for the
  register block, 19,836 for the timing engine and 9,912 for the refresh
  engine. All twelve in one Icarus run do not fit in 8 GB, so `make
  gate-reset` runs the queue, port front ends and register block apart from
  the other nine units. Both halves pass, with 36 control bits known for 64
  cycles and 932 of 1,066 payload bits unknown (14 min 24 s in all, beside a CI run). `make
  gate-smoke` was run with `GATE_UNITS` set to three groups: eight units
  (`mdc_timing`, `mdc_refresh`, `mdc_power`, `mdc_calib`, `mdc_phy_if`,
  `mdc_hazard`, `mdc_qos_arb`, `mdc_tick`), the queue, and the register
  block with the scheduler. `smoke`, `axi_smoke` and `refresh_pb` on seed 1
  pass in each, in 806, 1,230 and 26,805 to 26,838 cycles (17 to 25 min per
  group with its build). The port front end netlists have passed only the
  reset check, because their Verilator build did not finish in 47 min, and a
  build with the queue, port front ends, register block and scheduler
  together ran out of memory at 6.2 GB, so `make gate-smoke` with all twelve
  units has not run.
  The full `mdc_top` netlist does not fit the Icarus compiler in 7 GB.
  The shells in `dv/gate/` repeat the port lists of their units, and the
  port front end's shell repeats its netlist hookup once per parameter set,
  so a change of a unit's ports must be made in its shell as well.
- The last `.ci/run` ran on a clean clone of this source with an empty
  HOME and took 34 min 47 s in `make ci`, against the aim of 30 min. It
  reported 214 jobs passed and none failed, the two listed known failures
  failed as listed, every mutant row was killed, proved equivalent or
  waived, and the coverage report passed.
- The hazard-tracker proof is bounded (depth 11), and six of the eight
  read-return properties are bounded (depth 12); 15 and 20 minutes of PDR did
  not close them. The progress proof is bounded (depth 30).
- Some checks are weaker than they look. The pair-choice check of
  `top-refpb_idle_pair` sees work at the ports, so a choice counts as
  checked only where the pair's work was accepted 16 cycles or more before.
  The service-bound checker (`mdc_progress_chk`) takes the length of each
  maintenance window from what it sees on the channel, and in the refresh,
  power, calibration and switch tests no chunk waited past STARVE, so there
  the bound was applied but not approached. The wake bound of section 15.1
  is checked at the three lower set points by `top-sr_urgent_display_sp1`
  to `_sp3` (both rows) and at the top set point by the four tests below.
  Only 1 of the 12 rounds of `top-sr_urgent_display` enters self-refresh
  (worst charge 185 against the bound of 186).
  `top-sr_urgent_display_sweep` sweeps the read across SRE, where SRE
  follows a PDX (REF0.PULLIN 0) and where it follows a pull-in REFAB
  (PULLIN 8). On each of seeds 1 and 2 it charged 58 of its 72 rounds a
  self-refresh exit, 20 of them with SRE at or after the AR handshake
  (worst exit h+13 and worst charge 186, both at their bounds).
  `top-pd_urgent_display` sweeps the read across the idle-timed PDE (48 of
  48 rounds charged), and `top-pd_urgent_display_ref` across the PDX of a
  refresh from power-down and the PDE after its REFAB (30 of 36 rounds
  charged, 10 with PDE at or after the AR handshake). Both reach a worst
  exit of h+10 and a worst charge of 15, at their bounds. Each of the three
  sweeps fails when fewer than half of the rounds of a sweep are charged
  (`top-pd_urgent_display` when half or fewer were in power-down before the
  AR handshake).
- The wake bound of section 15.1 charges an urgent read only up to the
  channel's first command after the exit. When the read arrives at the PDX
  of a refresh from power-down, that first command is the REFAB, so the
  charge is 6 to 8 cycles while the read waits about tRFCab (read latency of
  202 to 204 cycles in `top-pd_urgent_display_ref`). This follows the
  specification, and display latency budgets must allow for it.
- The refresh-off mix fell by up to 0.33 bytes per cycle on three of its
  four runs with the port front-end changes of section 7.6 (still above
  20.8); the cause is not traced. The refresh-on mix (per-bank refresh)
  fell by up to 0.56 bytes per cycle (23.37 to 22.81 on seed 1 at the start
  of the window) between the source before the last three sets of refresh,
  power and port changes and this one. Which change moved it is not traced.
- With the mixed-traffic map the sequential figures without refresh fell by
  0.02 and 0.01 bytes per cycle (31.75 to 31.73 NPU, 15.88 to 15.87 CPU).
- The mix figure is counted in bytes at the ports over an 8,000-cycle window,
  so read data still held in read buffers at the window's edges moves it by
  up to about 0.6 bytes per cycle.
- Reads are spaced max(RWIN+1, 2) cycles apart, so a read stream is capped
  at 2/(RWIN+1) of the channel from RWIN 2 on: 66.7% at RWIN 2, under the
  85% target, and 50% at RWIN 3. The throughput figures were measured at
  RWIN 1.
- `top-pair_quiet_gap` fails on its own reach count and is listed in
  `dv/known_failures.txt`. It looks for a per-bank refresh whose two PRE
  commands go out on consecutive cycles, with an empty slot before the
  REFPB, on a pair whose work arrived after the pair was chosen. The refresh
  engine spaces its own two PRE commands by two cycles, so the case needs a
  traffic PRE to the other bank of the pair on the cycle after the engine's
  PRE, which its random traffic did not produce in 60,000 cycles. The pair
  checker's handling of that case is therefore not run at the top level.
- `top-ref_unmet_tail` fails on seeds 1 and 2 and is listed in
  `dv/known_failures.txt`. Its per-bank engine is outside the programming
  condition at set point 0 and switches to set point 3, which is inside
  (REFIPB 18 ticks, 90 cycles, tpbR2pbR 54). Under traffic at set point 3
  the engine then issues a REFPB every tpbR2pbR for about 1,350 cycles (26
  against 15 dues), and the device model stops on a debt of -9 against
  PULLIN 8. Whether the engine keeps a set point 0 interval too long after
  the swap, or the test's count of dues is wrong, has not been settled.
- Found by a sweep of unit-refresh seeds 4 to 30 (CI runs seeds 1 to 3):
  seeds 9 and 21 stop on the refresh checker's assertion that a forced
  precharge in the slot is followed by the next step of its refresh. In both
  the testbench clears CTRL.REF_EN in the cycle of that precharge, which the
  Interface Specification allows, and the engine correctly drops the
  refresh, so the assertion lacks a running-engine term. Seed 25 stops on
  the testbench's demand that the per-bank spacing term of the progress rows
  is drawn on both sides, which is left to six random draws.
- `make ci` misses its aim of 30 minutes on the 8-core machine: 44 min 37 s
  alone and 39 min 36 s on earlier sources, and 34 min 47 s on this one. Most of the time
  is the top-level tests and the mutant rows that rebuild the top-level
  model.
- Weaknesses of the tests found in reading them: the self-refresh entry
  tests (`top-sr_idle_sp3`, `top-sr_idle_sp0`) take the data term D of the
  entry bound as max(RDLY + RWIN, WDLY) + 8, six cycles above section 15.2.
  `top-pde_after_pullin` reports its own entry bound as not applied in
  every round (the conditions of section 15.2 do not hold at the measured
  PDE), so the bound is checked there only by the power checker's
  `a_pde_bound`. `top-split_join_pd` and `top-pd_urgent_display_ref` run
  the same number of cycles on seeds 1 and 2, so their seeds may not change
  the stimulus.
- The refresh checker relaxes its debt limit after a window by the
  refreshes of headroom that the engine itself requested, so a switch that
  asks one refresh too few is caught by the device model's deadline check
  (`top-pb_switch_debt`), not by the checker. The device model counts each
  due at the latest tick phase that the tick rules allow, up to about ten
  cycles after the engine's own due at TICK 30.
- A pull-in from an open bank ends the engine's idle state with its own
  PREA (section 12.2), so its REFAB waits REF0.IDLE once more. With PD_IDLE
  between REF0.IDLE and about twice that, a channel can enter power-down
  with pull-ins still owed and pull them in after a PDX, as sections 12.2
  and 15 allow. `top-pde_after_pullin` covers both cases.
- `top-review_t11` keeps its interval of 378 cycles and is timed against
  the all-bank row's allowance of 254 cycles for one refresh, which is a
  looser check than the former 189. `top-ab_deadline_zqlat_inside` reaches
  its case (a forced REFAB held by a ZQL at the deadline row) only once or
  twice per channel. The device model takes a new refresh interval from the
  handover of the set at the switch acknowledges, not from the swap of
  section 12.1, so a test that changes TICK across a swap must use
  one-cycle ticks.
- Only NUM_CH = 2 is built and tested. The STATUS and IRQ layouts have room
  for two channels only.
