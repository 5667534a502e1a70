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

4. Review of the timing-closure change
======================================

The change that closes the 600 MHz cycle was reviewed in the same way as the
plan (section 1). The change forms every legality output of the timing engine as a
registered term with a mask for the command in the slot register, lets every
maintenance requester learn of its grant from its own command in the slot
register, registers the aligned all-bank refresh between the channels, and
makes the sequencer start the PREA of a switch on both channels together. The
review read the requirements, the Interface Specification, the Design
Description with the whole change applied (section 6 on the maintenance contract,
sections 12, 13 and 15 of the specification) and the port list of the top
level. No RTL was read. Each case was worked cycle by cycle through the
documents and then driven at the ports by a top-level test, which checks the
outcome with the device model, the AXI reference model and its own log of the
command slots. The tests ran on this source, which holds the timing-engine
and maintenance parts of the change, and on the whole change applied to it
(the scheduler, refresh and queue parts merged in as well).

4.1 Findings
------------

The findings are listed in the table below, with the severities of section 2
and one more, exactness, for a command that goes out later than its first
legal cycle where the scheduler intends it (Interface Specification,
section 5.4). Results are for seed 1.

.. list-table:: Findings on the timing-closure change
   :header-rows: 1
   :widths: 5 25 10 25 25 10

   * - ID
     - Failing case
     - Severity
     - Fix proposed
     - Covered by
     - Status
   * - T1
     - Slot mask with a spacing programmed at 1. Eight reads to closed banks are queued behind a REFAB with tRRD, CAACT and tFAW imposing nothing beyond one command per cycle, so the ACTs have consecutive first legal cycles. A mask decoded from the opcode alone (an ACT in the slot holds every ACT for tRRD and CAACT, normally 2) would send each ACT one cycle late.
     - Exactness
     - Derive the slot mask from the programmed values of the active set, as the pairwise table of the Interface Specification, section 5.4, requires.
     - top-level review_act_one (42 ACT pairs, each checked against the first legal cycle of the device model)
     - Passing on this source and with the whole change applied, 42 ACTs on their first legal cycle
   * - T2
     - Two commands of one maintenance requester are at least two cycles apart, because a requester sees its grant only in the slot register (Design Description, section 6.1). Where the spacing and the CA occupancy of the first are at most 1 (MRW after MRW with tMRW and CAMR at 1, PRE after PRE of the refresh engine with tPPD and CAPRE at 1) the second goes out one cycle after its first legal cycle. The Interface Specification, section 5.4, lists no such case, and section 13.1, step 7, requires each MRW on its earliest cycle.
     - Exactness, switch overhead
     - List the case among the late-by-design cases of section 5.4 for every requester, not only in section 13.1, step 7 (as the change now does for the sequencer), and count it in the overhead budget of section 13.3 (up to MRCNT+1 cycles per switch).
     - top-level review_mrw_one (switch with MRCNT 16 and tMRW, CAMR at 1 under traffic, spacing of the 18 MRWs on each channel)
     - Passing, where section 13.1, step 7, gives the sequencer its extra cycle (18 MRWs two cycles apart on each channel). Section 5.4 now lists the case for every requester. The overhead budget of section 13.3 is not changed
   * - T3
     - The Design Description, section 6.3, claims that the two-cycle spacing of T2 costs no first legal cycle at every set point of the testbench, but its list of spacings has no rule between a REFPB and the next PRE of the refresh engine. Only CAREF (1 in every timing set of the testbench) spaces them, so a per-bank headroom payment with rows open (a PRE of the next pair right after a REFPB) sends each such PRE one cycle late.
     - Exactness
     - Correct the claim and add the pair to the list of section 6.3 and to the exceptions of the Interface Specification, section 5.4.
     - top-level review_refpb_pre (per-bank headroom payments before PHY update windows with every bank open, six on each channel, each PRE after a REFPB checked against the cycle that section 5.4 allows and every other command of the payment against its first legal cycle)
     - Text fixed. The Design Description, section 6.3, and the Interface Specification, section 5.4, now name the PRE after a REFPB as a late-by-design case. The refresh engine now builds the step after a REFPB in the grant cycle of that REFPB (Design Description, section 6.5), and review_refpb_pre passes on seed 1 with each of the 80 such PREs two cycles after its REFPB
   * - T4
     - A refresh falls due in the cycle in which PDE is in the slot. The refresh engine builds its request from its own registers and the slot broadcast, and the checks of the Design Description, section 6.2, name bank state only, so nothing written stops the REFAB in the cycle after PDE, which section 4.1 forbids. The same holds for MRW, which section 4.1 sends only with every bank closed and section 6.2 does not check.
     - Device timing violation
     - Add the power state after the slot command (no command but PDX after PDE, none but SRX after SRE) and the all-closed rule of MRW to the checks of section 6.2.
     - top-level review_pde_vs_due (PDE swept over 15 cycles around a refresh due, device model state checks)
     - Passing on this source and with the whole change applied (PDE 2 to 10 cycles before the REFAB mark, none later, no command in power-down). Section 6.2 open
   * - T5
     - With LAT_U3 at 0, axi2_urgency rises to 3 in cycle u, one cycle before the SRE of an idle channel is due. The SRE still goes out in cycle u+1, so it was picked in the cycle in which its cause appeared, while the Interface Specification, section 15, holds off an entry command from that cycle. An urgent display read can then wait tSR+tXSR that LAT_U3 forbids.
     - Performance (display wake latency)
     - State in section 15 how late the urgency level is seen (one cycle here, more once requests are built from registers only) and include that delay in the wake-latency bound, or gate entry commands in the pick with the urgency level of the same cycle.
     - top-level review_urgency_race (rise swept from 0 to 4 cycles before the predicted SRE)
     - Fixed. Section 15 keeps every entry command off the slot from the cycle after its cause, and an entry command picked before a rise of the urgency level is withdrawn from the slot (Design Description, section 2). Passing on offsets 0 to 4, unit-power checks the withdrawal at PDE, SRE and PREA
   * - T6
     - A read accepted just before a power-down or self-refresh entry. The Interface Specification, section 15, lets an entry command picked up to t+1 (t+2 once the manager registers the port-side terms once more) go out, and the read then waits for at most one entry and one exit. The AR handshake was swept across that boundary.
     - Performance
     - None needed on the source of this release. The boundary of the test moves with section 15.
     - top-level review_pd_entry_race, review_sr_entry_race
     - Passing on this source and with the whole change applied, with the entry on the slot at t+3 at the latest (t+2 before the maintenance part)
   * - T7
     - All-bank mode. Channel 0 re-reads one row and postpones its refreshes to POSTPONE 2, and channel 1 is idle in power-down. At a due, channel 1 leaves power-down and is ready, and channel 0, whose debt is positive, can join (section 12.7), but nothing makes a joining channel close its banks against the row-hit rule before its own deadline. Channel 1 then stays awake with its request pending, which blocks its next entry (section 15), for a whole refresh interval, although section 12.7 says that a refresh another channel postpones does not keep an idle channel awake.
     - Performance (power)
     - Let a channel join only when its own refresh can go out (at its deadline, or with its banks closed), so that an idle channel refreshes alone while the other postpones under traffic, or mask the hit rule of a joining channel.
     - top-level review_join_power (channel 1 PDX to REFAB checked against one refresh interval, REFAB pairs, and self-refresh kept while channel 0 refreshes alone)
     - Fixed. A joined refresh is now requested at its deadline, so channel 0 closes its banks against the row-hit rule once channel 1 is ready (Interface Specification, section 12.7). Passing on this source (channel 1 awake 22 to 24 cycles for its REFAB, all 6 REFABs paired)
   * - T8
     - The Interface Specification, section 15, sends a channel out of power-down when the all-bank refresh of the other channel needs it to join and cites section 12.2 for that rule. The join is specified in section 12.7.
     - Documentation
     - Cite section 12.7.
     - None (reading)
     - Fixed. Section 15 cites section 12.7
   * - T9
     - First command after the swap of a switch. With TRAIN_EN at 0 a ready traffic command goes out exactly max(tFC, 6) cycles after the swap (section 13.1, step 11), with the swap in the cycle after the first one with clkm_req and clkm_ack low (section 13.3). Checked with tFC of 2, 9 and 0 and traffic queued through the switch.
     - Exactness
     - None needed.
     - top-level review_swap_first
     - Passing on this source and with the whole change applied. The maintenance part adds one overhead cycle a switch (12, 8 and 16 cycles before it, 13, 9 and 17 with it)
   * - T10
     - A refresh forced at POSTPONE against a row-hit stream on both channels. The refresh change registers the join between the channels, so both REFAB commands go out one cycle after the first cycle legal on both channels (section 12.7 of the change: ready in cycle n, REFAB in n+2). Section 12.2 still says that a forced refresh goes out as soon as its banks are closed and the timing rules allow, and section 5.4 does not list the join among the late-by-design cases, so every aligned REFAB counts as a miss of the first-legal-cycle target.
     - Exactness
     - Add the registered join to the late-by-design cases of section 5.4 and to the forced-refresh sentence of section 12.2.
     - top-level review_ref_hit_stream (PRE, PREA and REFAB of each forced refresh against the first legal cycle on both channels, one join cycle allowed once the change lands)
     - Passing with the whole change applied, with one join cycle allowed (all 16 REFABs one cycle after their first legal cycle, as section 12.7 says). Sections 12.2 and 5.4 now list the join cycle
   * - T11
     - Section 12.7 of the refresh change lets a ZQL forced at its deadline on channel A in cycle n+1 make A miss the joint REFAB of n+2, and B then refreshes alone. A's refresh has reached its deadline, so B can still join it (its debt is above -PULLIN), and A may go alone only while B cannot join. A therefore waits for B to be ready again, about tRFCab later, and B refreshes twice. The programming condition of section 12.8 (all-bank row tRFCab + tRPab + 8) leaves no room for that wait, so A's debt can pass POSTPONE at the limit of the condition.
     - Refresh deadline miss
     - Count a channel that has just refreshed alone in a split pair as unable to join until its next due, so that the late channel issues alone, or add tRFCab to the row of section 12.8.
     - None (found by reasoning, the ZQ deadline is not placed from the ports). top-level cal_zq and fsp_all_pairs pass the section 12.7 assertion of the block
     - Fixed in the design. A channel is not ready while another maintenance request of its channel is valid, so the pair no longer splits. A channel that has issued a REFAB alone, or SRX, cannot join a refresh at its deadline until a REFAB is legal on it again, so no REFAB at its deadline waits for tRFCab or tXSR of the other channel; it still joins other refreshes, which wait, so that two idle channels do not take turns at their pull-ins. Sections 12.7 and 12.8 state both. top-level review_t11 passes on this source (on the source before the join changes it gave 30 split pairs and a worst wait of 171 cycles against 189)
   * - T12
     - The Design Description, section 3, and the Interface Specification, section 5.4, still describe the correction for the slot command as a pairwise table derived at the swap, while the timing change forms every output as a registered term with a mask for the slot command. Neither document says whether the mask follows the programmed values (T1).
     - Documentation
     - Describe the registered terms and the slot mask in section 3, and say in section 5.4 that the mask is derived from the active set.
     - None (reading)
     - Fixed. The Design Description, section 3.1, now describes the registered terms and a slot mask decoded against flags of the derived table that say whether each spacing exceeds one cycle
   * - T13
     - The wake-latency table of the Interface Specification, section 15.1, gives max(tCKE+4, 10) + tXP for power-down and says that the charged latency exceeds the compared tCKE + tXP by 4 cycles. That holds only for tCKE of 6 or more. The top set point of the testbench has tCKE 5, where the excess is 5, and its three lower set points have tCKE 3, where it is 7. Self-refresh is the same below a tSR of 6 (3 and 2 at the two lowest set points, an excess of 7 and 8).
     - Performance (display wake latency)
     - State the excess as max(4, 10 - tCKE) and max(4, 10 - tSR), or compare the bound of section 15.1 itself with 16 * LAT_Un.
     - None (recomputed from the documents)
     - Fixed in the design. Section 15 now compares the charged latency of section 15.1 itself with 16 * LAT_Un, so no excess remains; unit-power checks both sides of the limit in each term of the latency, top-level sr_urgent_display and sr_urgent_display_sweep check the self-refresh row and pd_urgent_display, pd_urgent_display_ref and wake_lat_rule the power-down row at the top set point, and sr_urgent_display_sp1 to sr_urgent_display_sp3 check both rows at the other three set points with charges equal to their bounds (passing on this source)
   * - T14
     - A maintenance request meets a traffic pick on one bank. Per-bank refresh at POSTPONE 1 with no pull-in, so every REFPB is forced, under reads and writes to random rows of every bank: with the open page policy the refresh PRE meets row misses and hits, and with the closed policy every column command closes its row, so a refresh PRE can meet an auto-precharge to the same bank and a REFPB an ACT to its pair in the same cycle. Section 6.2 of the Design Description withholds such requests for one cycle.
     - Device timing violation
     - None needed.
     - top-level review_refpb_traffic (about 3,100 ACT, 1,550 PRE and 1,550 auto-precharges per channel, 89 REFPB, device model bank-state, tRFCpb, tpbR2act and deadline checks)
     - Passing on this source. The refresh engine's own checker had failed here (refresh step after a precharge missing or retargeted, first at 5,923,685 ps on channel 0), because a forced step was moved to another pair in the cycle in which its PRE was picked, which left the first pair unmasked for a cycle. A refresh at its deadline now keeps its pair (Interface Specification, section 12.3)

4.2 Budgets
-----------

The budgets that the change states or moves were recomputed from the
documents with the values of the top set point of the testbench (tRFCab 168,
tRPab 13, tCKE 5, tXP 5, tSR 9, tXSR 173, tMRW 6 and tMRD 9 cycles). They are
listed in the table below.

.. list-table:: Budgets of the change
   :header-rows: 1
   :widths: 20 20 40 20

   * - Budget
     - Stated
     - Recomputed
     - Result
   * - Aligned all-bank join (Interface Specification, section 12.7)
     - One cycle: both channels ready in cycle n, both REFAB commands in n+2
     - One cycle after the later of the two first legal cycles. A joining channel in power-down first needs PDX, the rest of tCKE and tXP.
     - Adds up. Measured one cycle on all 16 REFABs of review_ref_hit_stream with the whole change applied. Missing from section 5.4 (T10)
   * - Forced refresh against the programming condition (section 12.8)
     - All-bank row tRFCab + tRPab + 8, 189 cycles
     - Deadline presentation 3 cycles after the due, PREA after tRAS or tWTP of the last traffic command (26 or 28), tRPab and the join cycle give about 46 cycles before the REFAB, which fits. The split pair of T11 adds about tRFCab.
     - Adds up once T11 is fixed, because a REFAB no longer waits for tRFCab or tXSR of the other channel
   * - Switch overhead (section 13.3)
     - 64 cycles
     - The change adds one cycle for the registered idle state of step 8, and one cycle per MRW where tMRW and CAMR are at most 1 (MRCNT+1 at most). The hold of an MRW includes tMRD, so those MRW cycles count as waits unless tMRD is also at most 1. From the worst of 21 cycles before the change, at most 21 + 1 + 17 = 39.
     - Adds up. Measured with the whole change applied: 13, 9 and 17 cycles (review_swap_first)
   * - Wake latency of an urgent display read (section 15.1)
     - The charged latency exceeds the compared tSR + tXSR or tCKE + tXP by 4 cycles
     - Self-refresh: max(9 + 4, 10) + 173 = 186 against 182, 4 more. Power-down: max(5 + 4, 10) + 5 = 15 against 10, 5 more.
     - Did not add up for tCKE or tSR below 6 (T13). Section 15 now compares the charged latency itself

5. Review of the pick-loop restructuring plan
=============================================

The plan for the pick loop at 600 MHz (Design Description, section 2.1) was
read against the Interface Specification by a reader with no part in it,
before the RTL of its later steps was written. The reader ran no build or
simulation and worked each case from the documents and the RTL of the plan's
starting point. Sections 11 and 12.2 to 12.7 of the specification were not
read in full, and maintenance requests through the registered conflict set,
a head whose entry leaves the queue in the cycle its legality is registered,
reset in mid-operation, the MRW and ZQ commands of a switch and per-bank
refresh pairs were not worked through. The findings are listed in the table
below. P1, P3 and P4 have tests, which pass on this source. P2 has no top-level
test (see its row). P5 to P8 are answered by the synthesis runs named in
their rows, and legality from registers, which P1 to P4 and P7 concern, is
not built.

.. list-table:: Findings on the pick-loop plan
   :header-rows: 1
   :widths: 6 40 12 22 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test
   * - P1
     - Four-activate window with tRRD and CAACT at 1 and tFAW at 8. ACTs to banks 0 to 3 are in the slot in cycles 0 to 3 and head 4 holds an ACT. The legality of head 4 was registered in cycle 2 and counts three ACTs, and its conflict set holds only spacings longer than one cycle, so a fifth ACT would go out in cycle 4. The same holds for a REFPB with CTRL.REFPB_FAW set.
     - Device timing violation
     - The ACT bit of the conflict set (and REFPB's under REFPB_FAW) is set when the window term for an ACT in the slot is false, and the registered term takes the window for any other slot.
     - loop_faw (fifth ACT on the end of tFAW after four in a row), loop_faw_refpb_on and loop_faw_refpb_off (REFPB in the window with REFPB_FAW set and clear). Passing on seeds 1 and 2 on this source.
   * - P2
     - A conflict set of single class bits cannot express "this class and this bank group". With bank groups, tWTR_L 3, tWTR_S 1 and CACOL 1, a WR to group 1 in the slot makes an RD to group 0 legal in the next cycle and one to group 1 two cycles later. Either form of the plan's set delays one of them or releases one early. tCCD_L and tCCD_S behave alike.
     - Lost exactness, or a timing violation with the narrower set
     - Three class vectors per head (same bank, same group or pair, elsewhere), each gated by the slot's one-hot bank or group before the reduction.
     - None at the top level. A test with a write batch to one group and reads waiting in another group and in the same group, at tWTR_S 1 and tWTR_L 3, was run on this source. The batch turned to reads two cycles after its last WR, whether it ended because no write was left or at BATCH_MAX, so the first RD went out three cycles after the WR, a delay that sections 5.4 and 11.1 of the Interface Specification allow. No RD was therefore intended in the cycle after a WR, the case was not built and the test was not kept. Starved writes and urgent display reads were not tried. The tCCD form cannot run at the top level, because two RD or two WR one cycle apart overlap their two-cycle bursts (sections 4.2 and 4.3). Both forms are left to the unit testbench of the timing engine and the scheduler.
   * - P3
     - PDX in the slot in cycle n with tXP at 1 and an ACT ready: the ACT is legal in n+1 (section 5.4). A legality formed only by AND terms cannot make a command legal again in the cycle after an exit, so the ACT would go out in n+2. SRX at tXSR 1 is the same.
     - Lost exactness
     - Form the registered base term with the previous cycle's grant, or keep an OR term for the exit classes.
     - loop_pd_exit and loop_sr_exit (PDX on tCKE and SRX on tSR with reads queued, first ACT at tXP or tXSR 1). They failed on the loop before this change, with the ACT two cycles after the exit, because the power-state manager held traffic through the exit's own slot cycle. The hold now ends in that cycle, and both pass on seeds 1 and 2.
   * - P4
     - A timing-set swap: the derived table takes the new set one cycle after the swap and the conflict set one cycle later still, so with tRRD 1 in the old set and 3 in the new, an ACT in cycle s+1 would let another ACT out in s+2. The sequencer keeps the slot empty for at least 6 cycles after a swap, but the timing proof allows a command in the cycle after the swap.
     - Timing violation in the proof's setting only
     - Form the conflict set from the derived table's next value.
     - Timing proof, task act: the harness already leaves the cycle after a swap free, and task swap reaches an ACT there with tRRD raised from 1 to 3 and lowered from 3 to 1. Proved and reached on this source.
   * - P5
     - The worst scheduler row of the breakdown (-222.8 ps) ends at a checker-only output, whose slack comes from the output delay of the unit run. The same path into a slot flop has about +245 ps.
     - Timing budget (misranked)
     - Checker-only outputs are taken out of the unit run's paths, and the paths are ranked again.
     - Built: the checker-only outputs have a false path in the scheduler's unit run. make synth DESIGN=mdc_sched then ranks the drop input to the head registers first (-196.3 ps at the input delay of the unit run), and the slot register to itself at +474.4 ps (Design Description, section 2.1).
   * - P6
     - A slot bit reaches 16 bank timing units per channel, and each reads the write and ACT classes several times, so one copy for the timing-engine group has up to 128 loads before logic sharing, not about 32.
     - Timing budget
     - One copy per bank group for the bank timing units, loads counted per copy.
     - Built as one copy per bank group. Counted in make synth DESIGN=mdc_timing, one copy drives up to 192 pins, because each bank timing unit reads a class bit at about 48 pins, and in make synth DESIGN=mdc_chan no slot flop drives more than 27 loads itself. The loop meets 600 MHz from flop to flop in that run (+120.8 ps worst).
   * - P7
     - The legality term is four or five gate levels from flops, not about three, and five or six in the form of P2.
     - Timing budget
     - State the level count of the exact form.
     - Legality from registers is not built. The present legality term is two buffers and eight logic levels after the slot field in make synth DESIGN=mdc_timing (+198.8 ps).
   * - P8
     - The slot already holds a command class and a one-hot bank, but the batch counter and the first stage still decode the opcode, and the worst path runs through that decode. The refresh engine's failing path (-6.7 ps) is missing from the breakdown.
     - Documentation
     - The note says that its first step adds only copies and the traffic column bit, and lists the refresh path.
     - The first stage and the batch counter read their own traffic-column flop. The queue and the maintenance requesters still decode the encoded opcode of their copies, and no lint rule was written.
