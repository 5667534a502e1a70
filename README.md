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
test on fixed seeds, and every row of the mutant table. The tests run once, on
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
port (`RD_DEPTH`), against 48 and 16 in the product. The channel wrapper and
the top level have no run, because they hold every other unit (about 160,000
and 650,000 cells). Port and `rst_n` delays are referred to the register
clocks once the clock tree is built, with the insertion spread of each
corner, and hold is timed with 20 ps of clock uncertainty against 50 ps for
setup (Design Description, section 9.1).
`make gate` runs the X-start reset check on `mdc_top` in Icarus with seven
units replaced by their synthesized netlists (`mdc_timing`, `mdc_refresh`,
`mdc_power`, `mdc_calib`, `mdc_phy_if`, `mdc_hazard` and `mdc_qos_arb`,
each flattened by `make gate-netlists`), and the top-level test `smoke` in
Verilator with the same netlists but the refresh engine's, on flop models of
its own (Design Description, section 9.4). The full `mdc_top` netlist is
used in neither.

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
  with one tick source and the all-bank refreshes of both channels issued in
  the same cycle.
- Frequency-change sequencer for both channels with held commits, refused
  second requests, a hardware overhead counter (SWITCH_CYC) and device
  initialization from the boot set point. A recovery handshake with each PHY
  brings the devices to a known state from any state a reset can leave them
  in (banks open, power-down, self-refresh, mid-switch, mid-refresh).
- Power-down and self-refresh on idle, held off by chunks waiting at the
  ports and by pending urgent display reads, ZQ calibration, retraining and
  PHY update handshakes.
- APB4 register block with four timing sets, each with a shadow and a
  committed copy, status, interrupts and per-channel event counters.

The specification is `doc/interface.rst`. The C register header is
`sw/mdc_regs.h`.

## Measured results

The figures below were measured by the top-level tests at the top set point
(600 MHz). Each throughput target is measured with per-bank refresh at the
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
72.6% of the window and lost 11.3% to CA occupancy (a column command waiting
for the command bus after an ACT), 7.3% to write-to-read turnaround, 3.5% to
tCCD_L, 3.2% to row-command timing and the rest in classes under 1.1% each.
Its 1,049 ACT, 2,905 column commands and 248 PRE took 66.0% of the command
slots, 0.91 slots per data cycle. With the settings used before (AMAP0
0x00100A00, AMAP1 0x09080706, SCHED0 0x200C0818) the same run gave 20.20
bytes per cycle. Channel 0 then moved data in 63.3% of the window, lost
14.5% to CA occupancy, 8.9% to row-command timing, 5.8% to write-to-read
turnaround and 4.1% to tCCD_L, and its commands needed 1.07 command slots
per data cycle, because a 128-byte access was split into two chunks per
channel and nearly every access needed its own ACT on both channels.

| Target | Requirement | Measured | Make target | Result |
|---|---|---|---|---|
| Set-point switch overhead (Interface Specification, section 13.3) | at most 64 cycles | worst 21 cycles over 10 back-to-back switches, 17 over all 12 ordered pairs, 11 with refresh postponed to its limit, 8 in the single switch | `top-fsp_back_to_back`, `top-fsp_all_pairs`, `top-fsp_ref_postponed`, `top-fsp_switch` | met |
| Directed back-to-back pattern set on the first legal cycle | at least 98% | 100% (91 of 91) in the rule-group set; 98.09% (9,892 of 10,085) in the full set over both bank organizations, both channels, set points 0 and 3, the maintenance commands and the sequencer's commands | `top-perf_b2b`, `top-perf_b2b_full` | met |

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
| Ordering message model and scheduler pipeline model (rumur, `make model`) | no error, no deadlock (824,304 and 76,720 states), run on this source |
| Line and branch coverage over the tests (`make coverage`, also in `make ci`) | 94.3% of lines and 99.3% of branches, no exclusions, 27 of 27 cover properties hit |
| Mutants (49 one-line faults, deliberate test bugs, `dv/mutants/mutants.tsv`) | 46 killed in the last full run; M06 waived with its reason in `dv/mutants/waived.txt`; M33 and M60 proved equivalent (`dv/mutants/equivalent.txt`) |
| Full-size synthesis, ASAP7 slow corner, 600 MHz (`make synth`) | 676,060 cells, worst slack -550.9 ps on the source before the last refresh-engine changes, missed (see known issues); the earlier figures were -885.9 ps, -1,144.9 ps and -1,563.2 ps |

### Long soak

The long soak runs outside CI as one test per refresh mode, each for 200,000
cycles and its read-back, with every feature on (Verification Plan, section
2.6). A run is started by `make top-soak_long_ab SEED=<n>` (all-bank) or
`make top-soak_long_pb SEED=<n>` (per-bank). The runs below were made on
commit 1c4343f, which is this source before the fix of the refresh due drift
(known issues). Each was run with `+vt_trace`, which prints every command and
every refresh due of the device models, and with the simulator arguments of
the make target under a limit of 25 minutes. On a loaded machine one
all-bank run took 1,218 s, beyond the 900 s after which the make target
stops a run. For a failing run the cycle is that of the first failure,
counted by the testbench from the start of the run.

| Seed | Test | Cycles | Result | First failure |
|---|---|---|---|---|
| 1 | `top-soak_long_ab` | 203,663 | passing | None |
| 2 | `top-soak_long_ab` | 203,775 | passing | None |
| 3 | `top-soak_long_ab` | 204,351 | passing | None |
| 4 | `top-soak_long_ab` | 204,864 | passing | None |
| 5 | `top-soak_long_ab` | 203,427 | passing | None |
| 6 | `top-soak_long_ab` | 203,797 | passing | None |
| 7 | `top-soak_long_ab` | 204,042 | passing | None |
| 8 | `top-soak_long_ab` | 203,568 | passing | None |
| 9 | `top-soak_long_ab` | 203,782 | passing | None |
| 10 | `top-soak_long_ab` | 204,152 | passing | None |
| 11 | `top-soak_long_ab` | 10,920 | failing | REFAB of channel 1 alone while channel 0, idle in power-down, could join, by the port-level monitor of the Interface Specification, section 12.7 (reported at cycle 11,943) |
| 12 | `top-soak_long_ab` | 203,521 | passing | None |
| 13 | `top-soak_long_ab` | 203,750 | passing | None |
| 1 | `top-soak_long_pb` | 25,784 | failing | Debt 9 against POSTPONE 8 on channel 1 at set point 3, code 7 |
| 2 | `top-soak_long_pb` | 140,158 | failing | Debt 9 against POSTPONE 8 on channel 1 at set point 3, code 5 |
| 3 | `top-soak_long_pb` | 45,871 | failing | REFPB of channel 1 takes the debt to -10 against PULLIN 8 at set point 1, code 2 |
| 4 | `top-soak_long_pb` | 20,325 | failing | Debt 9 against POSTPONE 8 on channel 1 at set point 3, code 6 |
| 5 | `top-soak_long_pb` | 25,342 | failing | Debt 9 against POSTPONE 8 on channel 1 at set point 3, code 6 |
| 6 | `top-soak_long_pb` | 74,913 | failing | REFPB of channel 1 takes the debt to -10 against PULLIN 8 at set point 2, code 2 |
| 7 | `top-soak_long_pb` | 109,433 | failing | Forced refresh PRE of channel 0 in the slot with no next step requested (refresh checker), 6 cycles after a switch request |
| 8 | `top-soak_long_pb` | 32,210 | failing | Debt 9 against POSTPONE 8 on channel 0 at set point 3, code 5 |
| 9 | `top-soak_long_pb` | 204,034 | passing | None |
| 10 | `top-soak_long_pb` | 21,317 | failing | Debt 9 against POSTPONE 8 on channel 0 at set point 3, code 5 |
| 11 | `top-soak_long_pb` | 203,824 | failing | Channel 0 never issued SRE (the run itself completed without a violation) |
| 12 | `top-soak_long_pb` | 65,025 | failing | REFPB of channel 1 takes the debt to -10 against PULLIN 8 at set point 1, code 1 |
| 13 | `top-soak_long_pb` | 203,710 | failing | Neither channel issued SRE (the run itself completed without a violation) |

The code is the refresh-rate code of the device model, and the debts are
those of the device model. Every debt failure came at set point 3 with a code
of 5 to 7, where a per-bank refresh falls due every 20 cycles, and five of
the six came 300 to 650 cycles after a switch request to set point 3. In
seeds 1 and 2 the channel had issued no command for about 60 cycles, which
took the debt from 4 or 5 to 7 or 8. In seeds 4, 5 and 8 the debt rose over
five or six intervals under traffic with no REFPB. In every debt failure an
MRR of the channel's MR4 polling went out within six intervals before the
failure. Every pull-in failure came on an idle channel cycling between PDE
and PDX at a code of 1 or 2. In seed 3 eight REFPB commands went out in a row at tpbR2pbR from a
debt of -3, so the engine, if it stopped at its own -8, counted two dues
more than the device model. The command trace does not show the engine's own
dues, so seed 4 was run again with a copy of the testbench that also prints
the engine's dues and debt. Its engine dues fell 118 ns after the device
model's nominal dues before the switch from set point 1 to 3 at cycle 19,846
and 206 ns after them from the swap on, about one interval of 200 ns. The
engine therefore reached its own debt of 8, and requested the refresh at its
deadline, only when the device model counted 9. This is the due drift of the
known issues. Seed 1, run the same way, shows the engine one due behind the
device model as well, with its dues 12 ns after the nominal ones, 5,200
cycles after its last switch. The other debt and pull-in failures were not
traced that way.
The failure of seed 7 is an engine assertion, not a deadline miss.

The all-bank failure of seed 11 is reported by the port-level monitor, which
takes its debts from the device model (known issues). Channel 0 had stopped
its idle pull-ins at a device-model debt of -7, one short of PULLIN. In the
run with the engine's debts printed, the engine of channel 0 was at -8 from
its REFAB at cycle 9,341 on, so it could not join, and the internal assertion
of section 12.7 did not fire. Its last due before that came 85 ns before the
device model's nominal due. Where the one due between the two counts was
lost was not traced.

In seeds 11 and 13 of the per-bank half no SRE was issued, and no rule was
reported broken. Self-refresh is reached only while PWR0.SR_IDLE (400 cycles) is
shorter than the time between refresh dues, MR4 reads and ZQ calibrations
(Interface Specification, section 15). In per-bank mode that can hold only
at set point 0 with a code of 0 to 2, and in seed 13 the longest stretch
without a command at set point 0, outside a switch, was 333 cycles.

Two earlier findings were looked for in these runs. No REFPB gap after a ZQ
calibration with the device-model debt at POSTPONE was seen in any per-bank
run. Outside switches and self-refresh the longest gap after a ZQ command
was 3,037 cycles, and in no such gap did the debt rise above 0. The
assertion on a refresh request inside a maintenance window did not fire in
any run up to its first failure, including seed 13 of both halves.

## Known issues

Each line below is a missed target, a failing test, a missing feature or a
weakness that is known. The failing tests stay in `make test` and are listed
in `dv/known_failures.txt`. Because of the first item and the long soak
item, this source is not a release: refresh pull-in and postponement limits
are still exceeded in the per-bank soak and the long per-bank soak.

- `top-soak` on seed 2 and `top-soak_refpb_gap` (the same seed) stop in
  their per-bank half at cycle 103,137, where a REFPB of channel 1 takes the
  device model's debt to -10 against PULLIN 8. Seeds 1 and 3 of `top-soak`
  pass. The runs are sensitive to the random initial state of the build:
  the coverage build of `make ci` passes `top-soak_refpb_gap`, and the
  plain build fails it. The cause of the pull-in overrun is not traced.
- The refresh tick cannot follow time inside the clock-manager handshake,
  because the controller does not see when the clock takes its new period
  there (Interface Specification, section 12.1). The clock-manager model
  changes the period 6 cycles before `clkm_ack` is registered high, so each
  switch moves the tick by 6 cycles times the difference of the two periods,
  up to 50,000 ps (one tick) between set points 0 and 3. The moves cancel
  over switches that return to a set point, and the device model places its
  dues by the same rule, but the device itself counts time. A fixed change
  point in section 4.6 would remove the error.
- A port's regulated share is guaranteed per channel, not at the port
  (Interface Specification, section 10.4), and `top-qos_share` checks it
  per channel. Port 0 (RATE 32) moves 4,851 chunks at its AXI interface on
  seed 1 against 4,968 for a head at both channels throughout, because most
  of the 24 transactions that its master keeps outstanding wait on a backed-up
  channel 0 and it has a head at the arbiter of channel 1 in only 46.6% of
  the window. Passing the credit dropped at one channel to the other was
  tried on a copy of the design and moved fewer chunks (4,707 and 4,783 on
  seeds 1 and 2), so it was not kept.
- The long per-bank soak still fails on this source. Seeds 1 to 8 of
  `top-soak_long_pb` were run on the plain build of this RTL after the tick
  fix, with a limit of 18 minutes each. Seed 7 passes (204,307 cycles). Seed
  8 completes without a violation but fails because channel 0 never issued
  SRE. The others stop on the device model's refresh checks: a REFPB of
  channel 1 takes the debt to -10 against PULLIN 8 at cycle 117,762 (seed
  1), 41,505 (seed 3), 67,411 (seed 4) and 153,036 (seed 6), and 9
  refreshes are due against POSTPONE 8 on channel 1 at 323.4 us (seed 2) and
  on channel 0 at 263.1 us (seed 5). None of these was traced. The tick
  fix therefore did not remove the per-bank soak failures, which have a
  cause beyond the drift of the tick. The table above, with its traced
  causes, is of the source before the tick fix, and the all-bank half was
  not run again.
- The port-level monitor of section 12.7 (`mdc_join_mon`, Verification
  Plan, section 1.3) uses no deadline through bank age, because section
  12.2 does not say when a bank forces its refresh. It only counts, without
  judging, a lone REFAB inside the other channel's wait, and it takes its
  debts from the device model. These can hide a split but never fail a
  legal REFAB. The sequencer checker's section 12.7 assertion is the
  internal form and takes the engines' own join flags as its condition.
- A joined refresh that the other channel is ready for is requested forced,
  so the block's check that a pull-in stops under traffic no longer covers
  refreshes joined as a pull-in.
- Found by reasoning, with no test: in per-bank mode a refresh at its
  deadline keeps its pair until its REFPB goes out (section 12.3), so a pair
  that reaches its age deadline meanwhile waits for that refresh first.
  Whether the constant 8 of the per-bank row of the programming condition
  (section 12.8) covers that wait at the tightest programming is not worked
  out.
- Queued reads are guaranteed to progress only inside the all-bank progress
  row of section 12.8 (228 cycles at the top set point). Between that row and
  the deadline row (189 cycles) every deadline is met, but a read can wait
  without bound: at 189 cycles with update windows on the two channels in
  turn, the queued reads did not complete within 40,000 cycles after the
  last window, because a row opened between refreshes is closed by the next
  forced refresh before its RD. Progress in per-bank mode and with writes
  queued is not worked out.
- Timing closure at 600 MHz is not reached. `make synth` on the full design
  gives 676,060 cells and a worst slack of -550.9 ps at the slow corner, on
  the source before the last two sets of refresh-engine changes (Design
  Description, section 9.2); the earlier runs gave -885.9 ps, -1,144.9 ps
  and -1,563.2 ps. Every remaining miss starts at the command slot register:
  the scheduler heads (-550.9 ps) and the slot register itself (-462.7 ps)
  through the pick, and the timing engine's registered terms (-179.8 ps per
  bank, -91.7 ps and -51.4 ps channel-wide). The power-state entry drop of
  section 15 now gates `slot_valid` with one term from registers, which
  lengthens every path from the slot register by about one gate; the full
  design was not synthesized again.
- `make pnr` is not complete. Under the present constraints (hold
  uncertainty 20 ps, the port delays' insertion spread taken inside each
  corner, Design Description, section 9.1) six runs pass, each with every net
  routed, no DRC violation and `rst_n` timed. On the source before the
  refresh, power and port changes of the last two sets of changes:
  `mdc_phy_if` (`make pnr RUNS=mdc_phy_if`: 9,872 cells, 243.3 ps of setup
  slack at the slow corner, 14.6 ps of hold slack at the fast corner),
  `mdc_calib` (`make pnr RUNS=mdc_calib`: 1,166 cells, 353.1 ps and
  16.0 ps) and `mdc_fsp_seq` (`make pnr RUNS=mdc_fsp_seq`: 1,169 cells,
  404.2 ps and 17.4 ps). On the source before the tick and owed-refresh
  changes: `mdc_power` (`make pnr RUNS=mdc_power`: 839 cells, 225.2 ps and
  25.9 ps), `mdc_port_bresp` (`make pnr RUNS=mdc_port_bresp`: 2,375 cells,
  494.9 ps and 19.9 ps) and `mdc_qos_arb` (`make pnr RUNS=mdc_qos_arb`:
  3,049 cells, 70.2 ps and 19.5 ps). `mdc_addr_map` and `mdc_port_split`
  passed only under the former constraints, which timed output setup
  optimistically, and `mdc_rd_return` and `mdc_hazard_rd4` stopped under
  them at the flow's hold-repair buffer limit; none of the four was run
  again. The refresh engine, write buffer, timing engine, queue, scheduler,
  port front end, register block and the tick were not laid out, and the
  channel wrapper and top level cannot be laid out on this machine.
- Gate level (`make gate`) passes on netlists of the source before the
  tick and owed-refresh changes: the X-start reset check in Icarus with all
  seven unit netlists (`mdc_timing`, `mdc_refresh`, `mdc_power`,
  `mdc_calib`, `mdc_phy_if`, `mdc_hazard`, `mdc_qos_arb`; 36 control bits
  known for 64 cycles), and `smoke` in Verilator with six of them, the
  refresh engine kept in RTL, on the testbench's own flop models (806
  cycles). The refresh engine has changed since. Netlists of units whose
  instances set parameters (`mdc_fsp_seq`, `mdc_addr_map`,
  `mdc_port_split`, `mdc_port_bresp`) cannot stand in for them, and the
  queue, scheduler, port front end, register block and tick are not checked
  at gate level. The full `mdc_top` netlist does not fit the Icarus compiler
  in 7 GB.
- `make ci` took 30 min 46 s in a clean clone with an empty HOME on this
  eight-core machine, against an aim of 30 minutes, with nothing else
  running. It passed: 169 jobs passed, the two listed known failures
  (`top-cal_zq_ref_owed`, `top-ref_tight_progress`) failed, all 49 mutant
  rows were killed or listed, and coverage was 94.5% of lines and 99.5% of
  branches with all 30 cover properties hit. Only the README and the
  Verification Plan changed after the run.
- The hazard-tracker proof is bounded (depth 11), and six of the eight
  read-return properties are bounded (depth 12); 15 and 20 minutes of PDR did
  not close them. The progress proof is bounded (depth 30).
- Some checks are weaker than they look. The pair-choice check of
  `top-refpb_idle_pair` sees work at the ports, so a choice counts as
  checked only where the pair's work was accepted 16 cycles or more before.
  The service-bound checker (`mdc_progress_chk`) takes the length of each
  maintenance window from what it sees on the channel, and in the refresh,
  power, calibration and switch tests no chunk waited past STARVE, so there
  the bound was applied but not approached. `top-sr_urgent_display` checks
  the self-refresh row of the wake bound of section 15.1 at the top set
  point, and `top-sr_urgent_display_sp1` to `_sp3` check both rows at the
  three lower set points. The power-down row is not checked at the top set
  point.
- The refresh-off mix fell by up to 0.33 bytes per cycle on three of its
  four runs with the port front-end changes of section 7.6 (still above
  20.8); the cause is not traced. The refresh-on mix (per-bank refresh)
  fell by up to 0.56 bytes per cycle (23.37 to 22.81 on seed 1 at the start
  of the window) between the source before the last three sets of refresh,
  power and port changes and this one. Which change moved it is not traced.
- At a low set point self-refresh can be out of reach. A refresh that falls
  due in power-down ends it and restarts the idle time (section 15), so
  self-refresh is entered only while SR_IDLE is shorter than the refresh
  interval in cycles. With SR_IDLE at 700 the testbench's set point 3 wakes
  for a refresh about every 390 cycles and never enters self-refresh.
- The wake latency charged to an urgent display read accepted just before a
  power-state entry can exceed the compared tSR+tXSR or tCKE+tXP by
  max(4, 10 - tSR, 14 - tSR - tXSR) or max(4, 10 - tCKE, 14 - tCKE - tXP)
  cycles (section 15.1).
- With the mixed-traffic map the sequential figures without refresh fell by
  0.02 and 0.01 bytes per cycle (31.75 to 31.73 NPU, 15.88 to 15.87 CPU).
- The mix figure is counted in bytes at the ports over an 8,000-cycle window,
  so read data still held in read buffers at the window's edges moves it by
  up to about 0.6 bytes per cycle.
- With a read window (RWIN) of 3 or more, reads are spaced RWIN+1 cycles
  apart, which caps a read stream at 50% of the channel.
- Only NUM_CH = 2 is built and tested. The STATUS and IRQ layouts have room
  for two channels only.
