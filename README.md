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
clocks once the clock tree is built (Design Description, section 9.1).
`make gate` runs the X-start reset check on `mdc_top` in Icarus with seven
units replaced by their synthesized netlists, and the top-level smoke test in
Verilator with unit netlists on flop models of its own (Design Description,
section 9.4).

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
| Sequential read, CPU port over one channel | at least 13.6 bytes per cycle (85%) | 15.91 on all four (99.4%) | 15.87 on all four (99.2%) | `top-perf_seq_cpu_ref`, `top-perf_seq_cpu` and their `_late` copies | met |
| Four-port random mix, two reads per write, half row hits | at least 20.8 bytes per cycle (65%) | 23.06 / 22.68 at the start, 23.08 / 22.85 at the end (70.9% or more) | 23.45 / 23.16 at the start, 23.45 / 23.21 at the end | `top-perf_mix_ref`, `top-perf_mix` and their `_late` copies | met |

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
| Set-point switch overhead (Interface Specification, section 13.3) | at most 64 cycles | worst 17 cycles over 10 back-to-back switches, 19 over all 12 ordered pairs, 10 with refresh postponed to its limit, 8 in the single switch | `top-fsp_back_to_back`, `top-fsp_all_pairs`, `top-fsp_ref_postponed`, `top-fsp_switch` | met |
| Directed back-to-back pattern set on the first legal cycle | at least 98% | 100% (91 of 91) in the rule-group set; 98.61% (9,970 of 10,111) in the full set over both bank organizations, both channels, set points 0 and 3, the maintenance commands and the sequencer's commands, with every sequencer command on its first legal cycle (98.67% on seed 2) | `top-perf_b2b`, `top-perf_b2b_full` | met |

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
| Reset-value mutants M33 and M60 equivalent to the design | proved unbounded by miters from reset with `rst_n` free (`make formal-reset_equiv_m33`, `make formal-reset_equiv_m60`) |
| Ordering message model and scheduler pipeline model (rumur, `make model`) | no error, no deadlock (824,304 and 76,720 states), run on this source |
| Line and branch coverage over the tests (`make coverage`, also in `make ci`) | 94.2% of lines and 99.3% of branches, no exclusions, 26 of 26 cover properties hit |
| Mutants (50 one-line faults, deliberate test bugs, `dv/mutants/mutants.tsv`) | 47 killed in the last full run (M24 has since left the table with its line, and the rows of the queue, arbiter and register block were run again one by one with `make mutant-<id>` and killed); M06 waived with its reason in `dv/mutants/waived.txt`; M33 and M60 proved equivalent (`dv/mutants/equivalent.txt`) |
| Full-size synthesis, ASAP7 slow corner, 600 MHz (`make synth`) | 650,011 cells, worst slack -885.9 ps, total negative slack -592 ns, missed (see known issues); the earlier figure was 703,238 cells and -1563.2 ps |

### Long soak

The long soak runs outside CI as one test per refresh mode, each for 200,000
cycles and its read-back, with every feature on (Verification Plan, section
2.6). A run is started by `make top-soak_long_ab SEED=<n>` (all-bank) or
`make top-soak_long_pb SEED=<n>` (per-bank). The runs of this source are
listed below. For a failing run the cycle is the last one the run logged
before the failure.

| Seed | Test | Cycles | Result | First failure |
|---|---|---|---|---|
| 1 | `top-soak_long_ab` | 203,616 | passing | None |
| 2 | `top-soak_long_ab` | 72,628 | failing | REFAB of channel 0 at cycle 73,288 takes the debt to -9 against PULLIN 8 |
| 3 | `top-soak_long_ab` | 95,184 | failing | The block's all-bank pull-in assertion on channel 0, debt -9 against PULLIN 8 |
| 4 | `top-soak_long_ab` | 203,350 | passing | None |
| 5 | `top-soak_long_ab` | 203,580 | passing | None |
| 1 | `top-soak_long_pb` | 99,150 | failing | Debt 9 against POSTPONE 8 on channel 1, first event after a switch |
| 2 | `top-soak_long_pb` | 30,872 | failing | Debt 9 against POSTPONE 8 on channel 1, not traced |
| 3 | `top-soak_long_pb` | 89,230 | failing | Debt 9 against POSTPONE 8 on channel 1, first event after a switch |
| 4 | `top-soak_long_pb` | 25,954 | failing | Debt 9 against POSTPONE 8 on channel 1, first event after a switch |
| 5 | `top-soak_long_pb` | 32,895 | failing | Debt 9 against POSTPONE 8 on channel 0, not traced |

## Known issues

Each line below is a missed target, a failing test, a missing feature or a
weakness that is known. The failing tests stay in `make test` and are listed
in `dv/known_failures.txt`. Because of the first three, this source is not a
release: it has known missed refresh deadlines and a missed service bound.

- `top-soak` failed on seeds 1, 2 and 3 in its per-bank half with the device
  model counting one refresh more than POSTPONE. The soak now programs
  MAINT_WIN, PULLIN and POSTPONE for its longest windows at the highest rate
  code, as section 12.4 of the Interface Specification requires. Three causes
  were traced. In a switch, one channel could send its PREA while the other
  was still paying headroom at one REFPB per tpbR2pbR, so the first channel's
  window outlasted SWITCH_WIN. Section 13.1 now makes the sequencer request
  the PREA on every channel in one cycle, once every channel has restored its
  headroom, and `mdc_fsp_seq_chk` fails on any refresh inside a switch
  window. After that change seeds 2 and 3 pass (`make top-soak SEED=2`,
  `SEED=3`), and seed 1 still stops on channel 0 with 10 refreshes due
  against a POSTPONE of 9 at 247,137,047 ps. With the test's
  timing sets at rate code 5 or higher, a per-bank refresh falls due every
  10 cycles against a tpbR2pbR of 9, and section 12 states no minimum
  interval. Before the change, on seed 2 no REFPB issued for about 330
  cycles after a ZQ calibration; that case is not traced.
- `top-soak_long` (outside CI) stopped on 12 of 14 seeds in its all-bank half
  on the source before the last refresh fix. Nine stopped because the step
  after a forced PREA of an aligned all-bank refresh was missing for one
  cycle, when the other channel's request moved on in the grant cycle; the
  force is now held through the grant cycle, and seed 6 no longer stops
  there. Seeds 6, 9, 13 and 14 stop when a REFAB forced by the pair-age
  deadline, after an MR4 rate change, takes the debt to -9 against a pull-in
  limit of 8: the refresh checker allows a refresh past the pull-in limit at
  a deadline in per-bank mode but not in all-bank mode, and which rule is
  right is open. Seed 13 also stopped once on a refresh request inside a
  maintenance window (not traced). The long soak runs 470 to 780 cycles per
  second here, so its 4,000,000 cycles do not fit the runner's 900-second
  limit.
- The device model applies a new MR4 refresh rate from the MRR that reads
  it, while the Interface Specification, section 12.1, applies it from the
  first due after the result arrives. A model that follows section 12.1 made
  `top-ref_temp` fail on one model build (four refreshes pulled in against a
  PULLIN of 2) with the block's own debt assertions silent, so it was not
  kept; the difference is not traced.
- `top-qos_share` fails. On seed 1 port 0 (RATE 32) moves fewer chunks than
  its share of 4,968 (4,922.0 on the queue and arbiter change alone with
  port 1 at RATE 0, 4,770 before it with port 1 at RATE 8). The share in the
  test assumes that port 0 always has an admissible head, but the regulators
  only order the grants (Interface Specification, section 10). Aged heads of
  the other ports come first (up to one grant per head and AGE_LIMIT of 512
  cycles, about 470 chunks over the window), a full queue admits nothing
  while port 0's bucket stays at its depth of 16 chunks, and port 0 has at
  most 24 transactions outstanding. Which of these costs the missing chunks
  is not measured. Port 1 now has a RATE of 8, so its share check can fail: a
  copy of the test whose port 1 master accepts R beats in only 1% of cycles
  (a deliberate test bug) failed it with 235 chunks against 1,218.
- `top-sched_wrhi_min` fails. With BATCH_MIN 20 and WR_HI 4, a read batch of
  row hits turned to writes after 6 RD, once the 4 writes had been
  accepted, while 30 reads of the batch had not yet issued (their RD
  followed the write batch at the read spacing). Section 11.3 turns on WR_HI
  only once the batch has reached BATCH_MIN.
- Ports 0 to 2 hold `arready` and `awready` low while they have free
  transaction slots. In the refresh-on mix on seed 1, AR waited in 97.4% to
  97.6% of the window and AW in 97.2% to 97.7%, while each port held on
  average 13.7 to 15.0 of its 32 read slots and 3.7 or 3.8 of its 16 write
  slots (`make top-perf_mix_ref`).
  Section 7.6 keeps both high while a slot is free. The cause is not traced
  at the ports. The hazard tracker's limit of 16 waiting reads per port and
  channel, listed below, is one candidate.
- The mix figure is counted in bytes at the ports over an 8,000-cycle window,
  so R data still held in read buffers at the window's edges moves it. With
  the settings used before (channel bit 0), the read return offset at the end
  of the window lowered seed 1 with refresh from 20.20 to 19.60 bytes per
  cycle, while the data buses of both channels lost only 141 of 16,000
  cycles (0.28 bytes per cycle). On seed 2 and on both seeds without refresh
  the offset changed the figure by 0.05 bytes per cycle or less, and with
  the present settings the end of the window measured 0.02 and 0.17 bytes
  per cycle higher than the start.
- The refresh tests below were last run on the RTL of main ab510f8, before
  the sequencer change above, and were not run again since. There,
  `top-soak` passes on seed 1 with the soak's programming of this source
  (106,989 cycles), and `top-soak_refpb_gap` (the soak on seed 2) stops in
  its per-bank half with the device model counting one refresh more than
  POSTPONE on channel 0, just after a switch at cycle 62,636. With
  the soak's earlier programming seed 2 stopped in its all-bank half on the
  block's own pull-in assertion instead, a REFAB that took the debt to -9
  against a PULLIN of 8. Both halves of the
  soak now program REF_RATE so that codes 5 to 7 halve the interval, which
  keeps every set point inside the programming condition of the Interface
  Specification, section 12.8, and each half fails if STATUS.REF_UNMET or its
  interrupt is set at its end. The per-bank refresh gap after a ZQ
  calibration was not seen before either failure, so `top-soak_refpb_gap`
  keeps seed 2 until those failures are fixed and the gap can be looked for.
- `top-fsp_ref_headroom` failed on that RTL: in a switch with per-bank
  refresh, the channel whose debt was low sent its switch PREA while the
  other channel still owed POSTPONE refreshes. On this source, after the
  sequencer change, it passes on seed 1 with both PREAs in one cycle, and
  `top-ref_unmet`, `top-refpb_idle_pair` and `top-sr_urgent_display` give
  the results below (worst wake charge 186 against the bound of 186).
  `top-soak` (seed 1) ran both halves on this source without a rule failure
  but fails its feature count: channel 0 issued no SRE in 104,639 cycles
  (channel 1 issued one), so it stays a known failure.
- `top-ref_unmet` fails: STATUS.REF_UNMET and IRQ_STATUS.REF_UNMET_CHc stay 0
  with per-bank programming outside the condition of section 12.8, and the
  block's own checker stops on a debt above POSTPONE once the device runs
  hot, which section 12.8 allows outside the condition.
- `top-refpb_idle_pair` fails on seed 1 since its check moved to the ports:
  channel 0 refreshes pair 0 at cycle 24,256, while paying headroom before a
  PHY update window, with a read for bank 8 still queued and pairs 1, 2, 4
  and 7 of the round without any work (section 12.3).
- The long soak (outside CI) runs as one test per half, `top-soak_long_ab`
  and `top-soak_long_pb`, with its results listed under Long soak. Seven of
  its ten runs fail on refresh rules of the block.
- The device model now applies a new MR4 code to the intervals that start at
  a due two cycles or more after the result reaches the block (section 12.1),
  and checks the pull-in limit at every refresh. `top-ref_temp` passes on
  seed 1 with it on the plain and on the coverage build (`make top-ref_temp`,
  `make top-ref_temp COVERAGE=1`). The earlier failure on the coverage build
  (four refreshes pulled in against a PULLIN of 2) was not reproduced, so its
  cause is not traced. In that run the block's REFAB commands in idle time
  follow the model's nominal dues by 36 to 39 cycles, more than the one tick
  (30 cycles) by which the model counts a due late, because the model starts
  counting when the CTRL write begins. The model can therefore count one due
  a few cycles before the block does, which no run has yet turned into a
  false debt failure.
- The aligned all-bank refresh (Interface Specification, section 12.7) can
  go out on one channel alone when a forced ZQ calibration command of the
  other channel goes out in the cycle before the pair, because each channel
  sees the other's ready term one cycle late. This was found by reading the
  design and is not provoked by a test.
- `top-qos_share` fails. Read batches now end at SCHED0.BATCH_MAX when a
  write is eligible and BATCH_MAX 0 means no limit (section 11.3), which
  silences the service-bound checker on seeds 1 and 3, but port 0 then moves
  4,769.5 chunks against its share of 4,968 on seed 1 (not traced). The bound T
  of section 11.6 covers one starved entry per bank. Each older starved entry
  of the same bank on another row adds about one row cycle, which the bound
  does not yet include. The WR_HI switch to writes may ignore BATCH_MIN
  (found by reading, not tested).
- The four-port random mix misses 65% of the two-channel peak (figures under
  Measured results, `make top-perf_mix_ref`, `make top-perf_mix`). Ending read
  batches at BATCH_MAX lowered the refresh-on figure on seed 1 from 20.52 to
  20.20 bytes per cycle. Nearly every transaction needs an ACT, which holds
  the command bus for two cycles, and column spacing costs about 17% of the
  data-bus cycles. Batch thresholds were not tuned.
- Timing closure at 600 MHz is not reached. `make synth` on the full design
  gives 650,011 cells and a worst slack of -885.9 ps at the slow corner
  (total -592 ns), on the source before the last refresh-engine and batch
  changes; the run before the slot register moved gave 690,461 cells and
  -1,144.9 ps. The worst paths start at the command slot register and
  runs through the next-cycle legality of the timing engine, the refresh and
  calibration requests and the pick back into refresh, calibration, head,
  slot, sequencer and power state in the same cycle (refresh -885.9 ps,
  calibration -553.5 ps, scheduler heads -425.2 ps, slot register -362.5 ps,
  sequencer -286.5 ps, power -195.9 ps); the aligned all-bank refresh takes
  the paths across the channels. The queue's accept path (-251.7 ps) and the
  audio write buffer (-24.0 ps) missed in that run and have been changed
  since. Alone, the queue meets with 428.1 ps and the audio write buffer with
  193.3 ps (`make synth DESIGN=mdc_txq`, `make synth DESIGN=mdc_port_wbuf`
  with the audio port's parameters, Design Description, section 9.2), and
  the full design has not been synthesized again. The refresh engine takes the
  scheduler's pick of the same cycle to build its next request, and the
  requesters take their grant in the same cycle; cutting this loop without
  losing the first legal cycle is not done. The sequencer, power-state and
  calibration managers no longer read the grant, the pick or the timing
  engine's outputs in the same cycle (they see their own command in the slot
  register and register the idle flag); synthesis was not rerun after that
  change. Alone, the scheduler meets the
  cycle on every internal path but misses its 30% output budget on the pick
  terms that feed the refresh engine (-239.6 ps).
- `make pnr` made seven runs on the source before this source's scheduler,
  sequencer and refresh changes. Six pass with every net routed, no DRC
  violation and setup and hold met at both corners (`mdc_power`,
  `mdc_fsp_seq`, `mdc_calib`, `mdc_port_bresp`, `mdc_addr_map`,
  `mdc_port_split`). `mdc_qos_arb` failed setup by 188.7 ps on its path from
  the queue's accept terms through the grant to the insertion fields. On this
  source's arbiter it passes with 103.0 ps of setup slack at the slow corner
  and 14.7 ps of hold slack at the fast corner (`make pnr
  RUNS=mdc_qos_arb`). The runs of the refresh engine, write buffer, PHY
  interface, hazard tracker, timing engine, queue, scheduler, read return,
  port front end and register block were not started, and the channel wrapper
  and top level cannot be laid out on this machine.
- Gate level (`make gate`): the X-start reset check passes in Icarus with
  the netlists of `mdc_timing`, `mdc_refresh`, `mdc_power`, `mdc_calib`,
  `mdc_phy_if`, `mdc_hazard` and `mdc_qos_arb` (36 control outputs known for
  64 cycles after reset). The smoke test passes with the `mdc_phy_if` netlist
  alone (806 cycles, as in RTL); the run with all six netlists was not made
  on the flop models that replace the PDK's UDP flops in Verilator. The full
  `mdc_top` netlist does not fit the Icarus compiler in 7 GB. The netlists
  are from the source before this source's scheduler, sequencer and refresh
  changes.
- `make ci` took 21 min 59 s in a clean clone on this eight-core machine
  (aim 30 minutes). In that run the rows M35 and M36 still named the
  sequencer lines from before its last change, so they failed as gone; they
  were moved to their statements' new lines and each was then killed by
  `unit-fsp_seq` (`make mutant-M35`, `make mutant-M36`), without a second full
  run.
- The hazard-tracker proof is bounded (depth 11), and six of the eight
  read-return properties are bounded (depth 12); 15 and 20 minutes of PDR did
  not close them. The progress proof is bounded (depth 30).
- Some checks are weaker than they look: the negative pull-in branch of
  `top-ref_temp` can never be true, `top-refpb_idle_pair` and the section 12.7
  assertion of the sequencer checker read design-internal signals, and the
  top-level dispatcher would print PASS for a test that returned without
  calling its finish step (no test does today). The section 12.7 assertion
- Some checks are weaker than they look: port 1's share check in
  `top-qos_share` cannot fail (its RATE is 0). The section 12.7 assertion
  takes the refresh engines' own join flags as its condition, so it cannot
  catch a wrong join decision; a form on ports alone needs a model of each
  channel's refresh debt, which is not built. The sequencer checker's switch
  window assertions are written on ports and fail on a copy whose sequencer
  starts the switch on the first channel that has restored its headroom.
- The service-bound checker (`mdc_progress_chk`) takes the length of each
  maintenance window from what it sees on the channel. It does not check a
  window against its programmed maximum, which the refresh, power,
  calibration and sequencer checks cover each for their own window. In the
  refresh, power, calibration and switch tests run on this source no chunk
  waited past STARVE (2048), so there the bound was applied but not
  approached. It was approached only in tests that lower STARVE, such as
  `top-audio_starve` and `top-qos_urgency`.
- A TXQ_CFG.WR_CAP of 0 admitted no write at all, against section 10.3 of the
  Interface Specification (found by reading). It now sets no cap, and no test
  programs it yet.
  starts the switch on the first channel that has restored its headroom. The
  pair-choice check of `top-refpb_idle_pair` sees work at the ports, so a
  choice counts as checked only where the pair's work was accepted 16 cycles
  or more before and no refresh can be at its deadline.
- The service-bound checker (`mdc_progress_chk`) checks only chunks queued
  with every maintenance function off, so the refresh, power, calibration and
  switch tests do not exercise it.
- The wake latency charged to an urgent display read accepted just before a
  power-state entry can exceed tSR+tXSR by 4 cycles, because the power-state
  manager sees the port-side terms three cycles late. `top-sr_urgent_display`
  now checks every round through self-refresh against the bound of section
  15.1, max(tSR+4, 10) + tXSR from the AR handshake (186 cycles at set point
  0), and measured a worst charge of 185 on the RTL of main ab510f8.
- The hazard tracker holds 16 waiting reads per port and channel, fewer than
  the read buffer slots. A port direction stalls while its queue is full.
- With a read window (RWIN) of 3 or more, reads are spaced RWIN+1 cycles
  apart, which caps a read stream at 50% of the channel.
- `top-review_urgency_race` fails. With LAT_U3 at 0, a rise of
  `axi2_urgency` to 3 in cycle u does not stop an SRE that goes out in cycle
  u+1, while the Interface Specification, section 15, holds off an entry
  command from the cycle in which its cause appears (design review T5).
- `top-review_join_power` fails. In all-bank mode an idle channel in
  power-down leaves it at a refresh due and then waits a whole refresh
  interval for the other channel, which postpones under a row-hit stream,
  although the Interface Specification, section 12.7, says that such a
  refresh does not keep an idle channel awake (design review T7).
- Only NUM_CH = 2 is built and tested. The STATUS and IRQ layouts have room
  for two channels only.
