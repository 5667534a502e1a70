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
over 40,000 cells. The transaction queue is laid out at 16 entries and the
scheduler at 8 (parameter overrides `DEPTH` and `IDX_W`), and the hazard
tracker at 4 waiting reads per port (`RD_DEPTH`), against 48 and 16 in the
product. The register block, the port front end, the channel wrapper and the
top level have no run. `make gate` runs the top-level smoke test with seven
units replaced by their synthesized netlists (Verilator) and the X-start
reset check on `mdc_top` with the same unit netlists (Icarus), as described
in the Design Description, section 9.4.

## Features

The features below are built and run in the tests of this release.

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
figure. In the throughput tests the PHY model returns every read burst at
one offset inside its read window for the whole run, as a trained PHY does:
seed 1 holds the start of the window and seed 2 its end. Each test is run by
`make top-NAME` (and by `make test`).

| Target | Requirement | Refresh on, seed 1 / 2 | Refresh off, seed 1 / 2 | Make targets | Result |
|---|---|---|---|---|---|
| Sequential read, NPU port over both channels | at least 27.2 bytes per cycle (85%) | 31.19 / 31.19 (97.5%) | 31.75 / 31.75 (99.2%) | `top-perf_seq_npu_ref`, `top-perf_seq_npu` | met |
| Sequential read, CPU port over one channel | at least 13.6 bytes per cycle (85%) | 15.00 / 14.98 (93.8%, 93.6%) | 15.88 / 15.88 (99.3%) | `top-perf_seq_cpu_ref`, `top-perf_seq_cpu` | met |
| Four-port random mix, two reads per write, half row hits | at least 20.8 bytes per cycle (65%) | 20.52 / 19.59 (64.1%, 61.2%) | 20.45 / 19.73 (63.9%, 61.7%) | `top-perf_mix_ref`, `top-perf_mix` | missed |

The mix uses the adaptive page policy, which the specification gives as the
reset value and the policy for mixed traffic, and the reset bank map. The
tests print each channel's data-bus cycles by class. In the refresh-on mix on
seed 1, channel 0 moved data in 64.2% of the window and lost 17.6% to column
spacing, 9.5% to row-command timing, 6.1% to write-to-read turnaround, 0.3%
to refresh and the rest in classes under 1.1% each. With the offset at the
end of the read window (seed 2), 7.5% is lost to the read return offset at
turnarounds.

| Target | Requirement | Measured | Make target | Result |
|---|---|---|---|---|
| Set-point switch overhead (Interface Specification, section 13.3) | at most 64 cycles | worst 21 cycles over 10 back-to-back switches, 20 over all 12 ordered pairs, 10 with refresh postponed to its limit, 9 in the single switch | `top-fsp_back_to_back`, `top-fsp_all_pairs`, `top-fsp_ref_postponed`, `top-fsp_switch` | met |
| Directed back-to-back pattern set on the first legal cycle | at least 98% | 100% (91 of 91) in the rule-group set; 98.54% (9,916 of 10,063) in the full set over both bank organizations, both channels, set points 0 and 3, the maintenance commands and the sequencer's commands | `top-perf_b2b`, `top-perf_b2b_full` | met |

The sequencer's unit test (`make unit-fsp_seq`) measured a worst overhead of
12 cycles over its switches, and checks on each channel that every command
of a switch after its PREA is presented on its first legal cycle. SWITCH_CYC
is compared with the testbench's own count on every switch of the top-level
tests.

The checks below are run by `make ci`, except the models, synthesis and
layout, which run outside CI (`make model`, `make synth`, `make pnr`).

| Check | Result |
|---|---|
| Timing engine never releases a command early, across swaps of the active set (SymbiYosys, abc pdr) | ACT, PRE and PREA, column commands, REFPB and REFAB, MR and ZQ, power-down and self-refresh proved unbounded at 3-bit counters (power group also at 4 bits), with the set allowed to change at every swap point; BMC of every output to depth 16 (`make formal`) |
| No command while the sequencer holds a PHY in a frequency change | proved unbounded for 2 and 3 channels, BMC to depth 40 |
| Read return: every read completes exactly once, in AXI ID order | bounded, no failure to depth 12 (64-bit port, 4 transactions, 4 slots per channel) |
| Transaction queue: no entry lost or duplicated, same-address accesses with a write leave in arrival order | proved unbounded at 4 entries |
| Hazard tracker: the same for chunks | bounded, no failure to depth 11 at full pool size |
| Progress: a request issues within 24 cycles of its starvation limit | bounded, no failure to depth 30, with every command legal |
| Ordering message model and scheduler pipeline model (rumur, `make model`) | no error, no deadlock in their last run (824,304 and 76,720 states); not rerun on this release |
| Line and branch coverage over the tests (`make coverage`, also in `make ci`) | 94.1% of lines and 99.3% of branches, no exclusions, 24 of 24 cover properties hit |
| Mutants (52 one-line faults, deliberate test bugs, `dv/mutants/mutants.tsv`) | 48 killed; M06 and M19 waived with reasons in `dv/mutants/waived.txt`; M33 and M60 survive (known issues) |
| Full-size synthesis, ASAP7 slow corner, 600 MHz (`make synth`) | 703,238 cells, worst slack -1563.2 ps on the source before this release's timing changes; not rerun (see known issues) |

## Known issues

Each line below is a missed target, a failing test, a missing feature or a
weakness that is known. The failing tests stay in `make test` and are listed
in `dv/known_failures.txt`.

- `top-soak` seed 1 stops on a refresh-debt violation (9 refreshes due
  against a postponement limit of 8), which is a missed refresh deadline. In
  the last runs it fell on channel 0 and on channel 1. It follows a change of
  the MR4 rate code to 7 in per-bank mode, with random retraining and update windows of up to 80 cycles, and the
  refresh checker's own debt assertion fires with it. At code 7 one per-bank
  refresh falls due every 60 cycles of that test's set, while the test holds
  a retraining or update window for up to 80 cycles against a programmed
  window length (MAINT_WIN) of one refresh. Interface Specification, section
  12.4, allows a deadline to be missed when a window lasts longer than its
  programmed length, but whether that is what happened here has not been
  traced, so the cause is open. The longer soak (`make top-soak_long`) was not
  run.
- `top-fsp_train_ref_limit` (a retraining request during the drain of a switch
  with refresh at its postponement limit) fails because the test does not
  place its request inside the drain: with no data in flight the drain ends two
  cycles after the switch is accepted. This is a fault of the test, so the
  corner case has no passing top-level test yet.
- The four-port random mix reaches 64.1% of the two-channel peak with per-bank
  refresh and 63.9% without it on seed 1, and 61.2% and 61.7% with the read
  offset at the end of the window (seed 2), against 65% (`make top-perf_mix_ref`,
  `make top-perf_mix`). The scheduler now prefers a column command in another
  bank group (Interface Specification, section 11.2). Nearly every transaction
  needs an ACT, which holds the command bus for two cycles, and column spacing
  still costs 17.6% of the data-bus cycles. Batch thresholds were not tuned.
- In `top-perf_b2b_full`, each switch pattern has one MRW per channel that goes
  out 12 cycles after the testbench's first legal cycle and one ACT 2 cycles
  after tFC has passed. The figure (98.54%) counts them as misses.
- Timing closure at 600 MHz is not shown. The port-side pending terms are now
  registered twice at their source, and the power, calibration, PHY interface,
  refresh, sequencer, write buffer and read-return paths were restructured,
  each unit meeting the cycle alone (`make synth DESIGN=<module>`: read return
  +178.5 ps, port front end +237.6 ps, write buffer +278.5 ps, PHY interface
  +530.1 ps, calibration +432.3 ps, power +374.9 ps, refresh +191.5 ps,
  sequencer +662.1 ps, transaction queue +357.7 ps). The scheduler alone
  misses by 425.4 ps on its input-to-output pick path, because the pick runs
  combinationally into the slot register of the PHY interface unit. The
  full-size `make synth` was not rerun on these changes; its last figure is
  -1563.2 ps on the earlier source.
- Area: the first scheduler stage's per-bank field select is 51% of the
  scheduler's cells (34,864); row, column, slot and port are not yet selected
  once per grant.
- `make pnr` has no passing run. `mdc_addr_map` (3,051 cells) routed with
  every net and no DRC violation but failed hold by 1.2 ps at the fast corner
  before the hold margin was raised. `mdc_qos_arb` (4,003 cells) routed with
  every net, no DRC violation and hold met at both corners, but fails setup at
  the slow corner by 189.9 ps on the `rst_n` recovery path, where the hold
  buffers inserted on `rst_n` add to its 30% maximum input delay. The other
  runs of `syn/pnr_runs.txt` were not finished.
  The register block, the port front end, the channel wrapper and the top
  level have no layout run.
- `make gate` (gate-level smoke test and X-start reset check) has not run.
  The full `mdc_top` netlist does not fit the Icarus compiler in 7 GB, so the
  check uses per-unit netlists.
- Mutants M33 (refresh engine) and M60 (registered frequency acknowledge in
  the top level) survive their tests, `unit-refresh` and
  `top-reset_hs_switch`, and are listed with their reasons in
  `dv/mutants/known_survivors.txt`. M57 and M58 are now killed by
  `top-cal_zq_ref_owed` and `top-refpb_idle_pair`, and M40 by `unit-power`.
- `make ci` took 33 min 46 s in a clean clone on this eight-core machine,
  against the aim of 30 minutes.
- The read-return and hazard-tracker proofs and the progress bound are
  bounded; the progress bound of 24 cycles is the proof's own, tighter than
  the specification's service bound, and has no concurrent form.
- The wake latency charged to an urgent display read accepted just before a
  power-state entry can exceed tSR+tXSR (185 of 192 allowed cycles in
  `top-sr_urgent_display`), because the PWR1 check does not include the two
  cycles by which the port-side terms arrive late.
- The hazard tracker holds 16 waiting reads per port and channel, fewer than
  the read buffer slots. A port direction stalls while its queue is full.
- With a read window (RWIN) of 3 or more, reads are spaced RWIN+1 cycles
  apart, which caps a read stream at 50% of the channel.
- Only NUM_CH = 2 is built and tested. The STATUS and IRQ layouts have room
  for two channels only.
