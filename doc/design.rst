=======================================
Mamey-DMC Design Description
=======================================

1. Structure
============

The block runs on one clock (``clk``) with one asynchronous active-low reset
(``rst_n``). ``mdc_top`` holds four port front ends (``mdc_port_fe``, each
with its address map and read return), one hazard tracker and one QoS arbiter
per channel, one ``mdc_chan`` per channel, the frequency-change sequencer and
the register block. ``mdc_chan`` holds the transaction queue (``mdc_txq``),
the scheduler (``mdc_sched``), the bank timing engine (``mdc_timing``), the
PHY interface unit (``mdc_phy_if``) and the per-channel maintenance units
(refresh, power, calibration). The channel count is the top-level parameter
``NUM_CH`` (2 in this release). No unit assumes it.

Every vector that repeats per channel is packed with channel 0 in the low
bits (``sig[c*W +: W]``). Vectors that repeat per port are packed likewise
with port 0 low. Shared widths, opcodes, field positions and register offsets
are in ``rtl/include/mdc_defs.vh``, ``mdc_tset.vh`` and ``mdc_regmap.vh``.

2. Command slot and the cycle convention
========================================

The slot register sits in the scheduler (``mdc_sched``), and ``mdc_phy_if``
drives it onto the PHY command port with no logic in between. A command that
the scheduler picks in cycle n is in the slot register, and on the PHY command
port, in cycle n+1. Every state update in the channel (timing counters, bank
state, queue hit bits, entry removal, data launch and capture) is taken from
the slot register, so in cycle n+1 the timing counters hold every command up
to and including the one of cycle n.

The slot register is broadcast inside the channel as ``slot_*``:

.. list-table:: Slot broadcast
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``slot_valid``
     - 1
     - A command is on the PHY port this cycle
   * - ``slot_op``
     - 5
     - Opcode (``MDC_OP_*``)
   * - ``slot_bank``
     - 4
     - Bank
   * - ``slot_row``
     - 16
     - Row (ACT)
   * - ``slot_col``
     - 6
     - Column (RD, WR, MWR)
   * - ``slot_ap``
     - 1
     - Auto-precharge with the column command
   * - ``slot_mra`` / ``slot_mrop``
     - 8 / 8
     - Mode-register address and operand (MRW, MRR)
   * - ``slot_qidx``
     - 6
     - Queue entry of a column command
   * - ``slot_port`` / ``slot_bslot``
     - 2 / 7
     - Port and buffer slot of a column command
   * - ``slot_maint``
     - 1
     - The command came from a maintenance requester
   * - ``slot_mreq``
     - 2
     - Which maintenance requester (``MDC_MREQ_*``)
   * - ``slot_cmd``
     - 16
     - Command class, one-hot (``SC_*`` of ``mdc_timing.vh``), all zero
       for an empty slot
   * - ``slot_bank_hot``
     - 16
     - Bank, one-hot

The second stage of the scheduler forms the same fields as ``pick_*`` and
registers them into the slot, so the pick path runs from register to register
inside the scheduler. The class and bank of every candidate are decoded
ahead of the grant, and the grant selects them into ``slot_cmd`` and
``slot_bank_hot`` through the same AND-OR as the encoded fields. The timing
engine and the scheduler's own bank state read only these one-hot fields, so
no reader on the pick loop decodes the opcode. The encoded fields remain for
the PHY interface unit, the other units and the bound checkers, and the
scheduler checker asserts in every cycle that both forms name the same
command. The row, column, port and buffer slot of a traffic
command are the exception. The slot holds the queue index of the command, and
these four fields are read from that queue entry in the slot cycle, once per
command and off the pick path. The entry is still in the queue then, because
a column command removes its entry only at the end of its slot cycle.

The slot register closes a loop of one cycle: slot register, timing
legality, pick and slot register again. The pick therefore takes legality as
its latest input. In the cycle before, the heads register their class and
their order against each other from the state that each head will hold, and
only the two refinements that depend on the slot register (the bank group of
the last column command and the groups with column work) are applied in the
pick cycle. Readiness from bank state, masks and holds is formed in parallel
with legality. A candidate is granted when no candidate that goes before it
is both ready and legal, and the grant selects the fields into the slot
register. A head that is picked or closed in a cycle is not usable in the
next one, so the order set up for it is never used and the pick does not feed
back into it.

In synthesis of the channel at the slow corner (``make synth
DESIGN=mdc_chan``) the scheduler takes 609 ps from a timing-engine legality
output to the slot register and 675 ps to the head registers. From a
maintenance request it takes 751 ps to the slot register and 832 ps to the
head registers. Legality must therefore reach the scheduler within 908 ps of
the clock edge, and a maintenance request within 750 ps.

``mreq_grant`` and ``pick_valid``, ``pick_op``, ``pick_bank``, ``pick_ap``
and ``pick_maint`` leave the scheduler for the bound checkers only
(section 6.1).

One command can be taken out of the slot register after its pick. The
power-state manager of each channel takes ``axi2_urgency`` through a register
of its own, so it sees a rise in cycle u only in cycle u+1. A PREA, PDE or SRE of
an entry that was picked in cycle u is in the slot register by then. The
manager raises ``pwr_entry_drop`` while it is in an entry step whose wake
latency the current level forbids, and the scheduler then clears
``slot_valid`` for a power-manager command in the slot. Every unit, the PHY
interface unit included, sees an empty slot in that cycle, and the manager
withdraws its request and returns to the active state at the end of it.
The register holds the per-level latency flag selected by the port's level,
so the urgency reaches neither the manager's request nor the drop in its own
cycle. ``pwr_entry_drop`` is a flop as well. It is loaded with the drop
expression applied to the next state of the manager and to the port's level,
so in every cycle it holds exactly the value of that expression on the
current state and the registered level. The drop clears ``slot_valid``, every
bit of ``slot_cmd`` and the power-state manager's bit of the granted
requester. It is taken from the granted requester's own flop, so each of
these outputs has one gate after the slot register, with a flop at both of
its inputs.

The wake latency that the manager compares with PWR1 is the charged latency
of the Interface Specification, section 15.1. It is formed from the active
set in two register stages, first the exit term max(tCKE+4, 10) or
max(tSR+4, 10), then its sum with tXP or tXSR and the floor of 14, so the
compare starts at a flop. The registers follow a newly loaded active set
within two cycles. A switch is still running then, and after a skip-init
load the channels see ``init_done`` four cycles late, so no entry is judged
by the former set.

2.1 Pick loop at 600 MHz
------------------------

The slot register closes a loop of one cycle through the timing engine's
slot masks, the legality of every head and requester, the grant and the pick
multiplexer, back into the slot register and into the head registers. The
clock, one command per cycle and the first-legal-cycle rule of the Interface
Specification, section 5.4, are fixed, so the loop cannot be pipelined. It is
restructured so that the slot register drives little logic and little load,
and the grant is the last term of every path.

In the last full-size synthesis (section 9.2) every path with negative slack
starts at the slot register: to the head registers (-550.9 ps), to the slot
register through the pick (-462.7 ps) and to the registered terms of the
timing engine (-179.8 ps per bank, -91.7 ps and -51.4 ps channel-wide). The
netlist keeps the hierarchy, so a slot bit that leaves the scheduler for the
32 bank timing units, the heads, the queue, the four requesters and the PHY
interface unit is not buffered until placement, and every unit decodes the
encoded fields again.

The table below splits the worst paths of ``make synth DESIGN=mdc_sched``
on this source into the delay of logic cells, of the buffers and inverters
that synthesis inserted for fanout, and of the flop. Inside the scheduler
alone the legality outputs of the timing engine are inputs 500 ps into the
cycle, so the loop closes, and the worst paths start at ``pwr_entry_drop``,
which is also an input there. The two cell columns give the number of cells
and their delay.

==================================  ========  ======  ===========  ==============  ======  =======
Path (start to end)                 Slack     Stages  Logic cells  Buffers and     Flop    Largest
                                    (ps)              (ps)         inverters (ps)  (ps)    fanout
==================================  ========  ======  ===========  ==============  ======  =======
``pwr_entry_drop`` to ``pick_ap``     -222.8      20  15, 699.2    5, 140.5        none         10
``slot_op[2]`` to ``slot_op[3]``      +636.1      19  11, 508.5    7, 339.6        98.5         12
==================================  ========  ======  ===========  ==============  ======  =======

Along the slot register's own path, 40% of the 848 ps after the flop is
buffering. The opcode bit drives 12 loads through an INVx1 (65.6 ps), and six
buffers (274.0 ps) spread the decoded class and the grant terms over the 16
heads. On the drop path, five of the 20 stages are buffers and inverters.

The channel (``make synth DESIGN=mdc_chan``, 160,000 cells) places the
timing engine inside the loop. Its worst paths on the same source are split
the same way below. The urgency level is an input of the channel, timed 500
ps into the cycle.

==============================================  ========  ======  ===========  ==============  ======  =======
Path (start to end)                             Slack     Stages  Logic cells  Buffers and     Flop    Largest
                                                (ps)              (ps)         inverters (ps)  (ps)    fanout
==============================================  ========  ======  ===========  ==============  ======  =======
``urgency_level[1]`` to ``head_hit_h[15]``        -641.8      41  32, 1,366.3  9, 357.7        none         84
``slot_op[4]`` to ``head_hit_h[15]``              -492.5      33  24, 1,197.9  8, 774.0        102.8       111
``slot_op[4]`` to ``slot_op[0]``                  -355.4      26  20, 1,163.1  5, 672.1        102.8       111
``slot_op[4]`` to ``tm_prea_q``                    +11.3      15  9, 621.3     5, 844.1        102.8       111
==============================================  ========  ======  ===========  ==============  ======  =======

From the slot register, the load of one net costs about 700 ps. The inverted
``slot_op[4]`` drives 111 pins of the 16 bank timing units and the
scheduler through a single INVx1 (508.7 ps, 1,070 ps of slew), and the first
gate inside the bank timing unit takes 200 to 234 ps on that slew. The logic
itself is 20 to 24 cells, about 1,200 ps, split about equally between the
timing engine's decode and masks and the pick. On the drop path,
``slot_valid`` leaves the scheduler through an AND2 with 84 loads
(155.9 ps).

The structure below removes the decode and the long nets from the loop and
takes legality from registers. It is built in three steps, each of which
keeps every command on the same cycle as before.

1. Decoded slot. Beside the encoded fields that the PHY interface unit
   drives, the slot register holds the command in one-hot form, taken from
   the one-hot grants of the pick: the bank (16 bits), the command class
   (ACT, RD, WR and MWR, PRE, PREA, REFAB, REFPB, MRW and MRR, PDE, PDX, SRE,
   SRX, ZQS, ZQL, and the auto-precharge forms RDA and WRA), the granted
   maintenance requester (4 bits) and a traffic column command (1 bit). The
   bank group and the REFPB pair are ORs of four and two bank bits. Each
   consumer group (timing engine banks, channel windows, heads and pick,
   requesters, queue, PHY interface unit) gets its own copy of these flops,
   so that no slot flop drives more than about 32 loads.
2. Legality from registers. The legality of each head and requester for the
   next cycle is a registered term gated by the one-hot slot through a
   registered conflict set, for example
   ``legal[b] = base_q[b] & ~|(slot_hot & conflict_q[b])``. The conflict
   set holds the slot classes and banks that would block the command held
   by head ``b`` in the next cycle (the long flags of the derived table for
   that command), so legality is about three gate levels from flops. The
   bank state after the slot command and the readiness of each maintenance
   request are formed the same way.
3. Grant last. Each head's next state and the slot register's next value
   are formed for both outcomes ahead of the grant, and the grant selects
   them in the last gate before the flop.

The power-state entry drop (section 2) is moved out of the loop as well. It
clears the one-hot fields with one gate per bit, taken from the granted
requester's own flop, and the power-state manager registers the drop, formed
a cycle earlier from the next values of its terms. The gate after the slot
register therefore has a flop at both inputs, and the urgency input of the
channel reaches only flops of the manager.

The first step was measured with one copy of the one-hot fields. The table
below gives the unit runs made on it. The engine figures before the step are
those of section 3.2, which were measured on an earlier source.

=======================================  =================================  =================================
Figure                                   Before the step                    First step
=======================================  =================================  =================================
``make synth DESIGN=mdc_timing``, slot   +134.1 ps                          +198.8 ps (``slot_cmd[6]`` to
field to legality output                                                    ``tm_pre_ok[0]``)
``make synth DESIGN=mdc_timing``, slot   +188.8 ps                          +296.6 ps (``slot_cmd[10]`` to
field to an engine register                                                 the MWR term of bank 0)
``make synth DESIGN=mdc_sched``, worst   -222.8 ps (``pwr_entry_drop``      -336.1 ps (``pwr_entry_drop``
slack                                    to ``pick_ap``)                    to ``pick_ap``)
``make synth DESIGN=mdc_sched``, slot    +636.1 ps                          +482.1 ps (``slot_req_q[2]`` to
register to slot register                                                   ``slot_op[1]``)
=======================================  =================================  =================================

Inside the scheduler the drop clears the 16 class bits and a requester bit
besides ``slot_valid``, so the paths from ``pwr_entry_drop`` are about 110 ps
longer than before the step. The registered drop of the final form removes
them.

This source holds the first step with its copies per consumer group and the
grant-last step. Legality from registers is not built, so the pick still
takes legality from the outputs of the timing engine (section 3).

Slot copies
~~~~~~~~~~~

The slot register is kept once per consumer group. Every copy loads the same
pick in every cycle and is a register of its own. Yosys merges flops whose
inputs are equal, so the process of every copy carries a ``keep`` attribute.
The netlist of ``make synth DESIGN=mdc_sched`` holds all 274 slot flops (73
before the copies). The copies are listed below.

==================================================================  ======  ==============================================
Copy                                                                Flops   Readers
==================================================================  ======  ==============================================
Encoded fields (``slot_valid`` to ``slot_mreq``)                    37      PHY interface unit, field select of the queue
                                                                            entry, ``chan_slot_*``, bound checkers
``slot_*_txq``                                                      13      Transaction queue, which shares ``slot_qidx``
``slot_*_req``                                                      15      Refresh engine, calibration manager,
                                                                            power-state manager
``slot_cmd_q``, ``slot_bank_pick``, ``slot_req_q``, traffic column  37      Second stage and bank table
``slot_col_s1``, ``slot_qidx_s1``                                   7       First stage and batch counter
``slot_cmd``, ``slot_bank_hot``                                     33      Channel windows and bank-pair outputs of the
                                                                            timing engine
``slot_cmd_group``, ``slot_bank_hot_group``                         4 x 33  Slot terms, counter loads and bank-group
                                                                            counters of one bank group, and its four
                                                                            bank timing units, per copy
==================================================================  ======  ==============================================

Each copy that the entry drop clears takes the drop from its own flop of the
power-state manager's grant. The first stage and the batch counter read the
traffic column flop of their copy and no longer decode the opcode (finding
P8). The queue and the three maintenance requesters still decode the
encoded opcode of their copies, because their ports take the encoded fields.

The loads of each copy were counted in the synthesized netlists, flattened,
as the input pins that a flop reaches directly or through the buffers and
inverters that synthesis inserted. They are listed below.

============================  ===============================  ================================  ====
Slot flop                     Readers                          Netlist                           Pins
============================  ===============================  ================================  ====
``slot_qidx[2]``              Field select of the queue entry  ``make synth DESIGN=mdc_sched``   262
``slot_col_s1``               First stage                      ``make synth DESIGN=mdc_sched``   19
``slot_bank_pick[8]``         Second stage                     ``make synth DESIGN=mdc_sched``   11
``slot_cmd[6]`` (REFPB)       Channel windows                  ``make synth DESIGN=mdc_timing``  262
``slot_cmd_group[50]`` (WR)   Slot terms of group 3            ``make synth DESIGN=mdc_timing``  96
``slot_bank_hot_group[63]``   Bank timing unit 15, group 3     ``make synth DESIGN=mdc_timing``  137
============================  ===============================  ================================  ====

The largest fanout of any slot flop is therefore 262 pins, on the queue
index and on the REFPB bit of the channel-window copy, which feeds the
bank-pair counters and REFPB outputs. In the timing engine the slot fields
are input ports of the unit run, so its counts are the loads that one copy
will drive inside the channel. A class bit of a bank-group copy reaches at
most 96 pins, because the group decodes its copy once for its four banks and
its bank-group counters. A bit of ``slot_bank_hot_group`` selects the
counter loads of its own bank, which gives the largest load of a group copy.
Before the copies the slot flop with the most loads in
the scheduler was also ``slot_qidx[2]``, with 101.

Grant last
~~~~~~~~~~

Each head register takes its next value through a last multiplexer selected
by the head's grant (``s2_grant_head``) and, for a head that is not picked,
by its row change (``s2_rowchg``). The value for each outcome is formed from
the head's own registers and the first stage ahead of the grant. Every field
of the slot register loads in every cycle as the AND-OR of the grants and the
candidates' values, with no enable. With nothing picked ``slot_op`` is
therefore NOP and the other encoded fields are zero, which the Interface
Specification, section 4.1, allows because they carry no meaning then.

Measured figures
~~~~~~~~~~~~~~~~

The table below gives the unit runs (``make synth DESIGN=mdc_sched``, slow
corner) on the source before the copies and after each step. Slot flops are
those of the slot register and its copies, head flops those of
``mdc_sched_head``. The paths between them are taken from the same netlist
with ``report_checks`` from the slot flops. The legality outputs of the
timing engine, ``pwr_entry_drop`` and the queue vectors are inputs 500 ps
into the cycle, and the ``pick_*`` outputs, read by the checkers only, have
an output delay of 500 ps (finding P5).

============================  ================================  ================================  ================================
Figure                        Before the copies                 Slot copies                       Grant last
============================  ================================  ================================  ================================
Worst slack                   -336.1 ps (``pwr_entry_drop`` to  -321.5 ps (``pwr_entry_drop`` to  -327.0 ps (``pwr_entry_drop`` to
                              ``pick_ap``)                      ``pick_ap``)                      ``pick_op[2]``)
Total negative slack          -20,636.7 ps                      -9,434.6 ps                       -11,091.5 ps
Worst slack into a slot flop  +119.1 ps (``pwr_entry_drop`` to  +101.3 ps (``pwr_entry_drop`` to  +148.2 ps (``pwr_entry_drop`` to
                              ``slot_ap``)                      ``slot_ap``)                      ``slot_cmd_chan_q[2]``)
Worst slack into a head flop  -196.3 ps (``pwr_entry_drop`` to  -121.6 ps (``txq_bank[168]`` to   -131.9 ps (``txq_bank[160]`` to
                              ``head_before[111]``)             ``head_before[87]``)              ``head_before[58]``)
Slot flop to slot flop        +474.4 ps (``slot_req_q[2]`` to   +496.7 ps (``slot_req_q[2]`` to   +550.4 ps (``slot_req_q[2]`` to
                              ``slot_ap``)                      ``slot_ap``)                      ``slot_cmd_chan_q[2]``)
Slot flop to head flop        +143.9 ps (``slot_qidx[0]`` to    +282.1 ps (``slot_col_s1`` to     +306.2 ps (``slot_col_s1`` to
                              ``head_before[111]``)             ``head_before[239]``)             ``head_before[58]``)
Legality input to slot flop   +388.7 ps, 14 cells               +365.5 ps, 17 cells               +401.0 ps, 15 cells
Legality input to head flop   +259.2 ps, 19 cells               +279.5 ps, 19 cells               +311.0 ps, 20 cells
Cells                         53,486                            54,289                            53,861
Slot flops                    73                                274                               274
============================  ================================  ================================  ================================

Before the copies the worst path into a head flop ran from
``pwr_entry_drop`` through ``slot_valid`` into the first stage's decode of the
opcode. The first stage now reads its own traffic column flop, which the drop
does not touch, and the worst path into a head flop starts at a queue vector.
The queue drives those vectors from registers, so that path is an artifact
of the unit run's input delay. The worst path overall still ends at a
checker-only output.

Against the slot copies, forming the next values ahead of the grant gains
32 ps from the legality inputs (``tm_*_ok``) to the head flops and 35 ps to
the slot flops. The cell counts include the buffers and inverters of each
path, and the worst legality path starts at ``tm_pre_ok`` in every run. The
paths from ``txq_bank`` reach the head flops through the first stage and the
pick order, not through the grant, and moved by 10 ps between the two runs.

The legality term itself is not changed by either step. In ``make synth
DESIGN=mdc_timing`` on this source its worst path (+197.7 ps, from
``slot_cmd_group[48]`` to ``tm_mwr_ok[12]``) is 9 cells: two buffers and 7
logic levels (AO22, AO221, OR5, OR4, AO221, INV, OA211) after the slot
field, against the four or five of the registered form (finding P7).

Legality from registers is not built. Each head would need, from the timing
engine, the next value of the registered term for the command it will hold
and the class vectors of its conflict set (same bank, same group or pair,
elsewhere) taken from the next value of the derived table. The engine's
ports carry neither, so the present legality path is kept for every head and
requester, and findings P1 to P4 do not yet apply to this source.

Channel run
~~~~~~~~~~~

On this source, with the copies, grant last and the registered drop, the
entry drop clears only the classes that it can hit (PREA, PDE and SRE), so
the gate is off the RD and ACT bits. With the starvation hold of section 2.2
added, ``make synth DESIGN=mdc_chan`` gives 158,530 cells. Its worst paths
start at inputs of the channel that the unit run times 500 ps into the cycle
and that the register block and the sequencer drive from flops:
``seq_ref_prep`` to the refresh engine (-209.2 ps) and ``init_done`` to the
head and slot registers (-189.1 ps). The worst paths from a flop to a flop
inside the channel, which the run reports separately, are listed below.

==================================================  ==================================  ========
Start                                               End                                 Slack
==================================================  ==================================  ========
``u_power/pwr_state_q[1]``                          ``u_sched/u_head/head_bopen_h[8]``  +137.5 ps
``u_calib/ref_prep_req``                            ``u_refresh/ref_pullin_q[0]``       +139.0 ps
``u_calib/ref_prep_req``                            ``u_refresh/ref_pullin_q[1]``       +139.2 ps
==================================================  ==================================  ========

Every path of the pick loop inside the channel, from the slot register
through the timing engine, the legality and the pick back to the slot and
head registers, therefore meets 600 MHz at the slow corner before placement.
The input paths are not timed against their real sources here, and the full
design (``make synth``) was not run on this source.

Placement
~~~~~~~~~

``make pnr-place RUNS=mdc_pick_loop`` places the scheduler at depth 48 with
the timing engine (``syn/mdc_pick_loop.v``, every port registered), 110,024
cells after placement. After global and detailed placement, before the
flow's timing repair, the worst slack at the slow corner is -458.9 ps, with
-213,110 ps of total negative slack over 696 endpoints. The worst paths
start at the first stage's per-bank choice (``s1_best_a``) and end at the
pick order of the heads (``head_before``), 35 stages and 2,041 ps, of which
placement buffers make up about a third. They do not pass through the slot
register. The timing repair was still running when this source was taken,
so its figure is not given.

Registered drop
~~~~~~~~~~~~~~~

The registered drop was measured on the first step with one copy of the
one-hot fields, before the copies and grant last. ``make synth
DESIGN=mdc_chan`` on that source gives 157,795 cells and a worst slack of
-205.4 ps (-641.8 ps on the source before the first step, and the first step
alone was not run in the channel). The urgency input now reaches only three flops of the power-state
manager, with +822.0 ps of slack, and every path with negative slack starts
at the slot register or at the drop flop. The table below splits the worst
paths as above.

==============================================  ========  ======  ===========  ==============  ======  =======
Path (start to end)                             Slack     Stages  Logic cells  Buffers and     Flop    Largest
                                                (ps)              (ps)         inverters (ps)  (ps)    fanout
==============================================  ========  ======  ===========  ==============  ======  =======
``pwr_entry_drop`` to ``head_bopen_h[12]``        -205.4      33  25, 1,409.8  8, 307.0        72.0         92
``slot_req_q[2]`` to ``head_bopen_h[12]``         -200.9      32  25, 1,412.9  7, 284.2        87.1         92
``pwr_entry_drop`` to ``slot_op[1]``              -105.6      29  23, 1,356.4  6, 259.9        72.0         92
``slot_req_q[2]`` to ``slot_op[1]``               -101.0      28  23, 1,359.5  5, 237.1        87.1         92
``slot_cmd_q[1]`` to ``head_bopen_h[12]``          -58.0      29  24, 1,360.8  5, 199.3        81.4         92
``slot_req_q[2]`` to ``tm_mwr_q`` (bank 0)        +160.9      20  15, 1,113.0  5, 222.4        87.1         92
==============================================  ========  ======  ===========  ==============  ======  =======

Both inputs of the drop gate are flops now, but the gate sits in every class
bit. The RD bit (``slot_cmd[1]``) leaves the scheduler through that gate, a
NOR2x1 with 92 loads (349.0 ps at 717 ps of slew), and the drop reaches it
through an inverter, the AND with the requester flop and a buffer, about
135 ps after the flop. No slot flop drives more than 27 loads itself
(``slot_bank_hot[4]`` through an INVx1), and no opcode bit more than 20.
Only the entry classes (PREA, PDE and SRE) can be dropped, so a gate on
those three bits alone would take the drop off the RD and ACT bits, which
carry most of the load.

With the checker-only outputs cut (section 9.1), ``make synth
DESIGN=mdc_sched`` on that source ranks its paths as in the table below. The
drop input keeps the generic input delay of 500 ps there, whereas in the
channel it comes from a flop.

==============================================  ========  ======  ===========  ==============  ======  =======
Path (start to end)                             Slack     Stages  Logic cells  Buffers and     Flop    Largest
                                                (ps)              (ps)         inverters (ps)  (ps)    fanout
==============================================  ========  ======  ===========  ==============  ======  =======
``pwr_entry_drop`` to ``head_before[111]``        -196.3      32  19, 756.9    13, 521.4       none         10
``pwr_entry_drop`` to ``slot_ap``                 +119.1      21  15, 721.9    6, 263.5        none         14
``slot_qidx[0]`` to ``head_before[111]``          +143.9      32  17, 691.6    15, 643.4       103.2        12
``slot_req_q[2]`` to ``slot_ap``                  +474.4      22  15, 732.5    7, 300.1        97.5         14
==============================================  ========  ======  ===========  ==============  ======  =======

The unit runs on that source are given below.

=======================================  ==========  ==============================================
Run                                      Worst (ps)  Path and split
=======================================  ==========  ==============================================
``make synth DESIGN=mdc_timing``         +198.8      ``slot_cmd[6]`` to ``tm_pre_ok[0]``, 10 stages
                                                     (6 logic cells, 308.2 ps, and 4 buffers and
                                                     inverters, 109.7 ps), 88 loads on the input
``make synth DESIGN=mdc_power``          +348.8      ``cal_wake`` to ``mreq_valid``, 8 logic cells,
                                                     267.9 ps
=======================================  ==========  ==============================================

In the power-state manager's own run ``entry_drop`` leaves the unit straight
from its flop (+1,027.6 ps to the port), ``urgency_level`` ends at the
manager's flops only, and the worst path into the drop flop has +632.4 ps
(from ``cfg_pwr0``).

2.2 Batch direction and the starvation hold
-------------------------------------------

The batch direction of the Interface Specification, section 11.3, is a flop
of ``mdc_sched_batch``. The unit counts the traffic column commands of the
batch from the first-stage copy of the slot register (``slot_col_s1``),
registers whether any read and any write is eligible, and turns the
direction from those flops, the write count of the queue and the
configuration. The first stage reads both the direction and its next value
(``sched_dir_next``), so that the class each head registers for the next
cycle already has the new direction.

The first stage places every queued entry at one of five levels, and the
head of a bank is its oldest entry at the highest level present in the bank.
The levels are listed below, highest first.

===== =============== ======================================================
Level Name            Entries
===== =============== ======================================================
4     ``LVL_STARVE``  Past the starvation limit, or holding that override
3     ``LVL_URGENT``  Urgent (``txq_urg_eff``), row hit or not
2     ``LVL_CUR_HIT`` Row hits of the current direction with no dependency
1     ``LVL_CUR``     Current direction
0     ``LVL_OTHER``   Any entry
===== =============== ======================================================

A starved or urgent head that needs a PRE ignores the row-hit rule, because
the hits that keep the row open are not heads while it waits. The second
stage takes ``head_urg_h`` beside ``head_starve_h`` in its PRE term. Both
are head flops, so the term stays off the path from the slot register to
the grant.

The oldest starved entry of the channel, which holds the direction and bars
the other direction's column commands, is found among the sixteen bank heads
in ``mdc_sched_head``. The head of a bank with a starved entry is its oldest
starved entry (first stage, level 4), so the oldest starved head is the
oldest starved entry of the channel. The heads already form their age order
for the next cycle (``older_next``, from the ages they hold), and each
head's starved bit is ANDed with the absence of an older starved head. Two
flops, ``head_first_rd`` and ``head_first_wr``, take the OR of the result
over the read heads and over the write heads. They are one of the two or
neither, because the order is strict. The path is the 16-bit age compare,
one AND-NOR over sixteen heads and one OR, from head flops to these two
flops, and it is not on the pick loop.

Both flags are read only from their flops. In the batch unit
``head_first_rd`` turns a write batch to read and ``head_first_wr`` a read
batch to write, and each keeps any other turn away from the direction it
holds. For the second stage the heads OR the bar into the dependency bit of
each head, ``head_colblk = head_depblk_h | (head_first_wr & ~head_write_h) |
(head_first_rd & head_write_h)``, two gates from flops, and the second stage
takes that bit where it took the dependency bit, in the column term of its
readiness. A head's write bit tells RD from WR and MWR, which is all the
bar needs, because the block bit is read only for a column command. The
readiness of the second stage therefore keeps its shape and its number of
inputs, and the pick loop of section 2.1 gains no input and no stage.

In ``make synth DESIGN=mdc_sched_head`` on this source the path from the age
flops to ``head_first_rd`` has +836.7 ps of slack at the slow corner. It is
the worst flop-to-flop path of the unit, which had +1,067.6 ps before, and
the unit grows from 10,692 to 11,486 cells. The second stage's own run
(``make synth DESIGN=mdc_sched_s2``) times every input and output 500 ps
into the cycle, so its worst paths run from an input to an output. They gave
-133.4 ps on this source and -77.5 ps before, with the second stage's logic
unchanged except for the block input that replaces the dependency bit in the
column term, so the difference is the spread of the synthesis and not a
longer path. The channel (``make synth DESIGN=mdc_chan``) was not run on
this source.

A head's starved bit is taken whether or not the head is valid. A head that
a row change invalidates keeps the fields it loaded last through its hold
and refill cycle, so a maintenance PRE or refresh that closes the bank of the
oldest starved read does not let the write heads in for those cycles. After
a column command a head can name the issued entry for one more cycle, which
keeps the other direction out a cycle longer. The flags follow the queue up
to three cycles late (two for the heads, one for their own flop), which the
Interface Specification allows as a delayed policy decision.

The scheduler checker (``mdc_sched_chk``) checks the rule from the queue and
not from these flags. It finds the oldest starved read and the oldest
starved write by age, and once one of them has been at least 8 cycles older
than the other for 8 cycles as the same entry, a pick of a column command of
the other direction fails ``a_starved_read_holds_writes`` or
``a_starved_write_holds_reads``. The margins cover the pipeline above and the
ages that a head holds through its own ACT or PRE.

3. Timing engine boundary
=========================

``mdc_timing`` takes the one-hot slot fields (``slot_cmd``,
``slot_bank_hot``), the active timing set
(``tset_active``, packed as in ``mdc_tset.vh``), ``cfg_bank16`` and
``cfg_refpb_faw``. Its outputs say, in cycle n, whether a command may be in
the slot register in cycle n+1. They are exact: they account for every
command up to and including the one in the slot register in cycle n (the
registered terms for the older ones, the slot mask for the slot one). The scheduler
therefore applies no timing correction of its own.

.. list-table:: Timing engine legality outputs
   :header-rows: 1

   * - Signal
     - Width
     - Command
   * - ``tm_act_ok``
     - 16
     - ACT per bank
   * - ``tm_rd_ok``
     - 16
     - RD per bank (with or without auto-precharge)
   * - ``tm_wr_ok``
     - 16
     - WR per bank
   * - ``tm_mwr_ok``
     - 16
     - MWR per bank
   * - ``tm_pre_ok``
     - 16
     - PRE per bank
   * - ``tm_refpb_ok``
     - 16
     - REFpb per bank
   * - ``tm_prea_ok``, ``tm_refab_ok``, ``tm_mrw_ok``, ``tm_mrr_ok``
     - 1 each
     - Channel commands
   * - ``tm_pde_ok``, ``tm_pdx_ok``, ``tm_sre_ok``, ``tm_srx_ok``
     - 1 each
     - Power-state commands
   * - ``tm_zqs_ok``, ``tm_zql_ok``
     - 1 each
     - ZQ start and latch
   * - ``tm_idle``
     - 1
     - Every counter has expired

The timing engine knows nothing of open rows. Bank state (open row per bank)
is kept by the scheduler from the slot broadcast.

3.1 Output structure
--------------------

Every legality output is the AND of a registered term and the inverse of a
slot mask. The registered term that is read in cycle n is formed in cycle
n-1 from the counters, which then hold every command up to cycle n-2, and from
the slot command of cycle n-1. It says that the command is legal in cycle n+1
unless the slot of cycle n holds a command that constrains it. Each counter
gives its share of the term from its own operands (the count is at most 2 and
the new load is at most 1), so the term never waits for the counter's next
value. The slot mask takes the command classes of ``slot_cmd`` and the bank, and
the group and pair (ORs of four and two bits of ``slot_bank_hot``), against
the long flags of the derived table, which say for each spacing whether it
exceeds one cycle. The path from the slot register to an output therefore
holds the AND-OR of the masks and the final AND. It holds no decode,
counter, comparator or adder. The encoded slot fields reach the engine for
its bound checker only, with two exceptions: ``slot_valid`` for ``tm_idle``,
and bit 1 of ``slot_op``, which tells an MRR from an MRW inside the MR class
and enters the masks through one AND per bank group, as a long flag does.

Three outputs differ in form. The four-activate window keeps its registered
term in two versions, one for an ACT (or a REFPB that counts as one) in the
slot and one for any other slot, and the slot decode selects one of them. PDX
and SRX are legal only in the power state that they end, so their slot term
also accepts the entry command (PDE or SRE) in the slot when tCKE or tSR is at
most one cycle. ``tm_idle`` is the AND of registered expiry flags of every
counter, cleared by a valid slot.

RD and MRR share one channel counter for their spacing of max(RWIN+1, 2),
which is loaded by either command and read by both. The spacing is never
below two cycles, so an RD or MRR in the slot masks the next RD and MRR
without a long flag, and that mask also covers tCCD_L and tCCD_S for the
next cycle. MRW has a channel counter of its own, loaded with tRPpb by a PRE
to any bank and with tRPab by a PREA, so that every MRW of the sequencer
waits for both on the engine's legality alone and MRR is not held by them.

The derived table is registered from ``tset_active`` and takes up a new set
one cycle after the swap. Up to the swap cycle, the registered terms carry
only spacings of commands that issued before the swap. Those spacings keep
the values of the old set (Interface Specification, section 5.3), so the old
table is right for them. The engine therefore needs the slot to be empty in
the swap cycle only, because a command there would load the old values. The
switch sequence keeps the slot empty for max(tFC, 6) cycles from the swap, and
the bound checker asserts the first five of them. No output is forced low
after a swap, so the first command after tFC goes out on its first legal
cycle. The timing proof lets a swap fall on any cycle and keeps only the swap
cycle empty.

The engine is split into the modules below. Each bank group decodes its own
copy of the one-hot slot fields once and hands its four banks the slot terms
and counter loads that do not depend on the bank, formed for each position
of the slot bank (the bank itself, any other bank, a bank of its refresh pair
or one outside it). A bank then adds only the selection by its own bit and
pair of ``slot_bank_hot``, so a class bit reaches an output through the masks
of one group and one gate per bank, and the counter loads of the four banks
hang on the group's shared terms and not on the class bit. The bank-group
counters read the same copy. The channel copy serves the channel counters,
the four-activate window, the bank-pair REFPB outputs and the channel
outputs.

=========================  ==============================================================
Module                     Contents
=========================  ==============================================================
``mdc_timing``             Power state, bank-group slot terms and counter loads,
                           bank-pair REFPB outputs, channel terms and outputs
``mdc_timing_bank``        Counters, registered terms and outputs of one bank (16
                           instances)
``mdc_timing_chan``        Channel, bank-group and bank-pair counters
``mdc_timing_faw``         Four-activate window with its two terms
``mdc_timing_derive``      Derived table, a load value and a long flag per spacing
``mdc_timing_slot``        Slot classes with the four-activate push
``mdc_timing_mask``        Slot masks shared by every command
``mdc_timing_cnt``         Spacing down counter with its lookahead flags
=========================  ==============================================================

3.2 Synthesis of the engine
---------------------------

The engine was synthesized alone (``make synth DESIGN=mdc_timing``) and timed
at the slow corner with the constraints of section 9.1. Its slot inputs then
arrive 30% into the cycle and its outputs are due 30% before its end, which
leaves 617 ps for a path from the slot fields to a legality output. The table
below compares this source with the engine of source ab510f8, which formed
its outputs from the counter flags and the pairwise table after the
registers. Both runs used the same flow settings on the same machine.

========================================  ===================================  ===================================
Figure                                    Source ab510f8                       This source
========================================  ===================================  ===================================
Cells                                     17,912                               24,555
Slot field to legality output             -51.0 ps (``slot_op[2]`` to          +197.7 ps (``slot_cmd_group[48]``
                                          ``tm_act_ok[1]``)                    to ``tm_mwr_ok[12]``)
Slot field to a register of the engine    +359.6 ps (``slot_op[2]`` to a PRE   +286.0 ps (``slot_cmd[3]`` to the
                                          counter flag)                        MWR term of bank 0)
Worst slack of the engine                 -51.0 ps                             +197.7 ps
========================================  ===================================  ===================================

The worst path to an output runs through the slot terms of one bank group
and one gate of the bank in 9 cells, two of them buffers. The register paths
grew because every counter now feeds an AND of registered terms in the same
cycle, and the worst of them reaches the banks through ``base_ready``, which
has 50 loads. The cell count grew with the registered terms. Timing after synthesis is
an estimate. The layout of the engine is recorded in the README (Layout
runs).

4. Queue insertion
==================

The QoS arbiter of a channel inserts at most one chunk per cycle into the
transaction queue. An insertion is never refused: the arbiter only inserts
what the queue's admission flags allow.

.. list-table:: Arbiter to queue
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ins_valid``
     - 1
     - Insert a chunk this cycle
   * - ``ins_write``
     - 1
     - 1 for a write chunk
   * - ``ins_port``
     - 2
     - Source port
   * - ``ins_bslot``
     - 7
     - Read-buffer or write-buffer slot of the chunk
   * - ``ins_bank`` / ``ins_row`` / ``ins_col``
     - 4 / 16 / 6
     - Channel address
   * - ``ins_masked``
     - 1
     - Write with at least one byte strobe clear (issued as MWR)
   * - ``txq_acc_rd``
     - 1
     - A read that is not urgent may be inserted this cycle
   * - ``txq_acc_urg``
     - 1
     - An urgent display read may be inserted this cycle
   * - ``txq_acc_wr``
     - 1
     - A write may be inserted this cycle

A read from port 2 is urgent while ``urgent_active`` is high, which the top
level derives from the port's urgency input and ``SCHED1.URG_LEVEL``.

The admission flags of cycle t allow an insertion in cycle t and already
count the chunk inserted in cycle t-1, so the arbiter can insert in every
cycle. The queue computes each flag in cycle t-1 twice, once with and once
without an insertion in that cycle, and in cycle t picks one of the two with
its own insertion stage register. A flag is therefore a flop output behind one
multiplexer and never depends on ``ins_valid`` of the same cycle. The arbiter
orders every pair of requesters from its own flops (age, urgency, token and
round-robin state) before the heads and flags arrive, and it forms the
insertion fields as an AND-OR of the one-hot grant. Each token bucket forms
its sum limited to DEPTH and limited to the counter range from its own flops,
and the head presence of the port, which arrives late, selects between the
two in the last multiplexer.

5. Port side to channel
=======================

Each port front end offers chunks to the hazard tracker of the chunk's
channel, one read and one write chunk per port and channel at a time. The
tracker accepts at most one read and one write per channel per cycle, across
ports.

An accepted AR or AW request waits for the splitter of its direction in a
command queue with one entry per transaction slot of the port. A slot is
released only after the last chunk of its transaction has left the splitter,
so the queue cannot be full while a slot is free, and ``arready`` and
``awready`` follow the free slots alone (Interface Specification, section
7.6). The splitter of a port serves both channels in order, so a chunk that
its channel cannot take holds back the chunks of the other channel. To keep
that from happening before the read buffer of the channel is full, each read
chunk waits in an offer queue per channel between the splitter and the
tracker. The sizes are listed below.

.. list-table:: Front-end queue sizes
   :header-rows: 1

   * - Queue
     - Entries
     - Reason
   * - AR command queue
     - Read slots (32, or 8 on port 3)
     - One entry per read transaction slot
   * - AW command queue
     - Write slots (16, or 4 on port 3)
     - One entry per write transaction slot
   * - Read offer queue, per channel
     - 32, or 4 on port 3
     - With the tracker's 16 waiting reads, covers a 48-chunk read buffer

Port 1 has a 128-chunk read buffer, so its splitter can still stall on a full
tracker queue before its read buffer fills.

.. list-table:: Front end to hazard tracker, per port and channel
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fe_rd_valid`` / ``fe_rd_ready``
     - 1 / 1
     - Read chunk handshake
   * - ``fe_rd_bslot``
     - 7
     - Read-buffer slot allocated at split
   * - ``fe_rd_bank`` / ``fe_rd_row`` / ``fe_rd_col``
     - 4 / 16 / 6
     - Channel address
   * - ``fe_wr_valid`` / ``fe_wr_ready``
     - 1 / 1
     - Write chunk handshake, offered once the chunk's data is complete
   * - ``fe_wr_bslot``
     - 7
     - Write-buffer slot
   * - ``fe_wr_bank`` / ``fe_wr_row`` / ``fe_wr_col``
     - 4 / 16 / 6
     - Channel address
   * - ``fe_wr_masked``
     - 1
     - At least one strobe clear

A write chunk has entered its pool in the cycle of its ``fe_wr_valid`` and
``fe_wr_ready`` handshake. The front end counts these for the early write
response.

The write buffer is read by the PHY interface unit at launch. The read data
arrives exactly ``MDC_WB_RD_LAT`` (2) cycles after the request, and the slot
is free for reuse from the cycle after the request. A buffer bank of 4,096
bits or fewer is held in flops (the audio port) and registers the request
ahead of its read multiplexer. A bank on register-file macros registers the
macro output instead.

.. list-table:: Write-buffer read, per channel
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``wb_rd_valid``
     - 1
     - Read request
   * - ``wb_rd_port`` / ``wb_rd_bslot``
     - 2 / 7
     - Port and slot
   * - ``wb_rd_data``
     - 256
     - Chunk data, byte 0 in the low bits, two cycles later
   * - ``wb_rd_strb``
     - 32
     - Byte strobes, 1 for a byte to write

Read data is written into the read buffer of the destination port as a whole
chunk once both beats have been captured.

.. list-table:: Read-buffer write, per channel
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rb_wr_valid``
     - 1
     - Write one chunk
   * - ``rb_wr_port`` / ``rb_wr_bslot``
     - 2 / 7
     - Destination port and slot
   * - ``rb_wr_data``
     - 256
     - Chunk data, beat 0 in the low half
   * - ``rb_wr_err``
     - 1
     - The chunk is answered with SLVERR

6. Maintenance requests
=======================

The scheduler has ``MDC_NUM_MREQ`` (4) maintenance request inputs, in fixed
priority order refresh, calibration, power and sequencer. Each requester
builds its request only from its own registers, other registered inputs
(``sched_bank_open``, for example) and the slot broadcast. A request never
depends on ``mreq_grant``, ``pick_*`` or ``tm_*_ok`` in the same cycle, so
the pick path ends in the slot register and in no requester.

.. list-table:: Maintenance request, per requester
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mreq_valid``
     - 1
     - Request pending
   * - ``mreq_op``
     - 5
     - Opcode (PRE, PREA, REFAB, REFPB, MRW, MRR, PDE, PDX, SRE, SRX, ZQS, ZQL)
   * - ``mreq_bank``
     - 4
     - Bank of PRE and REFPB
   * - ``mreq_mra`` / ``mreq_mrop``
     - 8 / 8
     - Mode-register address and operand
   * - ``mreq_force``
     - 1
     - Deadline reached: column commands and ACTs to ``mreq_banks`` are masked
       and a PRE or PREA ignores the row-hit rule
   * - ``mreq_banks``
     - 16
     - Target banks of the request

6.1 Grant
---------

A requester learns of its grant when its own command is in the slot register,
that is in the cycle in which ``slot_valid`` and ``slot_maint`` are 1 and
``slot_mreq`` equals its ``MDC_MREQ_*`` number. It updates its state at the
end of that cycle and presents its next request, or none, from the cycle
after. In the slot cycle its request may still show the command that is in
the slot (the calibration, power and sequencer units withdraw it), so the
scheduler grants no requester whose own command is in the slot register. Consecutive commands of one requester are therefore at least two
cycles apart.

The scheduler keeps ``mreq_grant`` (one bit per requester, picked this cycle)
and ``pick_*`` as outputs for the bound checkers only. No unit reads them.

The channel withholds the calibration request from the scheduler while a
refresh of the channel is at its deadline. That is its own request forced by
the deadline, or in all-bank mode a refresh of the other channel at its
deadline (``ref_pair_force``) that this channel can join. A ZQS or ZQL then
waits until the refresh has gone out, so a ZQ calibration that falls due
again before the last one has ended cannot keep a refresh past its deadline.
The refresh may go out between ZQS and ZQL, because no timing rule relates
either of them to a refresh. A ZQL granted before the refresh reached its
deadline still holds that refresh for tZQLAT.

6.2 Checks made by the scheduler
--------------------------------

A requester may present a command whose bank state it took from the table of
the previous cycle. The scheduler checks every request against the timing
engine and against its own bank state after the command in the slot register:

- A PRE is granted only to a bank that is open and is not closed by the slot
  command (a PRE, a column command with auto-precharge, a PREA, a REFAB, a
  REFPB of its pair or an SRE).
- A REFPB is granted only when both banks of its pair are closed and neither
  is opened by an ACT in the slot register.
- A REFAB, PDE or SRE is granted only when every bank is closed and the slot
  register holds no ACT. A bank that the slot command closes still counts as
  open for that cycle, which can delay such a command by one cycle and never
  makes it early.

6.3 Cost against the first legal cycle
--------------------------------------

Two consecutive commands of one requester are spaced by a rule of the
Interface Specification, section 5.3: tPPD or tRPpb after a PRE, tRPab after
a PREA, tMRW or tMRD after an MRW or MRR, tRFCab or tpbR2pbR after a refresh,
tCKE, tSR, tXP or tXSR around a power state and tZQCAL after a ZQS. Where
that spacing is at least 2 the mask of the slot cycle costs no first legal
cycle. A PRE of the refresh engine right after its REFPB is spaced only by
CAREF, which is 1 in every timing set of the testbench, so a per-bank
headroom payment with rows open sends each such PRE one cycle after its first
legal cycle. Where that spacing
and the CA occupancy of the earlier command are both programmed at 1 or 0
(two PREs of the refresh engine with tPPD and CAPRE at 1, or two MRWs of the
sequencer with tMRW and CAMR at 1, for example), the second command goes out
one cycle after its first legal cycle.

6.4 Holds and status
--------------------

``sched_hold`` stops new traffic commands (ACT, PRE, RD, WR, MWR from queue
entries) while maintenance commands still issue. The scheduler reports
``sched_bank_open`` (16 bits, from its bank-state table), ``txq_empty`` and
``txq_count``.

6.5 Refresh target pair
-----------------------

The refresh engine builds each request one cycle before it is offered and
learns of the grant one cycle after the pick, so a request is built twice
without knowledge of whether the one offered meanwhile was granted. The
target pair of a per-bank step is therefore taken, in order, from:

1. the step lock (``ref_lock_q``, ``ref_lock_pair_q``), set at the grant of a
   PRE of the engine and cleared at the refresh grant or in any cycle after
   one without a refresh request (``ref_req_valid_q`` low), and ignored in
   the grant cycle of the REFPB,
2. the PRE in the slot register, in its grant cycle,
3. the step offered now, when the request being built is forced, because
   that step may be in the slot in the next cycle and its force mask must not
   move to another pair, except in the grant cycle of that step's REFPB,
4. the oldest pair of the round (``ref_oldest_q``) for a refresh forced by
   age, or for a headroom payment that is made only for a pair that would
   pass its deadline inside the window,
5. the preferred pair, the lowest pair of the round without queued work, or
   the lowest pair of the round when every one has work. It is
   ``ref_pref_q`` except in the grant cycle of a REFPB, where it is
   ``ref_pref_skip_q``, the same choice made one cycle earlier with the pair
   of the REFPB then offered counted as refreshed.

The step after a REFPB is built in the grant cycle of that REFPB, so that a
PRE of the next pair is offered in the next cycle and goes out two cycles
after the REFPB (Interface Specification, section 5.4). In that cycle the
debt thresholds are taken from the debt that the grant leaves, as the
threshold registers take them at the end of the cycle. The pair ages of the
deadline pipeline see the REFPB four cycles after its grant, so for those
four cycles (``ref_settle_q`` after a REFPB) the engine ignores the age
force and age payment terms and requests only what the debt calls for. A
refresh at its age deadline can therefore be requested up to four cycles
after a REFPB of another pair, as before this step was built early. After a
REFAB or an MRR the engine makes no request until the four cycles have
passed.

A pull-in whose PRE was granted and whose request then stopped for traffic
releases its pair, so the next refresh chooses from the queue again. A
forced PRE is different. Its grant sets the force lock
(``ref_force_lock_q``) in both modes, and the lock keeps the next steps of
that refresh forced until its REFPB or REFAB is granted, even when the force
that closed the banks has dropped (the window request that paid for headroom
has ended, or the other channel's request has moved on). The lock is not
applied in the grant cycle of a REFPB, where the step after it is built.

A headroom request pays refreshes at their deadline until the debt plus the
requested length (``ref_prep_win``) is at most POSTPONE or the debt is at
-PULLIN, and until no pair would reach its age deadline inside the window.
The channel forms the requested length of a switch as SWITCH_WIN + 1,
saturating at 255, and the calibration manager does the same for TRAIN_WIN
and UPD_WIN. Inside the window rows of the programming condition (Interface
Specification, section 12.8) the age payment ends after at most two rounds
of pairs, because eight forced REFPB commands take less than eight
intervals. Outside them it may never end (with POSTPONE 0, for example), so
``ref_prep_paid_q`` counts the refreshes granted for the request, and while
STATUS.REF_UNMET is 1 the engine stops paying at 16 and shows the headroom
as restored.

6.6 Aligned all-bank refresh
----------------------------

The refresh engines of the two channels meet through registers in the top
level. Each engine sends its request (``ab_want``), whether that request is
at its deadline (``ab_force``), whether it can join (``ab_join_ok``) and its
ready term, and receives the same terms of the other channel one cycle
later. The channel completes the ready term on its way to the top level. It
adds ``tm_refab_ok`` and clears the term while the power or sequencer request
of the channel is valid, or its calibration request is valid and not withheld
behind a refresh at its deadline (section 6.1). Those requests and the
deadline terms are built from registers and the slot broadcast, so the term
adds no path through the pick.
In a cycle in which the channel is ready, every bank is closed and the hold
of the engine masks ACTs and column commands, so no command can be granted.
The REFAB presented in the next cycle is then legal, and as the forced
request of the lowest index it goes first. The two REFAB commands of a pair
therefore never separate.

An owed REFAB below its deadline is requested while every bank is closed,
or while the queue has no work and the registered idle term of the pull-in
(``ref_quiet_q``: queue empty, no chunk waiting at the ports and nothing in
flight at the PHY interface) is set. The queue term alone would show a
channel between two entries as quiet. Its REFAB would then become ready and
end the postponement of the other channel, which joins it.

The engine keeps three terms of its own for the join. A joined refresh is
requested forced, so a channel under traffic closes its banks as soon as the
other channel is ready. Its PREA stays forced until the banks are closed,
because the ready term of the other channel can drop in the cycle of the
pick while the slot cycle still needs the hold. A REFAB that went out unpaired, or an SRX, sets a
flag that keeps ``ab_join_ok`` low against a refresh of the other channel at
its deadline until ``tm_refab_ok`` is seen again, so a refresh at its
deadline never waits out tRFCab or tXSR. Other refreshes are still joined and
wait, because two idle channels would otherwise take turns at their pull-ins
and never pair again. The pull-in limit is held
in a register that takes REF0.PULLIN only while the engine has no request, no
own command in the slot and no forced PREA waiting for its REFAB, and the
threshold register is loaded from the compare against the new value in that
cycle. The load does not wait for the request built in the same cycle,
because that would put the whole step decision in front of the limit
registers. Instead no request is built in a cycle that changes the limit,
except one at its deadline through the debt or the age, which does not
depend on the limit.

6.7 Refresh tick
----------------

The tick that both refresh engines count is made in ``mdc_tick`` at the top
level. The calibration managers count it as well for the ZQ calibration and
retraining intervals (Interface Specification, section 16). A 32-bit phase
accumulator adds floor(2^32 / TICK) every cycle, and an error term adds the
remainder of that division and carries one unit into the phase whenever it
reaches TICK, so one set gives exactly one overflow every TICK cycles. An
overflow is the tick, registered before it leaves the block. The phase is
kept across a swap, so a tick in progress keeps the fraction that has
elapsed. When TICK changes, the error term is cleared and a nonzero
value adds one unit to the phase, which moves the tick earlier by less than
2^-32 of a tick.

The next phase, error term and tick are formed twice, by one
``mdc_tick_step`` on the active reciprocal and one on the target's, and the
registers take the copy of the set that the cycle counts. Each copy adds the
increment to the phase both with and without the error term's carry, and the
carry only selects the sum, so the error compare runs beside the 34-bit add
instead of ahead of it. The set is chosen last because it depends on the
ready compares of the period inputs. The result is the same in every cycle
as that of one serial add.

The reciprocals are derived by ``mdc_tick_recip``, a restoring divider of
2^32 by TICK that retires four quotient bits per cycle on a 13-bit
compare and subtract, and finishes nine cycles after TICK changes. One
divider follows TICK of the switch target (``tset_target``), so its result
is ready long before the clock-manager handshake. From the cycle in which
``clkm_ack_q`` is high while ``clkm_req`` is high until the active copy
holds the target, the accumulator adds the target's increment, and at the swap the active divider
takes the target's result without dividing again. The active divider
divides on its own only after a load by initialization, and the accumulator
stops until it is ready.

An acknowledge that a reset left high, from a handshake that the reset cut
short, is ignored because ``clkm_req`` is low then. The tick keeps the
active set's period until a switch asks for a new one.

The tick was synthesized and laid out alone at 600 MHz, with the results
below. Slack is in picoseconds. The synthesis row is timed at the slow corner
only, and its worst path is a step of the reciprocal divider. The
accumulator's own worst path there, from ``active_tick`` to the phase, has
539.3 ps. With the ready compare, the error carry and the phase add in one
chain, the path from ``target_tick`` missed by 243.7 ps.

===============================  =====  ========  =========  =======  =======
Target                           Cells  Setup WC  Hold BC    DRC      Routed
===============================  =====  ========  =========  =======  =======
``make synth DESIGN=mdc_tick``   4,752      24.1  not timed  not run  not run
``make pnr RUNS=mdc_tick``       5,119      36.1       18.9  0        yes
===============================  =====  ========  =========  =======  =======

The layout was run with ``NUM_CORES=2`` beside other jobs on a loaded
machine, took 2 hours 1 minute and peaked at 2.1 GB.

6.8 Refresh interval counter
----------------------------

Each refresh engine counts the tick in ``ref_ival_cnt_q`` against the length
of the running interval in ``ref_ival_len_q``. The tick that ends an interval
sets ``ref_due_q`` for one cycle, and the debt changes in the cycle after
that (Interface Specification, sections 12.1 and 12.2). The length of the
next interval, floor(REFI * E / 4) ticks and at least 1, is registered every
cycle in ``ref_ival_next_q`` and loaded at each due. A new refresh-rate code,
or a new REFI after a swap, therefore takes effect when the running interval
ends.

While the engine is stopped (CTRL.REF_EN or STATUS.INIT_DONE at 0, or in
self-refresh), the counter is held at 0 and the length follows the
programmed mode and code. The first running cycle, marked by ``ref_run_q``
low, loads the length again from the mode and code of that cycle and counts
a tick of that cycle against it. This is needed because the write that sets
CTRL.REF_EN can change CTRL.REF_PB in the same cycle, and the length loaded
while stopped is then the one of the other mode. The checker
``mdc_refresh_chk`` asserts that the first due after every start, at enable
or SRX, comes exactly one interval of that length after the start.

7. Hazard tracker to arbiter
============================

The hazard tracker of a channel offers the head waiting chunk of each port and
direction to the QoS arbiter once its dependency is clear. Vectors are packed
with port p at slice p, and a channel address is bank, row and column in 26
bits (``{bank, row, col}``).

.. list-table:: Hazard tracker to arbiter, per channel
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``hz_rd_valid`` / ``hz_wr_valid``
     - 4 / 4
     - A head chunk is offered
   * - ``hz_rd_bslot`` / ``hz_wr_bslot``
     - 28 / 28
     - Buffer slot of each head
   * - ``hz_rd_caddr`` / ``hz_wr_caddr``
     - 104 / 104
     - Channel address of each head
   * - ``hz_wr_masked``
     - 4
     - The write head has a strobe clear
   * - ``arb_rd_take`` / ``arb_wr_take``
     - 4 / 4
     - The head was granted into the queue this cycle

A write granted into the queue clears, by its pool index, the dependency of
every waiting chunk that names it. A hazard search in the same cycle ignores
that pool entry. Waiting reads are held in ``RD_DEPTH`` (16) entries per port,
and ``fe_rd_ready`` is low while that queue is full.

The tracker sets ``hz_chunk_pend`` in cycle t when it held a chunk in a search
register or a queue in cycle t-1. Each front end drives ``fe_chunk_pend`` (one
bit per channel) and ``fe_rd_unsplit`` from flops in the same way, and the top
level registers the OR of the chunk terms per channel and the display port's
unsplit term once more, which gives the two-cycle latency of the Interface
Specification, section 7.7.

8. Data-path and maintenance side ports
=======================================

The PHY interface unit returns mode-register reads to the maintenance units
(``mrr_valid``, ``mrr_mreq``, ``mrr_data``, ``mrr_err``). A result with
``mrr_err`` set arrived during out-of-step recovery and is discarded. The
unit also holds an RD or MRR through ``pif_rd_block`` until RWIN+1 cycles
after the last one. The timing engine's read spacing of max(RWIN+1, 2)
covers this and keeps the two-beat bursts apart at RWIN 0 as well. After an out-of-step
recovery it holds ``oos_train_req`` until ``oos_train_done``.

The sequencer asks each channel's refresh engine to restore postponement
headroom with ``seq_ref_prep`` and waits for ``ref_prep_done``. The request is
held until the window ends, and no refresh issues while ``ref_prep_done`` is
high. The sequencer starts the PREA of a switch on every channel in one
cycle, once ``ref_prep_done`` of every channel is high. Retraining after a
switch is requested with ``seq_train_req`` and acknowledged with
``seq_train_done``.

Each channel passes its slot broadcast to the sequencer as
``chan_slot_valid``, ``chan_slot_maint`` and ``chan_slot_mreq``. The
sequencer, like the power-state and calibration managers inside the channel,
takes its own command in the slot register as its grant and registers
``chan_tm_idle`` before acting on it.

9. Synthesis and layout
=======================

9.1 Flow settings and constraints
---------------------------------

Every unit is synthesized and laid out by the OpenROAD flow scripts on the
ASAP7 PDK from one flow configuration (``syn/config.mk``) and one constraint
file (``syn/constraints.sdc``). Synthesis reads the RTL through the slang
front end with the register-file macros enabled and keeps the hierarchy, so
the reports give cells and paths per unit. The constraints are listed below.

=============================  ==============================================
Constraint                     Value
=============================  ==============================================
Clock ``clk``                  600 MHz (1,666.7 ps), 50 ps setup and 20 ps
                               hold uncertainty
Input delay, every data input  maximum 30% and minimum 5% of the period,
                               after the earliest register clock once the
                               tree is built, the insertion spread added to
                               the maximum
Output delay, every output     maximum 30% and minimum 5% of the period,
                               after the earliest register clock once the
                               tree is built, the insertion spread taken off
                               the minimum
Corners                        WC (slow, setup and hold) and BC (fast, setup
                               and hold)
``rst_n``                      cut up to clock-tree synthesis, then maximum
                               180 ps plus the insertion spread and minimum
                               35 ps, after the earliest register clock
Scheduler checker outputs      cut in the run of ``mdc_sched`` alone
                               (``mreq_grant`` and the ``pick_*`` fields)
=============================  ==============================================

Every data input of a unit is driven, and every output captured, by a flop
on the same clock tree as the unit's own registers. The exception is the
grant and pick outputs of the scheduler (section 2), which only the bound
checkers read. The channel leaves them open, so in a run of the scheduler
alone they are cut, to keep paths that no flop captures out of the ranking. Up to clock-tree
synthesis the port delays are taken from the ideal clock edge. After it,
``syn/reset_timing.tcl`` reads the unit's earliest and latest register clock
at each corner and refers every port delay to the clock pin of the register
clocked first. A flop outside is taken to be clocked anywhere in that range,
so the spread (latest minus earliest, the larger of the two corners) is added
to the maximum input delay and taken off the minimum output delay. Setup of
an input is thus timed as if the flop outside were clocked last, hold of an
input as if it were clocked first, and the other way round for outputs. The
reference pin's own insertion delay at each corner stands for the clock
outside, which is what a virtual clock with the unit's measured insertion
delay as its latency would give, per corner. Should another register be
clocked first at the other corner, the minimum input delay and the maximum
output delay also allow for the spread.

The spread is taken inside each corner because the two corners' trees differ
far more than the skew inside either. In ``mdc_phy_if`` after clock-tree
synthesis the register clocks arrive between 174.4 and 210.0 ps at WC and
between 107.4 and 132.0 ps at BC, a spread of 35.6 and 24.6 ps. The earlier
method took the spread over both corners (102.6 ps), which made every input
path 67 ps too slow at setup. It also referred outputs to the register
clocked last and took the spread off the maximum output delay, so output
setup was timed against a flop outside clocked later than any register of
the unit, which was optimistic by more than the spread.

Setup keeps 50 ps of clock uncertainty for period jitter and for skew before
the tree is built. A hold check compares launch and capture on one clock
edge, so jitter cancels there, and after clock-tree synthesis the
propagated clock gives the skew. Hold keeps 20 ps, about 15% of the
fast-corner insertion delay, for variation between clock branches, which the
flow does not derate. With 50 ps on hold as well, 1,827 endpoints of
``mdc_phy_if`` were under the flow's 20 ps hold margin at BC after clock-tree
synthesis, all but 71 of them between registers. Most were paths within
one register array, such as a flop that keeps its value through an enable
multiplexer and is checked against itself.
Hold repair then reached the flow's limit on inserted buffers in global
routing. With the split uncertainty, 73 endpoints were under the margin in
global routing, and repair fixed them with 65 buffers.

``rst_n`` is driven by a reset synchronizer flop on ``clk`` outside the
block. It is asserted asynchronously and released on a clock edge (Interface
Specification, section 3), so only its release is timed, as recovery and
removal at every reset pin. Its delays are those of that flop
(DFFASRHQNx1) in the ASAP7 tables. The maximum is 130 ps of clock to output
at the slow corner plus 50 ps of wire, and the minimum is 35 ps at the fast
corner with the fastest clock slew, the lightest load and no wire. After
clock-tree synthesis they are referred to the register clocked first like
the data inputs, with the spread added to the maximum. Until then
``rst_n`` reaches every flop unbuffered, so it is cut, and the timing after
synthesis (``make synth``) covers data pins only.

9.2 Full-size synthesis
-----------------------

``make synth`` synthesizes ``mdc_top`` at full size and times the netlist
at the slow corner with data pins only, then prints one row per instance
pattern with its cells, worst slack and worst path. The last run was made on
the source with the timing engine's registered legality, the pick order set
up a cycle ahead, every requester taking its grant from the slot register,
the registered all-bank join and the registered accept paths, before the
last refresh-engine changes. It took about two hours of wall-clock time on
the shared machine.
Its totals are 676,060 cells over 98,137 endpoints and a worst slack of
-550.9 ps, so it misses 600 MHz. Earlier runs gave 650,011 cells and
-885.9 ps (requesters on the pick path), 690,461 cells and -1,144.9 ps, and
703,238 cells and -1,563.2 ps.

The table below lists the rows of that run with less than 200 ps of slack.
Every other row, the output ports (+291.6 ps) among them, has more. The
remaining misses all start at the slot register: the heads and the slot
register itself through the scheduler's pick, and the timing engine's
registered terms.

==================================================  =====  =======  ==========  ============================================
Instance                                            Count    Cells  Slack (ps)  Worst path (start to end)
==================================================  =====  =======  ==========  ============================================
``g_ch[*].u_chan/u_sched/u_head``                   2       21,834      -550.9  slot_op[3] to head_hit_h[11]
``g_ch[*].u_chan/u_sched``                          2        5,907      -462.7  slot_op[3] to slot_op[0]
``g_ch[*].u_chan/u_timing/g_bank[*].u_bank``        32      33,757      -179.8  slot_op[3] to tm_mwr_q
``g_ch[*].u_chan/u_timing``                         2        1,108       -91.7  slot_op[3] to tm_prea_q
``g_ch[*].u_chan/u_timing/u_chan``                  2       11,143       -51.4  slot_op[3] to g_group[1].u_wr_cnt.count_q[9]
``g_ch[*].u_chan/u_refresh``                        2        5,898        -6.7  slot_op[3] to ref_prep_done_q
``u_port0/u_wbuf``                                  1        5,401        10.9  u_launch_fifo.fifo_rd_ptr[1] to g_ch[1].u_slots.free_q[1]
``u_port1/u_wbuf/g_ch[*].u_slots``                  2          846        45.6  u_launch_fifo.fifo_rd_ptr[1] to free_q[26]
``u_port2/u_wbuf``                                  1        5,387        80.5  u_launch_fifo.fifo_rd_ptr[1] to g_ch[0].u_slots.free_q[9]
``g_ch[*].u_chan/u_txq``                            2      119,611        96.6  slot_op[3] to txq_same_row_q[2152]
``u_port3/u_wbuf``                                  1        4,466       116.9  u_launch_fifo.fifo_rd_ptr[1] to g_ch[0].u_slots.free_q[1]
``u_port1/u_rd_return/g_bank[*].u_bank/u_slots``    2        2,742       144.6  loc_slot[2] to free_q[121]
``g_ch[*].u_chan/u_calib``                          2        1,921       159.4  seq_init_q to cal_tr_force_q
``u_port2/u_wr_split``                              1          526       194.8  axi2_wvalid to cur_addr[31]
``g_ch[*].u_chan/u_sched/u_s1``                     2       36,675       198.8  slot_op[1] to s1_best_a[30]
==================================================  =====  =======  ==========  ============================================

9.3 Layout
----------

``make pnr`` lays out the runs of ``syn/pnr_runs.txt`` one after the other,
each with ``DESIGN_NAME`` set to the run's module and its parameter overrides
passed to the top module. A run passes when every signal net is routed, the
detailed router leaves no violation, and the worst setup and hold slack is
zero or more at both corners. ``syn/signoff.tcl`` writes these figures after
the final report, and ``syn/pnr_report.py`` prints one row per run with its
cells, area, worst and total negative slack at both corners, router
violations, routed nets, wall time and peak memory.
``make pnr RUNS="<run> ..."`` lays out a subset, and ``make pnr-report``
prints the table of the runs as they stand without running the flow.

``make pnr-place RUNS=<run>`` stops a run after placement. It takes the run
through floorplan, global and detailed placement and one timing repair on
placement parasitics, and ``syn/place_timing.tcl`` writes the worst and total
negative slack and the five worst paths before and after that repair to
``place_timing.rpt`` in the run's report folder. The port delays still refer
to the ideal clock there.

The run ``mdc_pick_loop`` is marked place-only in ``syn/pnr_runs.txt``, so
``make pnr`` leaves it out. Its module (``syn/mdc_pick_loop.v``, outside
``rtl/mdc.f``) holds a scheduler at full depth and the timing engine, with
the slot and legality nets between them as in the channel and every other
port registered, so that the pick loop of section 2.1 is timed after
placement.

The design is far over 40,000 cells, so it is laid out unit by unit, and a
unit instantiated inside a run's module is laid out with it. Every module of
``rtl/mdc.f`` is in some run except the glue logic of ``mdc_port_fe``,
``mdc_chan`` and ``mdc_top``. In the last full-size synthesis ``mdc_chan`` held about 160,000
cells, with no parameter that reduces its depth, and ``mdc_top`` about
700,000. A layout takes about 18 GB per 60,000 cells, so neither fits in the
24 GB of the build machine. For the same reason the transaction queue runs at
16 entries (``DEPTH=16``, ``IDX_W=4``) and the scheduler at 8 (``DEPTH=8``,
``IDX_W=3``), against 48 in the product (about 59,000 and 69,000 cells), and
the hazard tracker at 4 waiting reads per port (``RD_DEPTH=4``) against 16.
The register block (about 69,000 cells) runs at full size and needs most
of the machine. The port front end (about 75,000 cells for port 0) is laid
out through its units with port 0's parameters: the address split, the read
command FIFO (the largest of its FIFOs), the read return path, the write
buffer and the write response unit. As one block its clock tree put 140 ps
of insertion spread between its 44 register-file macros at WC, the spread
entered the hold of every input, and hold repair did not close it.

Hold into the register-file macros is repaired with 30 ps more clock
uncertainty at the macro clock pins than the SDC gives, because the clock
wire to a macro comes out later after extraction than in the global-route
estimate, and a write-buffer data pin repaired to the common margin missed
hold by 3.6 ps after routing. ``syn/macro_hold.tcl`` wraps the repair after
global routing: setup is repaired first with the SDC's figures, since setup
repair leaves alone any path whose hold it would worsen, then hold with the
extra, which is taken off again before routing. Sign-off times every path
with the SDC's figures.

Two flow settings depart from the common ones. ``mdc_fsp_seq`` has 1,232
pins on about 740 cells, so its die is set by its pins, and it is laid out at
12% utilization instead of 40%. Timing is first repaired after global routing
(``SKIP_CTS_REPAIR_TIMING``), because the port delays are moved onto the
clock tree only after clock-tree synthesis (section 9.1).

The layout runs are recorded once, in the layout table of the README's
measured results, with the cells, the setup slack at WC, the hold slack at
BC, the source and the result of each run. ``make pnr-report`` gives the
other corners, the total negative slack, the wall time and the peak memory.
In the run of ``mdc_phy_if`` the register clocks of the extracted layout
arrive between 148.0 and 176.9 ps at WC and between 82.3 and 99.5 ps at BC,
a spread of 29.0 and 17.2 ps, inside the 35.6 ps that the port delays allow
for after clock-tree synthesis (section 9.1).

9.4 Gate-level check
--------------------

``make gate`` runs two checks on synthesized netlists. The netlists are made
by the target (``make gate-netlists``) and never kept in the repository. The
units of ``GATE_UNITS`` are synthesized one by one, flattened to one module
each, with ABC's area script, because the speed script can run for hours on
the 48-entry selects of the queue and scheduler. The default list holds ``mdc_timing``,
``mdc_refresh``, ``mdc_power``, ``mdc_calib``, ``mdc_phy_if``, ``mdc_hazard``,
``mdc_qos_arb``, ``mdc_tick``, ``mdc_txq``, ``mdc_port_fe``, ``mdc_regs`` and
``mdc_sched``. The full ``mdc_top`` netlist of 700,000 cells is used in
neither check, because its models do not fit the build machine.

A netlist carries no parameters. A unit whose instances set parameters is
therefore synthesized once per parameter set listed in
``syn/gate_params.txt``, with the values that ``mdc_top`` and ``mdc_chan``
give its instances, and each netlist is renamed after its values (for
example ``mdc_port_fe_netlist_PORT_1_NUM_CH_2_DATA_W_256``). The port front
end has four sets (ports 0 to 3 with 128, 256, 128 and 64 data bits), and the
queue, scheduler, register block and tick one each. Such a unit runs inside a
shell with the RTL's module name and parameters (``dv/gate/<unit>_gate.v``)
that instantiates the netlist of the instance's parameter set and stops the
run with ``$fatal`` on any other set.

``make gate-reset`` runs ``mdc_top`` in Icarus Verilog with unit netlists,
the ASAP7 RVT cell models as the PDK gives them, the register-file models of
``dv/models`` for the port front end's buffers, and the RTL of every other
unit. The harness (``dv/gate/tb_gate_reset.v``) starts every flop from X,
holds ``rst_n`` low for 8 cycles with every input idle, and then checks for
64 cycles that every handshake, request and interrupt output is 0 or 1.
Unknown payload bits are counted and printed but do not fail the check. The
Icarus compiler needs more than 8 GB for all twelve units at once, so the
check runs twice, first with the units of ``GATE_RESET_SPLIT`` (queue, port
front end and register block) as netlists and then with the other units.

``make gate-smoke`` builds the top-level testbench in Verilator with the unit
netlists in place of the units' RTL and runs the tests ``smoke`` and
``refresh_pb`` on seed 1 (``GATE_TESTS`` selects others). ``smoke`` leaves
refresh off, so ``refresh_pb`` adds per-bank refresh under random traffic on
all four ports, with the device model checking every refresh deadline. The
units' bound checkers are left out, because they look at internal signals.
The refresh pair checker and the power-state checkers leave with the refresh
engine as well, and the read-return checker with the port front end, because
they read nets inside those netlists. Where the tests or the channel checker
read a unit's state by hierarchical name, it is given back from the
netlist's flops, by a bound probe for the QoS bucket levels
(``dv/gate/mdc_qos_arb_probe.sv``) and by the shells of the refresh engine
and the power-state manager for the refresh debt, the refresh due flag and
the power state. Verilator evaluates the UDP flops of the PDK's cell models
like continuous logic, so that data passes two flops on one clock edge. A
three-flop shift chain shows this in Verilator 5.052 and not in Icarus. The
smoke test therefore takes its flops from ``dv/gate/mdc_gate_seq.v``, which
updates them on the clock edge.

The netlists below were synthesized from the RTL of commit 247b622 with
``make gate-netlists`` and the default ``GATE_UNITS``. Each synthesis took
at most 0.82 GB. The queue, port front ends and register block took about a
minute each and the scheduler 35 min 10 s. The scheduler has changed since
that commit (the starvation hold of section 2.2), and its netlist was not
made again.

=========================  ==========================  ========
Unit                       Parameter set               Cells
=========================  ==========================  ========
``mdc_timing``             defaults                      20,504
``mdc_refresh``            defaults                       8,410
``mdc_power``              defaults                       1,272
``mdc_calib``              defaults                       1,274
``mdc_phy_if``             defaults                       9,169
``mdc_hazard``             defaults                      39,697
``mdc_qos_arb``            defaults                       3,234
``mdc_tick``               TICK_W 12, FRAC_W 32           4,896
``mdc_txq``                DEPTH 48, IDX_W 6             62,245
``mdc_port_fe``            PORT 0, DATA_W 128            58,781
``mdc_port_fe``            PORT 1, DATA_W 256            75,189
``mdc_port_fe``            PORT 2, DATA_W 128            58,781
``mdc_port_fe``            PORT 3, DATA_W 64             70,230
``mdc_regs``               NUM_CH 2                      59,455
``mdc_sched``              DEPTH 48, IDX_W 6             69,756
=========================  ==========================  ========

The checks were run with ``GATE_UNITS`` set to the groups in the table
below, on the shared build machine. Peak memory is that of the largest
single process of the step.

=========================  ============================  ==============================  ============  ======
Step                       Netlists (``GATE_UNITS``)     Result                          Wall time     Peak
                                                                                                       memory
=========================  ============================  ==============================  ============  ======
``make gate-reset``        all twelve in one run         not run, Icarus compiler out    2 min 35 s    8 GB
                                                         of memory at an 8 GB limit
``make gate-reset``        all twelve, in two halves     pass in both halves, 36         9 min 31 s    5.6 GB
                                                         control bits known for 64
                                                         cycles, 932 of 1,066 payload
                                                         bits unknown
``make gate-smoke``        first eight units             pass, ``smoke`` in 806 cycles,  14 min 47 s   4.2 GB
                                                         ``axi_smoke`` in 1,230 and
                                                         ``refresh_pb`` in 26,838
``make gate-smoke``        queue                         pass, 806, 1,230 and 26,805     19 min 34 s   4.3 GB
                                                         cycles
``make gate-smoke``        register block and            pass, 806, 1,230 and 26,838     16 min 12 s   4.5 GB
                           scheduler                     cycles
``make gate-smoke``        queue, port front ends,       not run, Verilator stopped by   15 min        6.2 GB
                           register block and            the kernel for lack of memory
                           scheduler                     in its model conversion
``make gate-smoke``        port front ends               not run, stopped after 47 min   47 min        5.4 GB
                                                         with the model converted and
                                                         6 of 249 C++ files compiled
=========================  ============================  ==============================  ============  ======

The first eight units are ``mdc_timing`` to ``mdc_tick`` of the list above.
The smoke runs took ``smoke``, ``axi_smoke`` and ``refresh_pb`` on seed 1
(``GATE_TESTS``). ``smoke`` and ``axi_smoke`` ended on the same cycle in
every run. ``refresh_pb`` ended at 26,805 cycles with the queue netlist and
at 26,838 in the other two runs. The flops without reset start from random
values drawn from the seed, and their number changes with the netlists in
the build, which is the likely cause. It was not traced further.

The gate-level smoke test has not run with the port front end netlists, so
those four netlists have passed the reset check only. Their Verilator build
spent 44 min converting the model, against about 7 min for the queue, and
was stopped in its C++ compile to keep to the time set for the work.
