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

It runs `make lint` (Verilator -Wall and slang), `make elab` (Yosys
elaboration with latch, loop and driver checks), `make test` (every unit
testbench and every listed top-level test, on fixed seeds) and the mutants of
the units whose tests pass. `make model`, `make formal`, `make synth` and
`make pnr` run outside CI.

A single command runs everything CI runs. It needs Verilator 5, slang, Yosys
with `read_slang`, GNU make and a C++ compiler on PATH. `make model` also needs
the Debian package `rumur`, and `make synth` and `make pnr` need the OpenROAD
flow scripts at `$FLOW_HOME`.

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
  capture with window check and out-of-step recovery.
- All-bank and per-bank refresh with postponement, pull-in and MR4 polling.
- Frequency-change sequencer for both channels with held commits, refused
  second requests and device initialization from the boot set point.
- Power-down and self-refresh on idle, ZQ calibration, retraining and PHY
  update handshakes.
- APB4 register block with four timing sets, each with a shadow and a
  committed copy, status, interrupts and per-channel event counters.

The specification is `doc/interface.rst`. The C register header is
`sw/mdc_regs.h`.

## Measured results

The figures below were measured by the top-level tests at the top set point
(600 MHz, refresh disabled unless the test says otherwise).

The table below gives each target, the test that measured it and the
figure. Each test is run by `make top-NAME` (and by `make test`).

| Target | Requirement | Measured | Make target | Result |
|---|---|---|---|---|
| Sequential read, NPU port over both channels | at least 27.2 bytes per cycle (85%) | 31.75 bytes per cycle (99.2%) | `make top-perf_seq_npu` | met |
| Sequential read, CPU port over one channel | at least 13.6 bytes per cycle (85%) | 15.88 bytes per cycle (99.3%) | `make top-perf_seq_cpu` | met |
| Four-port random mix, two reads per write, half row hits | at least 20.8 bytes per cycle (65%) | 15.45 bytes per cycle (48.3%) | `make top-perf_mix` | missed |
| Set-point switch overhead | at most 64 cycles | 5 cycles (testbench count) | `make top-fsp_switch` | met |
| Directed back-to-back pattern set on the first legal cycle | at least 98% | 100% (86 of 86 counted commands) | `make top-perf_b2b` | met |

The sequencer's unit test (`make unit-fsp_seq`) measured a worst overhead of
33 cycles over 23 switches with up to 16 mode-register writes each.

The formal and model results below come from `make formal` and `make model`,
which run outside CI.

| Check | Result |
|---|---|
| Timing engine never releases a command early (SymbiYosys, abc pdr) | ACT, PRE and PREA, column commands, REFPB and REFAB, MR, ZQ, power-down and self-refresh commands proved unbounded at 3-bit counters; the MR, ZQ and power group also at 4-bit counters; the 4-bit runs of the other groups were undecided after 15 minutes and are not in the task list |
| No command while the sequencer holds a PHY in a frequency change | proved unbounded (abc pdr) for 2 and 3 channels |
| Ordering message model and scheduler pipeline model (rumur) | no error, no deadlock (824,304 and 76,720 states) |
| Mutants (30 one-line faults, deliberate test bugs, `dv/mutants/mutants.tsv`, `make mutants`) | 28 killed (M26 by a directed scheduler case added after the first run), M06 and M19 survive and are waived with reasons in `dv/mutants/waived.txt` |


## Known issues

Each line below is a missed target, a failing test, a missing feature or a
weakness that is known.

- The four-port random mix reaches 48.3% of the two-channel peak against a
  65% target (`make top-perf_mix`, listed in `dv/known_failures.txt`).
- `make synth` did not complete: Yosys's ABC mapping of the scheduler's first
  stage (`mdc_sched_s1`) ran for over an hour without finishing, so there is
  no cell count or slack figure yet. `make pnr` was not run.
- Coverage (`make coverage`) is not built yet, and `make formal` and the full
  mutant run are not yet part of CI.
- The formal proof of the timing engine is unbounded only at 3-bit counters
  for ACT, PRE, column and refresh commands. It assumes one timing set for the
  whole run, so a swap of the active set is covered by simulation only.
- SWITCH_CYC read 10 cycles where the testbench counted 5 for the same switch.
  The two use different counting rules and are not compared by any test.
- The mid-traffic reset test turns off the PHY model's open-bank and FSP
  alternation checks during initialization, because initialization runs the
  frequency handshake before the PREA that closes banks left open by a reset.
- All-bank refreshes of the two channels are not aligned. Each channel has its
  own tick counter, and the two run in step from reset.
- PHY update, retraining, power states, ZQ calibration and MR4 polling are
  tested by unit testbenches only. No top-level test enables them, and the
  display urgency input stays at 0 in the top-level tests.
- The hazard tracker holds 16 waiting reads per port and channel, fewer than
  the read buffer slots. A port direction stalls while its queue is full.
- With a read window (RWIN) of 3 or more, reads are spaced RWIN+1 cycles
  apart, which caps a read stream at 50% of the channel.
- `phy_rd_valid` and `phy_rd_data` reach the capture logic without an input
  register, which is a timing risk not yet measured.
- Only NUM_CH = 2 is built and tested. The STATUS and IRQ layouts have room
  for two channels only.

