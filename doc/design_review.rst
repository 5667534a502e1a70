============================
Mamey-DMC Design Review
============================

1. Method
=========

The plan of the block was reviewed before design work by readers who had no
part in it and were given only the requirements and the plan. They worked
concrete cases through it (operations meeting on one state, full queues,
errors and resets in mid-operation) and recomputed its budgets. A second
reading of the plan and the requirements added the cases R1 to R5. Every fault
that could be shown with a failing case is listed below with its fix and the
test or run that covers it. The status column says whether that test or run
exists and passes in this release. Every finding names its top-level test.

2. Findings
===========

The findings are listed in the table below. Severity is one of data
corruption, device timing violation, hang, refresh deadline miss, performance
or timing closure.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 25 10 25 25 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - O1
     - A read that depends on a queued write of the other direction waits for the starvation limit under a read stream.
     - Performance
     - An entry that a current-direction entry depends on counts as the current direction, and a batch ends when its direction has nothing eligible.
     - tb_sched directed case (read waiting on a write of the other direction); top-level write-then-read under a read stream; top-level xport_latency
     - Passing
   * - O2
     - Masked writes to one bank ignore the masked-write spacing.
     - Device timing violation
     - Per-bank tCCDMW counter, a field in every timing set, checked by the device model.
     - tb_timing tCCDMW pattern; tb_sched masked-write stream; tb_models tCCDMW check fired on a deliberate violation; top-level axi_bursts (strobed writes) and perf_b2b (tCCDMW pattern)
     - Passing
   * - O3
     - With registered legality the two-stage pick lagged two commands, so an ACT could break tRRD or a RD tRCD.
     - Device timing violation
     - The timing engine output covers every issued command, with a registered pairwise table for the command in the slot register. S1 only chooses heads.
     - tb_timing (every output bit compared with a rule scoreboard each cycle); tb_sched row-miss stream; sched.m pipeline model; formal proof of the timing engine (see status); top-level perf_b2b and perf_b2b_full, and the device model in every top-level test
     - Passing; proof unbounded at 3-bit counters
   * - O4
     - Queued hits that cannot issue hold rows open and block misses.
     - Performance
     - Only eligible hits of the current direction bar a traffic PRE.
     - tb_sched read-miss behind a write hit; random-mix target run; top-level perf_mix and perf_mix_ref
     - Directed case passing; random-mix target missed (63.9%, 64.1% with refresh, seed 1)
   * - O5
     - A refresh at its limit or a starved entry never gets its PRE under a row-hit stream.
     - Refresh deadline miss, starvation
     - Deadline masking of column commands and ACTs to the target banks, the forced PRE ignores the hit rule, and a starved entry masks other column commands to its bank.
     - tb_sched starved entry under a hit stream and forced maintenance; tb_refresh force under load; top-level audio_starve and perf_mix_ref
     - Passing; perf_mix_ref misses its throughput target only
   * - L1
     - Retraining or a PHY update at the refresh limit misses a refresh.
     - Refresh deadline miss
     - The refresh engine restores headroom for the programmed window before a training or update window is acknowledged.
     - tb_refresh headroom handshake; tb_calib debt at the limit with a long training window; top-level cal_train_update, fsp_train_ref_limit
     - Unit passing; cal_train_update and fsp_train_ref_limit are in make test, see the README known issues for their last results
   * - L2
     - A switch reads the target set twice when a commit or a second request lands mid-switch.
     - Data corruption
     - The sequencer latches the target, commits to the target are held until the switch ends, and a second request is refused.
     - tb_regs held commit and refused switch; tb_fsp_seq commit to the target mid-switch and second request; top-level fsp_back_to_back and fsp_uncommitted
     - Passing (unit, fsp_back_to_back, fsp_uncommitted)
   * - L3
     - A decode-error chunk never enters a pool and hangs its port, leaking its slot.
     - Hang
     - Error chunks retire at split: write beats are dropped without a slot, read slots are marked arrived with an error.
     - tb_port capacity-boundary bursts repeated past the audio port's buffer depth; top-level capacity test; top-level axi_capacity
     - Passing
   * - L4
     - A dropped or late read burst shifts data onto the next read with OKAY.
     - Data corruption
     - Window check, out-of-step recovery with SLVERR for every captured read, read windows kept apart by RWIN+1.
     - tb_phy_if fault injection (dropped, late by one and two, early, missing beat, unexpected data); top-level PHY fault test; top-level phy_faults
     - Passing
   * - B1
     - S2 held about 27 logic levels.
     - Timing closure
     - S2 chooses among sixteen registered heads with exact legality from the timing engine.
     - make synth (scheduler alone: make synth DESIGN=mdc_sched)
     - Full size (make synth, 650,011 cells): S2 has no failing endpoint of its own (+1018.1 ps), but the head registers fail by 425.2 ps and the slot register by 362.5 ps on paths from the slot register through legality and the maintenance requests. The scheduler alone meets the cycle on every internal path and misses its 30% output budget by 239.6 ps on the pick terms to the refresh engine. Missed
   * - B2
     - A full dependency matrix in the hazard tracker does not fit.
     - Area and timing
     - One index to the youngest pending write per chunk, one read and one write search per channel per cycle.
     - msg.m message model; tb_hazard; make synth; top-level axi_xport
     - Model, proof (hazard, bounded to depth 11) and tests passing; full size +136.7 ps on the earlier source
   * - B3
     - A switch at the refresh limit overran the 64-cycle budget about twenty times.
     - Target missed
     - Refreshes are paid only to restore headroom for the blackout, and each MRW is presented while the previous spacing runs.
     - tb_fsp_seq overhead measurement with late refresh preparation; top-level switch measurement; top-level fsp_ref_postponed, fsp_all_pairs
     - Overhead met (21 cycles worst at the top level, 10 in fsp_ref_postponed)
   * - B4
     - S1 held two 48-way reductions in series.
     - Timing closure
     - S1 takes two cycles and registers its per-bank summaries.
     - make synth (scheduler alone: make synth DESIGN=mdc_sched)
     - Full size +659.6 ps on the earlier source
   * - B5
     - One channel's refresh stalls the NPU stream on both channels.
     - Target at risk
     - NPU read buffer of 128 chunks per channel, aligned all-bank refreshes, per-bank refresh of idle pairs.
     - Sequential-read target run with refresh enabled; top-level perf_seq_npu_ref (per-bank refresh at the nominal rate)
     - Passing (97.5% with refresh)
   * - B6
     - The random mix is bounded by the command bus.
     - Target margin
     - None in the structure. The test uses adaptive auto-precharge and write batches of at least twelve chunks, and a miss is listed with its figure.
     - Random-mix target run; top-level perf_mix and perf_mix_ref
     - Target missed (63.9%, 64.1% with refresh, seed 1)
   * - R1
     - A stale S1 head sends a read to a bank that a maintenance PRE has just closed.
     - Data corruption
     - Every command that changes a bank's row state, maintenance PRE and PREA included, invalidates the heads of the affected banks at once.
     - tb_sched stale-head case; sched.m with maintenance invalidation; top-level refresh_pb and refpb_faw_on (maintenance PRE under traffic)
     - Passing
   * - R2
     - Two starved entries on one bank mask each other, and a starved or urgent read waits on a write that cannot be picked.
     - Hang
     - Only the oldest starved entry of a bank masks, and an override passes to the entry it depends on.
     - tb_sched two starved entries with a dependency; top-level audio_starve
     - Passing
   * - R3
     - A commit held during a switch copies a half-rewritten shadow.
     - Data corruption
     - APB writes to a set whose commit is held wait until the commit has been applied.
     - tb_regs held commit with a stalled shadow write; top-level fsp_uncommitted (rewritten shadow, commit written later or never)
     - Passing
   * - R4
     - After a reset at a high set point, initialization runs boot timings on the fast clock.
     - Device timing violation
     - Initialization first requests the boot set point from the clock manager and both PHYs and waits for their acknowledgements.
     - tb_fsp_seq initialization after reset; top-level reset_mid_switch_fsp1 and reset_mid_switch_fsp0
     - Passing
   * - R5
     - Urgent display reads starve an audio write already in the queue.
     - Starvation
     - Heads past their starvation limit rank above urgent display columns, and reads are held while a write is past its limit.
     - tb_sched urgent reads every 8 cycles against a starved write; top-level qos_urgency
     - Passing

3. Corner cases of the requirements
===================================

Each corner case that the requirements name has its own top-level test, listed
below with the result of its last run (seed 1).

.. list-table:: Corner cases
   :header-rows: 1
   :widths: 40 25 35

   * - Corner case
     - Top-level test
     - Status
   * - A switch requested while refresh is postponed to its limit
     - fsp_ref_postponed
     - Passing
   * - A retraining request arriving mid-drain of a switch
     - fsp_train_mid_drain
     - Passing; one retraining per channel as required
   * - A retraining request while refresh is at its postponement limit
     - fsp_train_ref_limit
     - In make test; see the README known issues for its last result
   * - An urgent display read pending at self-refresh entry
     - sr_urgent_display, pwr_wake_urgent
     - Passing
   * - Per-bank refreshes interleaved inside four-activate windows
     - refpb_faw_on, refpb_faw_off
     - Passing
   * - A switch to a set point whose registers were rewritten but not committed
     - fsp_uncommitted
     - Passing; the devices see exactly the committed values
