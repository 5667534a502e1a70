=====================================
Mamey-DMC Interface Specification
=====================================

1. Overview and parameters
==========================

Mamey-DMC is a two-channel LPDDR5-class memory controller. It has four AXI4
slave ports, one APB4 register port, one command-level PHY interface per
channel and one clock-manager handshake. Each channel is 16 bits wide on the
device side and moves 16 bytes per controller cycle, so a BL16 burst of 32
bytes takes two cycles on the 128-bit PHY data path. That 32-byte burst is
the unit of work inside the block and is called a chunk.

Every AXI transaction is split into chunks. Each chunk is mapped to a channel,
bank, row and column, ordered against other chunks to the same address, and
scheduled as device commands on the command slot of its channel. The
controller owns the command timing and the PHY owns the CA pin encoding. All
timing values and mode-register contents come from four software-loaded timing
sets, one per frequency set point.

This specification describes the complete block. The RTL of some units may be
absent from a given release, and the README lists which.

1.1 Parameters
--------------

The top level has one parameter. Every port that repeats per channel is a
packed vector with channel 0 in the low bits (``phy_cmd_bank[c*4 +: 4]`` is
the bank of channel c).

======== ======= ==========================================================
Name     Value   Meaning
======== ======= ==========================================================
NUM_CH   2       Number of channels. Per-channel vectors are NUM_CH wide.
======== ======= ==========================================================

The block-wide sizes below are fixed.

=============================== ======= ======================================
Quantity                        Value   Note
=============================== ======= ======================================
AXI ID width                    6       Every port, read and write
AXI address width               32      Byte address
APB address width               12      Byte address, word aligned
Frequency set points            4       Timing sets 0 to 3
Chunk size                      32      Bytes, one BL16 burst
PHY data width                  128     Bits per beat, two beats a chunk
PHY write mask width            16      One bit per byte of a beat
Banks per channel               16      4 bank groups of 4 banks
Row bits                        13-16   Programmed, see section 9
Column bits                     6       Chunk index within a 2 KB row
Transaction queue               48      Entries per channel
Write pool                      68      Pending write chunks per channel
=============================== ======= ======================================

1.2 Port sizes
--------------

The four AXI ports have the sizes below. A read slot is held from address
acceptance until the last beat of the read enters the four-entry R output
queue of the port, and a write slot until its response enters the B output
register. Each port has one read buffer and one write buffer per channel, and
their sizes count chunks.

====== ================== ====== ===== ====== ====== ======== ========
Port   Master             Data   Data  Read   Write  Read     Write
                          bits   bytes slots  slots  buffer   buffer
====== ================== ====== ===== ====== ====== ======== ========
0      CPU cluster        128    16    32     16     48       16
1      NPU                256    32    32     16     128      32
2      Camera, display    128    16    32     16     48       16
3      Audio island       64     8     8      4      16       4
====== ================== ====== ===== ====== ====== ======== ========

Port 2 also carries a 2-bit display urgency input (``axi2_urgency``).

2. Top-level ports
==================

Signals are listed per interface. Directions are seen from the block.

2.1 Clock, reset and interrupt
------------------------------

The global signals are listed below.

=========== ===== ====== ====================================================
Name        Dir   Width  Meaning
=========== ===== ====== ====================================================
clk         in    1      Controller clock, up to 600 MHz
rst_n       in    1      Asynchronous active-low reset, released synchronously to clk
irq         out   1      Interrupt, high while any enabled IRQ_STATUS bit is set
=========== ===== ====== ====================================================

2.2 AXI4 ports
--------------

Each port n (0 to 3) has the signals below under the prefix ``axi<n>_``. The
data width is 128 bits on ports 0 and 2, 256 bits on port 1 and 64 bits on
port 3, and the strobe width is one eighth of it.

============ ===== =============== =============================================
Name         Dir   Width           Meaning
============ ===== =============== =============================================
awid         in    6               Write transaction ID
awaddr       in    32              Write start address
awlen        in    8               Beats minus one
awsize       in    3               Bytes per beat, log2
awburst      in    2               FIXED (0), INCR (1), WRAP (2)
awlock       in    1               Ignored
awcache      in    4               Ignored
awprot       in    3               Ignored
awqos        in    4               Ignored
awvalid      in    1               Write address valid
awready      out   1               Write address ready
wdata        in    128/256/128/64  Write data, byte lanes as in AXI4
wstrb        in    16/32/16/8      Write strobes, one per byte lane
wlast        in    1               Last write beat
wvalid       in    1               Write data valid
wready       out   1               Write data ready
bid          out   6               Response ID
bresp        out   2               OKAY (0), SLVERR (2) or DECERR (3)
bvalid       out   1               Response valid
bready       in    1               Response ready
arid         in    6               Read transaction ID
araddr       in    32              Read start address
arlen        in    8               Beats minus one
arsize       in    3               Bytes per beat, log2
arburst      in    2               FIXED (0), INCR (1), WRAP (2)
arlock       in    1               Ignored
arcache      in    4               Ignored
arprot       in    3               Ignored
arqos        in    4               Ignored
arvalid      in    1               Read address valid
arready      out   1               Read address ready
rid          out   6               Read data ID
rdata        out   128/256/128/64  Read data, byte lanes as in AXI4
rresp        out   2               OKAY (0), SLVERR (2) or DECERR (3), per beat
rlast        out   1               Last beat of the transaction
rvalid       out   1               Read data valid
rready       in    1               Read data ready
============ ===== =============== =============================================

Port 2 has one more input.

============== ===== ====== ===================================================
Name           Dir   Width  Meaning
============== ===== ====== ===================================================
axi2_urgency   in    2      Display urgency level, 0 (none) to 3 (highest)
============== ===== ====== ===================================================

2.3 APB4 register port
----------------------

The register port is a standard APB4 completer.

=============== ===== ====== ==================================================
Name            Dir   Width  Meaning
=============== ===== ====== ==================================================
apb_psel        in    1      Select
apb_penable     in    1      Access phase
apb_pwrite      in    1      1 for a write
apb_paddr       in    12     Byte address, bits [1:0] are ignored
apb_pwdata      in    32     Write data
apb_pstrb       in    4      Byte strobes of a write
apb_pprot       in    3      Protection, bit 0 (privileged) is checked on writes
apb_prdata      out   32     Read data, valid in the completing access phase
apb_pready      out   1      High in the access phase that completes
apb_pslverr     out   1      Error, valid with apb_pready
=============== ===== ====== ==================================================

2.4 PHY interface
-----------------

Every signal below is per channel, packed with channel 0 low. The width given
is that of one channel.

================ ===== ====== ================================================
Name             Dir   Width  Meaning
================ ===== ====== ================================================
phy_cmd_valid    out   1      A command is in the slot this cycle
phy_cmd_op       out   5      Opcode, see section 4.1
phy_cmd_bank     out   4      Bank
phy_cmd_row      out   16     Row
phy_cmd_col      out   6      Column (chunk within the row)
phy_cmd_ap       out   1      Auto-precharge with a column command
phy_cmd_mra      out   8      Mode-register address
phy_cmd_mrop     out   8      Mode-register operand
phy_wr_valid     out   1      A write beat is on phy_wr_data
phy_wr_data      out   128    Write beat, byte 0 in bits [7:0]
phy_wr_mask      out   16     Byte mask of the beat, 1 = byte not written
phy_rd_valid     in    1      A read beat is on phy_rd_data
phy_rd_data      in    128    Read beat, byte 0 in bits [7:0]
phy_freq_req     out   1      Frequency-change request
phy_freq_fsp     out   2      Target set point, stable while phy_freq_req is high
phy_freq_ack     in    1      Frequency-change acknowledge
phy_upd_req      in    1      PHY update request
phy_upd_ack      out   1      PHY update acknowledge, no command while high
phy_train_req    in    1      Retraining request from the PHY
phy_train_start  out   1      Retraining window open, no command while high
phy_train_done   in    1      Retraining finished
phy_init_req     out   1      Device recovery request of initialization
phy_init_ack     in    1      The device is idle, see section 4.9
================ ===== ====== ================================================

2.5 Clock manager
-----------------

The clock manager has one handshake for both channels.

=========== ===== ====== ======================================================
Name        Dir   Width  Meaning
=========== ===== ====== ======================================================
clkm_req    out   1      Clock change request
clkm_fsp    out   2      Target set point, stable while clkm_req is high
clkm_ack    in    1      The clock runs at the period of clkm_fsp from the
                         next cycle (section 4.6)
=========== ===== ====== ======================================================

3. Clock and reset
==================

The whole block runs on ``clk``. There is one clock domain, so a reset always
resets the whole block. The clock manager changes the period of ``clk`` at a
set-point switch, and every timing value is counted in cycles of the set point
that is active. The PHY, the clock manager and the devices are outside the
block and are not reset by ``rst_n``.

``rst_n`` is asserted asynchronously and must be released synchronously to
``clk``. A reset clears every queue, table, buffer pointer and state machine.
Outstanding AXI transactions are lost without a response, so every AXI master
must be reset together with the block. Writes whose early response has been
sent but whose write command has not yet issued are lost as well, so memory
contents after a reset in mid-traffic are known only for writes that were
followed by a read of the same chunk before the reset. Register fields return to the reset
values of section 6.

The outputs are held as follows while ``rst_n`` is low.

========================================== ===================================
Outputs                                    Value during reset
========================================== ===================================
Every AXI ``*ready`` and ``*valid`` output 0
apb_pready, apb_pslverr                    0
phy_cmd_valid, phy_wr_valid                0
phy_freq_req, phy_upd_ack, phy_train_start 0
phy_freq_fsp, clkm_fsp                     0 (section 4.5)
phy_init_req                               0
clkm_req                                   0
irq                                        0
========================================== ===================================

The first cycle after reset is the cycle after the first rising edge of
``clk`` at which ``rst_n`` is high. In that cycle the block behaves as
follows:

- APB accesses complete normally and read the reset values.
- ``arready`` and ``awready`` of every port are high, so an address can be
  accepted in the first cycle. ``wready`` follows the acceptance of the
  matching AW.
- Accepted requests are split and held in the queues, but no device command
  issues until STATUS.INIT_DONE is set (section 14). Write responses follow
  the normal rule of section 7.5 and can therefore be sent before INIT_DONE.
- Read data (``phy_rd_valid``) is ignored until INIT_DONE is set, because no
  read can be outstanding before then. The PHY drops the data of reads issued
  before a reset in the recovery handshake of initialization (section 4.9).
  After a skip-init load, such data is treated as data with nothing expected
  (section 4.4).

The device is not reset with the block, so a reset can leave it with banks
open, in power-down or self-refresh, inside a refresh, or between the MR16
writes of a switch. Initialization (section 14) brings it back to a known
state from any of these.

A reset does not preserve refresh timing. The refresh deadlines of section 12
restart when refresh is enabled after INIT_DONE, and every bank counts as
refreshed at that point.

4. PHY interface protocol
=========================

4.1 Command slot
----------------

Each channel has one command slot per cycle. A command at cycle n is the
command on ``phy_cmd_*`` in a cycle n in which ``phy_cmd_valid`` is high. This
cycle convention is used throughout the specification. NOP is never sent with
``phy_cmd_valid`` high, and opcodes 17 to 31 are not used.

The opcodes and the slot fields that each one uses are listed below. Fields
that are not listed for an opcode carry no meaning, and a checker must not
rely on their value.

======= ====== ======================================== =======================
Opcode  Value  Command                                  Fields used
======= ====== ======================================== =======================
NOP     0      No command (only with phy_cmd_valid low) none
ACT     1      Activate a row                           bank, row
RD      2      Read one chunk                           bank, col, ap
WR      3      Write one chunk, every byte              bank, col, ap
MWR     4      Masked write of one chunk                bank, col, ap
PRE     5      Precharge one bank                       bank
PREA    6      Precharge every bank                     none
REFAB   7      All-bank refresh                         none
REFPB   8      Per-bank refresh of bank and bank ^ 8    bank
MRW     9      Mode-register write                      mra, mrop
MRR     10     Mode-register read                       mra
PDE     11     Power-down entry                         none
PDX     12     Power-down exit                          none
SRE     13     Self-refresh entry                       none
SRX     14     Self-refresh exit                        none
ZQS     15     ZQ calibration start                     none
ZQL     16     ZQ calibration latch                     none
======= ====== ======================================== =======================

The column is the index of the chunk within the open row (a row holds 64
chunks, or 2 KB). A column command has no row field and always addresses the
row that is open in its bank. The auto-precharge bit (``phy_cmd_ap``) closes
the bank with the column command, and no PRE follows it.

The controller keeps the device bank state consistent as follows:

- ACT is sent only to a closed bank. RD, WR and MWR are sent only to an open
  bank. PRE is sent only to an open bank, and PREA at any time.
- REFAB, PDE, SRE and MRW are sent only while every bank is closed. REFPB is
  sent only while both banks of its pair are closed.
- Between PDE and PDX, and between SRE and SRX, no other command is sent.
- A bank counts as closed from the cycle of the PRE, PREA or auto-precharge
  column command that closes it. The spacing that must follow is given by the
  timing rules of section 5.3.

4.2 Write data
--------------

A WR or MWR at cycle n drives ``phy_wr_valid`` high in cycles n+WDLY and
n+WDLY+1, where WDLY is the write-data delay of the active timing set. Beat 0
carries chunk bytes 0 to 15 and beat 1 carries bytes 16 to 31, with the lowest
byte in bits [7:0]. Bit i of ``phy_wr_mask`` is 1 when byte i of the beat must
not be written. A WR has every mask bit at 0. The data bits of a masked byte
carry no meaning. ``phy_wr_valid`` is low in every other cycle.

The smallest supported write-data delay is 4 cycles (``TS_WDLY_MIN``). A set
with a smaller WDLY is a programming error and its write timing is not
specified.

4.3 Read data
-------------

An RD or MRR at cycle n expects beat 0 on ``phy_rd_valid`` at cycle n+RDLY+k,
where 0 <= k <= RWIN, and beat 1 in the cycle right after beat 0. RDLY and
RWIN come from the active timing set. The PHY returns every burst at one
offset k while the active set is unchanged. The cycles n+RDLY to n+RDLY+RWIN
are the read window of that command. The PHY returns bursts in command order
and carries no tag. For an MRR the 8-bit operand is in bits [7:0] of beat 0,
and the rest of the burst is ignored. Beat 0 of a chunk read holds bytes 0 to
15.

The controller keeps consecutive RD and MRR commands of a channel at least
max(RWIN+1, 2) cycles apart, so read windows and bursts never overlap. A dropped burst can
therefore never be taken for the burst of the next read. This spacing is part
of the timing rules of section 5.3.

Each channel registers ``phy_rd_valid`` and ``phy_rd_data`` at the block
boundary. The cycles named in this section and in section 4.4 are cycles at
the pins, and the register makes the channel act on each of them one cycle
later. A chunk whose beat 1 is on the pins at cycle m is written into the read
buffer of its port at cycle m+2. A ``phy_rd_valid`` in a cycle in which
STATUS.INIT_DONE is 0 is ignored.

4.4 Out-of-step recovery
------------------------

Read capture is out of step when one of the following happens on a channel:

- ``phy_rd_valid`` is high while no read is expected, either because no RD
  or MRR is outstanding or because the window of the oldest outstanding one
  has not opened yet.
- The window of the oldest outstanding read ends with no beat 0.
- Beat 0 is not followed by beat 1 in the next cycle.

In the cycle after detection the channel does the following:

1. It stops issuing RD and MRR. Other commands continue under the normal
   rules.
2. It answers every read that is outstanding at detection, and every RD or MRR
   issued up to one cycle after detection, with an error. A port read gets
   SLVERR with data 0 on the beats of that chunk. An MRR result is discarded.
3. It sets IRQ_STATUS.OOS_CHn and STATUS.OOS[n] and counts one event in the
   channel OOS counter.
4. It discards all read data until recovery ends. Any MR4 result of that
   period is ignored.

Because of the input register of section 4.3, each event above is detected
one cycle after it occurs at the pins. Recovery ends at the first cycle at
which PHY_CFG.MAX_PHY_LAT + 1 cycles have passed since the end of the last
open read window and since the last cycle with ``phy_rd_valid`` high.
STATUS.OOS[n] then clears. When
PHY_CFG.AUTO_RETRAIN is 1 the channel then runs a retraining (section 4.8)
before it issues RD or MRR again. Otherwise RD and MRR resume at once. Data
that arrives during recovery does not start a second event.

4.5 Frequency-change handshake
------------------------------

Every handshake of the PHY and clock-manager interfaces is a four-phase level
handshake. The requester raises its request, the responder raises its
acknowledge, the requester drops the request and the responder then drops the
acknowledge. A request is not raised again until the acknowledge of the
previous one is low. The handshake inputs (``phy_freq_ack``, ``clkm_ack``,
``phy_upd_req``, ``phy_train_req``, ``phy_train_done`` and ``phy_init_ack``)
are registered once at the pins, so the controller acts on a change of one of
them one cycle after it. The order of their changes is kept.

For a frequency change the controller raises ``phy_freq_req`` of both
channels in the same cycle, with ``phy_freq_fsp`` holding the target set point
(0 to 3). ``phy_freq_fsp`` is stable from the rise of the request until the
acknowledge falls. The PHY raises ``phy_freq_ack`` once it has moved to the
read and write latencies of that set point. The controller drops the request
once it sees the acknowledge, and the PHY then drops the acknowledge. No
command is on the slot of a channel while its ``phy_freq_req`` or
``phy_freq_ack`` is high. Section 13 gives the place of
this handshake in the switch.

A reset of the block ends a frequency-change or clock-manager handshake that
is under way. ``phy_freq_req`` and ``clkm_req`` fall with the reset and
``phy_freq_fsp`` and ``clkm_fsp`` take their reset value of 0, even while
an acknowledge is still high. From the reset until the next rise of its request,
``phy_freq_fsp`` or ``clkm_fsp`` carries no meaning and can change at any
cycle. A PHY or clock manager must use the target set point only within a
handshake whose request rose after the reset. An acknowledge that is high at
the reset is dropped when the responder sees the request low, which can be
any number of cycles later. Initialization raises no request of any
handshake until every acknowledge left high by the reset is low, so the first
handshake after a reset starts with its request and acknowledge both low.

4.6 Clock-manager handshake
---------------------------

After both PHY handshakes have completed, the controller raises ``clkm_req``
with ``clkm_fsp`` holding the target set point, stable until ``clkm_ack``
falls. The clock manager raises ``clkm_ack`` when it changes the period of
``clk`` to that of the set point. The controller then drops ``clkm_req`` and
the clock manager drops ``clkm_ack``. No command is on either slot during
this handshake. A reset ends it as section 4.5 states.

The clock keeps the old period up to and including the cycle in which the
clock manager raises ``clkm_ack``, and every later cycle has the period of
the target. The delay from the rise of ``clkm_req`` to the rise of
``clkm_ack`` is the clock manager's own and may differ from one switch to
the next. Because ``clkm_ack`` is registered at the pins (section 4.5), the
first cycle in which the controller has registered ``clkm_ack`` high is
exactly the first cycle at the new period.

4.7 PHY update handshake
------------------------

The PHY requests an update window by raising ``phy_upd_req`` and holds it high
until its update is done. The channel then does the following:

1. It leaves power-down or self-refresh if it is in one of them.
2. It stops issuing traffic commands and waits until every issued write beat
   has been sent and every outstanding read has been returned.
3. It issues refreshes until the postponement headroom covers MAINT_WIN.UPD_WIN
   (section 12.4).
4. It raises ``phy_upd_ack``. No command is sent while ``phy_upd_ack`` is high.
5. When ``phy_upd_req`` falls, it drops ``phy_upd_ack`` and resumes.

An update requested during a set-point switch, during initialization or during
a retraining of the same channel waits until that has finished.

4.8 Retraining handshake
------------------------

A retraining of a channel is started for any of the following causes:

- The PHY raises ``phy_train_req``. This is served whatever CTRL.TRAIN_EN
  holds.
- The periodic retraining interval of CAL1 expires and CTRL.TRAIN_EN is 1
  (section 16).
- An out-of-step recovery ends and PHY_CFG.AUTO_RETRAIN is 1.
- A set-point switch has swapped the timing set and CTRL.TRAIN_EN is 1
  (section 13).

The channel leaves power-down or self-refresh, stops traffic, waits for its
in-flight data as for an update, restores refresh headroom for
MAINT_WIN.TRAIN_WIN, issues PREA if any bank is open, and waits until every
timing constraint of the commands already issued has expired. It then raises
``phy_train_start``. The PHY raises ``phy_train_done`` when it has finished,
the controller drops ``phy_train_start``, and the PHY drops
``phy_train_done``. No command is sent while ``phy_train_start`` is high.

The PHY holds ``phy_train_req`` high until it sees ``phy_train_start`` and
drops it before it raises ``phy_train_done``. Causes that are pending
together are served by one retraining. A retraining that becomes due during a
set-point switch waits until the switch has finished, except the one that is
part of the switch. STATUS.TRAIN_BUSY[n] is high from the start of the
preparation until ``phy_train_start`` falls, and IRQ_STATUS.TRAIN_DONE is set
in the cycle ``phy_train_start`` falls.

4.9 Recovery handshake
----------------------

Initialization starts with a recovery handshake on every channel, because a
reset of the block leaves the device in a state that the controller does not
know. The PHY keeps driving its device through the reset and knows that
state. The handshake is four-phase as in section 4.5.

The controller raises ``phy_init_req`` of every channel in the same cycle,
once ``phy_freq_ack``, ``phy_init_ack`` and ``clkm_ack`` are all low. The PHY
then does the following on its own, with the timing of the set point it runs
at:

1. It drops every read burst and write burst still in flight, and it drives
   ``phy_rd_valid`` low from the rise of the request until the next RD or MRR.
2. It ends power-down with PDX or self-refresh with SRX if the device is in
   one of them.
3. It waits until every timing constraint of section 5.3 of the commands
   sent so far has expired, its own included.
4. It closes every open bank with PREA and waits tRPab.

It then raises ``phy_init_ack``. At that point every bank is closed, the
device is outside power-down and self-refresh, and no timing constraint of an
earlier command is pending. The mode registers, MR16 and the memory contents
are kept. The controller drops ``phy_init_req`` in the cycle after it sees the
acknowledge, and the PHY then drops ``phy_init_ack``. No command is on the
slot of a channel while its ``phy_init_req`` or ``phy_init_ack`` is high. At
the first initialization after power-up the PHY also runs the power-up and
reset sequence of the device in this handshake.

5. Timing sets and timing rules
===============================

5.1 Timing-set layout
---------------------

A timing set is 32 words of 32 bits. Words 0 to 15 hold the timing values and
travel inside the block as one 512-bit bus, with word w in bits 32*w+31 to
32*w. Words 16 to 31 hold the mode-register table. Every timing value is in
cycles of the set point that the set belongs to, except where the table gives
another unit. Bits that are not listed are reserved, read as 0 and ignore
writes.

The fields of words 0 to 15 are listed below. The names are those of the
register header (``MDC_TS_<name>_SHIFT``) and of the RTL field positions
(``TS_<name>_LSB``).

====== ======= ========= =====================================================
Word   Bits    Name      Meaning
====== ======= ========= =====================================================
0      7:0     TRCD      tRCD, ACT to column command, same bank
0      15:8    TRAS      tRAS, ACT to PRE, same bank
0      23:16   TRC       tRC, ACT to ACT, same bank
0      31:24   TRPPB     tRPpb, PRE to ACT, same bank
1      7:0     TRPAB     tRPab, PREA to ACT
1      15:8    TRRD      tRRD, ACT to ACT, other bank
1      23:16   TFAW      tFAW, four-activate window
1      31:24   TPPD      tPPD, precharge to precharge
2      7:0     TCCDL     tCCD_L, column to column, same bank group
2      15:8    TCCDS     tCCD_S, column to column, other bank group
2      23:16   TCCDMW    tCCDMW, WR or MWR to MWR, same bank
2      31:24   TRTW      tRTW, RD to WR or MWR
3      7:0     TWTRL     tWTR_L, write to RD, same bank group
3      15:8    TWTRS     tWTR_S, write to RD, other bank group
3      23:16   TRTP      tRTP, RD to PRE, same bank
3      31:24   TWTP      tWTP, write command to PRE, same bank
4      7:0     TRDAACT   tRDA_ACT, RD with auto-precharge to ACT
4      15:8    TWRAACT   tWRA_ACT, write with auto-precharge to ACT
4      23:16   TMRW      tMRW, mode-register command to mode-register command
4      31:24   TMRD      tMRD, mode-register command to other command
5      11:0    TRFCAB    tRFCab, REFAB to any command
5      27:16   TRFCPB    tRFCpb, REFPB to ACT of its pair and to REFAB
6      7:0     TPBR2PBR  tpbR2pbR, REFPB to REFPB
6      15:8    TPBR2ACT  tpbR2act, REFPB to ACT of another bank
7      7:0     TXP       tXP, PDX to any command
7      15:8    TCKE      tCKE, PDE to PDX
7      23:16   TSR       tSR, SRE to SRX
8      11:0    TXSR      tXSR, SRX to any command
8      23:16   TZQLAT    tZQLAT, ZQL to any command
9      11:0    TZQCAL    tZQCAL, ZQS to ZQL
9      27:16   TFC       tFC, timing-set swap to the first command (section 13)
10     5:0     WDLY      Write-data delay, WR or MWR to beat 0, at least 4
10     13:8    RDLY      Read latency, RD or MRR to the start of the window
10     19:16   RWIN      Read window length minus one
11     1:0     CAACT     CA occupancy of ACT
11     3:2     CACOL     CA occupancy of RD, WR and MWR
11     5:4     CAPRE     CA occupancy of PRE and PREA
11     7:6     CAREF     CA occupancy of REFAB and REFPB
11     9:8     CAMR      CA occupancy of MRW and MRR
11     11:10   CAOTH     CA occupancy of PDE, PDX, SRE, SRX, ZQS and ZQL
12     11:0    TICK      Refresh tick period in cycles (0 acts as 1)
12     27:16   REFIAB    All-bank refresh interval in ticks
13     11:0    REFIPB    Per-bank refresh interval in ticks
14     none    reserved  Reads as 0, writes are ignored
15     4:0     MRCNT     Number of mode-register entries used, 0 to 16
====== ======= ========= =====================================================

Each of words 16 to 31 holds one entry of the mode-register table (word 16+i
is entry i). Entries 0 to MRCNT-1 are written in order by initialization and
by a switch (sections 13 and 14), and an MRCNT above 16 acts as 16.

====== ======= ========= =====================================================
Word   Bits    Name      Meaning
====== ======= ========= =====================================================
16+i   7:0     MR_OP     Operand of entry i
16+i   15:8    MR_ADDR   Mode-register address of entry i
====== ======= ========= =====================================================

The CA occupancy fields give the command-bus cycles that a command takes at
the PHY. A value of 0 counts as 1, and ACT normally takes 2. Software must set
TICK so that TICK clock periods last the same time at every set point (for
example 30 at 1,667 ps and 5 at 10,000 ps), because refresh and calibration
intervals count ticks across switches. Section 12.1 gives how the refresh
tick is counted when TICK changes.

5.2 Conventions of the rules
----------------------------

A rule "A to B: t" between a command A at cycle a and a later command B
requires B's cycle to be at least a+t. Values 0 and 1 impose nothing beyond
one command per cycle. Every value is taken from the active timing set and
counted in its cycles. Every rule applies to every pair of commands on one
channel. The two channels are independent.

Bank b is in bank group b[3:2] (4 groups of 4 banks). With CTRL.BANK16 set the
device has 16 banks and no bank groups. The _S values then apply between every
pair of banks and the _L values are unused.

A REFPB to bank b refreshes banks b and b^8, which form a bank pair. Both banks
must be closed, and both take the constraints of the REFPB. In the table, a
"same bank" rule with REFPB on either side applies to both banks of the pair.
With CTRL.REFPB_FAW set, a REFPB counts as an ACT for tFAW and for tRRD, both
as the earlier and as the later command.

5.3 Timing rules
----------------

The rules below are normative. The device model checks every one of them
except the last, which is a rule of the controller and is checked at the PHY.

=================================== ================ =================================
A to B                              Scope            Minimum spacing
=================================== ================ =================================
ACT to RD, WR, MWR                  same bank        tRCD
ACT to PRE                          same bank        tRAS
ACT to PREA                         any bank         tRAS
ACT to ACT                          same bank        tRC
ACT to ACT                          other bank       tRRD
ACT to ACT, four-activate           channel          tFAW from the 4th most recent ACT
PRE to ACT                          same bank        tRPpb
PREA to ACT                         any bank         tRPab
PRE to REFPB                        same bank        tRPpb
PRE to REFAB                        any bank         tRPpb
PREA to REFAB, REFPB                channel          tRPab
PRE to MRW                          any bank         tRPpb
PREA to MRW                         channel          tRPab
PRE, PREA to PRE, PREA              any bank         tPPD
RD to RD                            same bank group  tCCD_L
RD to RD                            other bank group tCCD_S
WR, MWR to WR, MWR                  same bank group  tCCD_L
WR, MWR to WR, MWR                  other bank group tCCD_S
WR, MWR to MWR                      same bank        tCCDMW, in addition
RD to WR, MWR                       any bank         tRTW
WR, MWR to RD                       same bank group  tWTR_L
WR, MWR to RD                       other bank group tWTR_S
RD to PRE, PREA                     same bank        tRTP
WR, MWR to PRE, PREA                same bank        tWTP
RD with AP to ACT, REFPB            same bank        tRDA_ACT
RD with AP to REFAB, PRE, PREA      its bank         tRDA_ACT
WR, MWR with AP to ACT, REFPB       same bank        tWRA_ACT
WR, MWR with AP to REFAB, PRE, PREA its bank         tWRA_ACT
Any command to any command          channel          CA occupancy of A
MRW, MRR to MRW, MRR                channel          tMRW
MRW, MRR to any other command       channel          tMRD
REFAB to any command                channel          tRFCab
REFPB to ACT                        same bank        tRFCpb
REFPB to REFAB                      channel          tRFCpb
REFPB to REFPB                      channel          tpbR2pbR
REFPB to ACT                        other bank       tpbR2act
PDE to PDX                          channel          tCKE
PDX to any command                  channel          tXP
SRE to SRX                          channel          tSR
SRX to any command                  channel          tXSR
PRE to SRE                          any bank         tRPpb
PREA to SRE                         channel          tRPab
RD, WR, MWR with AP to SRE          its bank         tRDA_ACT, tWRA_ACT
ZQS to ZQL                          channel          tZQCAL
ZQL to any command                  channel          tZQLAT
RD, MRR to RD, MRR                  channel          max(RWIN+1, 2) (controller rule)
=================================== ================ =================================

The CA occupancy of A is CAACT for ACT, CACOL for RD, WR and MWR, CAPRE for
PRE and PREA, CAREF for REFAB and REFPB, CAMR for MRW and MRR, and CAOTH for
PDE, PDX, SRE, SRX, ZQS and ZQL. A column command with auto-precharge is also
an RD, WR or MWR for every other rule. A spacing that was loaded before a swap
of the active timing set keeps the value of the set that was active when the
earlier command issued. The switch sequence waits until every such spacing has
expired before the clock changes (section 13). The data timing of WR, MWR, RD and MRR
is given in sections 4.2 and 4.3. The last rule keeps the read windows of two
reads apart, and its floor of 2 keeps their two-beat bursts apart at RWIN 0.

5.4 Exactness
-------------

Every command goes out on a cycle that meets every rule of section 5.3 under
the active set. Wherever the scheduler intends a command, it goes out on the
earliest such cycle.

The scheduler decides in cycle n which command is in the slot in cycle n+1.
The legality it uses for cycle n+1 covers every command up to and including
the one in the slot in cycle n. Commands before cycle n are covered by terms
that the timing engine registers a cycle ahead from its counters. The command
in the slot is covered by a mask that gives, for each pair of command classes
and for the same bank, the same bank group or elsewhere, whether the later
class may follow after one cycle. The mask is derived from the programmed
values of the active set when that set is swapped in.

The timing engine never delays a command past its first legal cycle, for any
programmed value including 0 and 1. A command can be legal on a cycle and
still go out later by design only in the following cases:

- The command needs the bank-state change of the command in the cycle just
  before it (a column command right after the ACT of its bank, or an ACT right
  after the PRE of its bank). It goes out no earlier than two cycles after that
  command. At the top set point every such spacing is already at least 2.
- The command is a PRE to a bank right after a column command to that bank.
  It goes out no earlier than three cycles after the column command, because
  the head of the bank is refilled only from state that includes the column
  command (section 11.1). Where tRTP or tWTP is 3 or more, as at the top set
  point, this costs nothing.
- The command comes from a maintenance requester whose previous command was
  in the slot in the cycle before (the requester sees its grant in the slot
  register, Design Description, section 6). Two commands of one requester are
  at least two cycles apart, which costs a cycle only where the spacing and
  the CA occupancy of the earlier command are both at most 1 (for example a
  PRE of the refresh engine right after its REFPB, spaced by CAREF alone, or
  an MRW after an MRW with tMRW and CAMR at 1).
- The command is an aligned all-bank refresh (section 12.7). Both REFAB
  commands go out one cycle after the later of the two first legal cycles,
  because the join between the channels is registered on both sides. A
  cycle in which a calibration command waits does not count as legal for
  the pair unless the refresh has reached its deadline. A cycle in which a
  power-state or switch command of either channel waits never counts.
- The command is the first of a chunk that has just been inserted into the
  queue. It goes out no earlier than six cycles after the cycle in which the
  chunk is inserted, because the queue takes a new entry through its insertion
  register and holds it back for one more cycle, and the two scheduler stages
  are registered. A chunk inserted in cycle i is a candidate in cycle i+5 and
  in the slot in cycle i+6.
- The command is the first after a set-point switch or initialization and
  tFC of the new set is below 6. It goes out 6 cycles after the swap (section
  13.1).
- The command is held by a maintenance mask (a refresh, calibration or power
  request at its deadline masks column commands and ACTs to its banks), by a
  quiesce for a switch, update or retraining, by a power state, by out-of-step
  recovery (RD and MRR only), by a full read capture queue (RD and MRR only),
  or before INIT_DONE.
- The scheduler does not intend the command on that cycle, because of the
  policy of section 11: row hits first, the batch direction and its
  hysteresis, the starvation and deadline masks, the hit rule that bars a
  PRE, or another command chosen for the same slot.

For the first-legal-cycle target a command counts as issued on its first legal
cycle when no cycle after the previous command of its channel would have met
every rule of section 5.3 for it. Misses are listed with the command, its
cycle and its first legal cycle.

5.5 Shadow, committed and active copies
---------------------------------------

Each timing set exists in three kinds of copy. Software writes the shadow copy
of a set. The committed copy is loaded from the shadow by a commit and can be
read but not written. The active copy is the one set that the controller runs
on. It cannot be read, and STATUS.ACTIVE_FSP tells which set it was loaded
from.

A write to COMMIT with a mask of sets copies the shadow of each named set into
its committed copy in the cycle of the write. A set that is the target of a
switch in progress, or the boot set while initialization runs, is held
instead. STATUS.COMMIT_HELD is then 1 and COMMIT reads the held mask. While a
set is held, an APB write to its shadow is stalled with ``apb_pready`` low
until the held commit has been applied. The held commit is applied in the
cycle the switch or initialization finishes, so it copies exactly the shadow
values that were present when COMMIT was written. Sets of the same write that
are not held are committed at once.

The active copy changes only in two places. Before initialization loads it,
every field of the active copy is 0. Initialization loads it from the
committed copy of CTRL.BOOT_FSP, and a switch loads it from the committed copy
of its target in one cycle (the swap). A commit of the active set therefore
changes its committed copy but not the active copy, which is reloaded at the
next switch. That switch may target the same set point. A switch always uses
the committed copy of its target, so a set that was rewritten but not
committed switches with its old committed values.

A write to FSP_SWITCH requests a switch to FSP_SWITCH.TARGET. It is accepted
when STATUS.INIT_DONE is 1 and no switch is in progress. Otherwise it is
refused. Nothing changes and IRQ_STATUS.SWITCH_REFUSED is set. FSP_SWITCH
reads the target of the last accepted switch (0 before the first one) and
BUSY. SWITCH_CYC reads the length of the last switch in cycles, as defined in
section 13.3.

6. Register map
===============

6.1 APB access
--------------

The register port is an APB4 completer with zero wait states. Every access
completes in its first access phase, except a write to the shadow of a held
timing set (section 5.5), which is stalled with ``apb_pready`` low until the
held commit has been applied. A write takes effect at the end of its access
phase. A read returns the register values of the cycle of its setup phase.
``apb_pstrb`` selects the bytes that a write changes. A bit that acts on a
write (CTRL.INIT_START, FSP_SWITCH, COMMIT and CNT_CTRL.CLEAR) acts only when
``apb_pstrb[0]`` is 1. ``apb_paddr[1:0]`` is ignored.

An access completes with ``apb_pslverr`` high, and is otherwise ignored, in
the following cases. A read that fails returns 0.

- The address is not mapped.
- A write targets a read-only register.
- A write has ``apb_pprot[0]`` at 0 (unprivileged). Reads are not checked.

Reserved and unused bits read as 0, and writes to them are ignored without an
error. Mapped addresses are the registers of sections 6.2 and 6.3, the counter
words of the channels present (section 6.4) and the timing-set windows
(section 6.5). Every other address is unmapped.

The access types used below are RW (read and write), RO (read only, a write
is an error), W1C (read, write 1 to clear) and WO (write only, the bit acts on
a write and reads as 0).

6.2 Register summary
--------------------

The registers are listed below with their reset values.

======== ============== ====== ============ =========================================
Offset   Name           Access Reset        Content
======== ============== ====== ============ =========================================
0x000    ID             RO     0x4D444301   Block identifier
0x004    CTRL           RW     0x00000000   Global control
0x008    STATUS         RO     0x00000000   Global status
0x00C    FSP_SWITCH     RW     0x00000000   Set-point switch request and status
0x010    COMMIT         RW     0x00000000   Timing-set commit
0x014    IRQ_STATUS     W1C    0x00000000   Interrupt status
0x018    IRQ_ENABLE     RW     0x00000000   Interrupt enable
0x01C    CNT_CTRL       WO     0x00000000   Event counter control
0x020    AMAP0          RW     0x00100A02   Channel bit and row field
0x024    AMAP1          RW     0x09080706   Bank bit positions
0x028    AMAP_XOR01     RW     0x00000000   Row masks for bank bits 0 and 1
0x02C    AMAP_XOR23     RW     0x00000000   Row masks for bank bits 2 and 3
0x030    TXQ_CFG        RW     0x08002004   Queue reservation, write cap, starvation
0x034    SCHED0         RW     0x200C1020   Batching thresholds
0x038    SCHED1         RW     0x00000202   Page policy and urgency level
0x03C    PHY_CFG        RW     0x00000140   Read recovery settings
0x040    REF0           RW     0x00002088   Refresh postponement and pull-in
0x044    REF1           RW     0x00060010   Temperature polling
0x048    REF_RATE       RW     0x11124888   Refresh interval multipliers
0x04C    PWR0           RW     0x10000040   Power-state idle times
0x050    PWR1           RW     0xFFFFFFFF   Allowed wake latency per urgency level
0x054    CAL0           RW     0x01000400   ZQ calibration interval
0x058    CAL1           RW     0x01000400   Retraining interval
0x05C    MAINT_WIN      RW     0x00010101   Maximum maintenance window lengths
0x060    TEMP_STATUS    RO     0x00000000   Last refresh-rate code per channel
0x064    SWITCH_CYC     RO     0x00000000   Cycles of the last switch
0x080    QOS_P0         RW     0x02001040   QoS settings of port 0
0x084    QOS_P1         RW     0x02001040   QoS settings of port 1
0x088    QOS_P2         RW     0x02001040   QoS settings of port 2
0x08C    QOS_P3         RW     0x02001040   QoS settings of port 3
0x100    CNT block 0    RO     0x00000000   Event counters of channel 0 (section 6.4)
0x140    CNT block 1    RO     0x00000000   Event counters of channel 1
0x400    TSET shadow    RW     0x00000000   Shadow copies, 0x80 bytes per set
0x600    TSET commit    RO     0x00000000   Committed copies, 0x80 bytes per set
======== ============== ====== ============ =========================================

6.3 Register fields
-------------------

**ID (0x000).** The register reads 0x4D444301 ("MDC" and revision 1).

**CTRL (0x004).** Global control is listed below. The fields BOOT_FSP,
SKIP_INIT and BANK16 must be set before INIT_START and must not change while
STATUS.INIT_DONE is 1. The effect of changing them later is not specified.
REF_PB may change while REF_EN is 0, or in the write that sets REF_EN, and
the refresh engine then starts in the new mode with a whole interval of that
mode (section 12.1). A change of REF_PB while REF_EN is 1 is not specified.

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
0      INIT_START   WO     0     Write 1 to start initialization (section 14)
1      SKIP_INIT    RW     0     1 loads the boot set without device commands
3:2    BOOT_FSP     RW     0     Boot set point
4      BANK16       RW     0     1 for 16-bank organization, 0 for bank groups
5      REF_EN       RW     0     Refresh engine enable
6      REF_PB       RW     0     1 for per-bank refresh, 0 for all-bank
7      PD_EN        RW     0     Idle power-down enable
8      SR_EN        RW     0     Idle self-refresh enable
9      ZQ_EN        RW     0     Periodic ZQ calibration enable
10     TRAIN_EN     RW     0     Periodic and post-switch retraining enable
11     REFPB_FAW    RW     0     1 counts REFPB as an ACT for tFAW and tRRD
====== ============ ====== ===== ==============================================

INIT_START is honored only while STATUS.INIT_DONE and STATUS.INIT_BUSY are
both 0. The other fields of the same write take effect in the same cycle, so
one write can set them and start initialization.

**STATUS (0x008).** Global status is listed below. Per-channel fields hold
channel c at the lowest bit of the field plus c (or plus 2c for PSTATE).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
0      INIT_DONE    RO     0     Initialization has finished
2:1    ACTIVE_FSP   RO     0     Set point of the active copy
3      SWITCH_BUSY  RO     0     A switch is in progress
4      COMMIT_HELD  RO     0     A commit is held (section 5.5)
5      INIT_BUSY    RO     0     Initialization is in progress
11:8   PSTATE       RO     0     Power state per channel, 2 bits each
13:12  OOS          RO     0     Out-of-step recovery in progress, per channel
15:14  TRAIN_BUSY   RO     0     Retraining in progress, per channel
17:16  REF_UNMET    RO     0     Refresh programming outside the condition of
                                 section 12.8, per channel
19:18  PROG_UNMET   RO     0     Refresh programming outside the progress
                                 condition of section 12.8, per channel
====== ============ ====== ===== ==============================================

PSTATE is 0 for active, 1 for power-down (from the PDE cycle to the PDX
cycle) and 2 for self-refresh (from the SRE cycle to the SRX cycle).

**FSP_SWITCH (0x00C).** The fields are listed below. A write with
``apb_pstrb[0]`` set requests a switch to the written TARGET (section 5.5).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
1:0    TARGET       RW     0     Set point requested by a write. A read gives
                                 the target of the last accepted switch, and 0
                                 before the first one.
8      BUSY         RO     0     Same as STATUS.SWITCH_BUSY, writes ignored
====== ============ ====== ===== ==============================================

**COMMIT (0x010).** The field is listed below.

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
3:0    SET          RW     0     A write with bit s set commits timing set s.
                                 A read gives the mask of held sets.
====== ============ ====== ===== ==============================================

**IRQ_STATUS (0x014) and IRQ_ENABLE (0x018).** Both registers have the bits
below. A status bit is set by its event whatever the enable holds, and it
stays set until software writes 1 to it. An event in the same cycle as the
clearing write leaves the bit set. All bits reset to 0.

The table gives for each bit its event and the cycle n in which the event
sets it. The bit reads 1 from cycle n+1. ``irq`` is high while any bit is set
in both registers, so it follows an enabled bit from cycle n+1.

====== ================ ========================================================
Bit    Name             Set in the cycle
====== ================ ========================================================
0      SWITCH_DONE      The last cycle of a switch, the last in which
                        STATUS.SWITCH_BUSY is 1
1      SWITCH_REFUSED   The access phase of a refused write to FSP_SWITCH
2      INIT_DONE        The cycle before STATUS.INIT_DONE is first 1
3      OOS_CH0          The first cycle in which STATUS.OOS of channel 0 is 1,
                        the cycle after detection (section 4.4)
4      OOS_CH1          As OOS_CH0, for channel 1
5      TEMP_CH0         The first cycle in which TEMP_STATUS holds the code of
                        an MR4 result of channel 0 at or above REF1.TEMP_CODE
6      TEMP_CH1         As TEMP_CH0, for channel 1
7      DECERR           The cycle after the handshake of a B or R beat with
                        DECERR on any port
8      SLVERR           The cycle after the handshake of a B or R beat with
                        SLVERR on any port
9      TRAIN_DONE       The first cycle in which ``phy_train_start`` of either
                        channel is low after a retraining window
10     REF_UNMET_CH0    The first cycle in which STATUS.REF_UNMET of channel 0
                        is 1
11     REF_UNMET_CH1    As REF_UNMET_CH0, for channel 1
12     PROG_UNMET_CH0   The first cycle in which STATUS.PROG_UNMET of channel 0
                        is 1
13     PROG_UNMET_CH1   As PROG_UNMET_CH0, for channel 1
====== ================ ========================================================

**CNT_CTRL (0x01C).** Writing 1 to CLEAR sets every event counter of every
channel to 0. An event in the cycle of the clearing write is not counted.

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
0      CLEAR        WO     0     Write 1 to clear all event counters
====== ============ ====== ===== ==============================================

**AMAP0 (0x020).** The channel bit and the row field are listed below
(section 9). CH_BIT is a bit number of the chunk address, and the row
positions are bit numbers of the channel chunk address.

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
4:0    CH_BIT       RW     2     Chunk address bit that selects the channel
12:8   ROW_BASE     RW     10    Lowest bit of the row field
20:16  ROW_BITS     RW     16    Row width, 13 to 16
====== ============ ====== ===== ==============================================

**AMAP1 (0x024).** The sources of the four bank bits are listed below, as bit
numbers of the channel chunk address (section 9).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
4:0    BANK0_BIT    RW     6     Source of bank bit 0
12:8   BANK1_BIT    RW     7     Source of bank bit 1
20:16  BANK2_BIT    RW     8     Source of bank bit 2
28:24  BANK3_BIT    RW     9     Source of bank bit 3
====== ============ ====== ===== ==============================================

**AMAP_XOR01 (0x028) and AMAP_XOR23 (0x02C).** Each register holds two row
masks. Bit i of a mask selects row bit i into the parity that is XORed into
that bank bit.

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
15:0   XOR0, XOR2   RW     0     Row mask of bank bit 0 (XOR01) or 2 (XOR23)
31:16  XOR1, XOR3   RW     0     Row mask of bank bit 1 (XOR01) or 3 (XOR23)
====== ============ ====== ===== ==============================================

**TXQ_CFG (0x030).** Queue admission and starvation are listed below
(section 10.3 and section 11).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
5:0    URG_RSV      RW     4     Queue entries that only urgent reads may take
13:8   WR_CAP       RW     32    Largest number of write entries, 0 for no cap
31:16  STARVE       RW     2048  Starvation limit in cycles, 0 disables
====== ============ ====== ===== ==============================================

**SCHED0 (0x034).** Batching thresholds are listed below (section 11.3).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
5:0    WR_HI        RW     32    Write entries that start a write batch
13:8   WR_LO        RW     16    Write entries that end a write batch
21:16  BATCH_MIN    RW     12    Column commands before a batch may end
29:24  BATCH_MAX    RW     32    Column commands that end a batch, 0 for none
====== ============ ====== ===== ==============================================

**SCHED1 (0x038).** Page policy and urgency are listed below (sections 10.2
and 11.4).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
1:0    PAGE         RW     2     Page policy: 0 open, 1 closed, 2 adaptive,
                                 3 acts as open
9:8    URG_LEVEL    RW     2     Urgency level at which port 2 reads are urgent
====== ============ ====== ===== ==============================================

**PHY_CFG (0x03C).** Read recovery settings are listed below (section 4.4).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
7:0    MAX_PHY_LAT  RW     64    Quiet cycles that end out-of-step recovery
8      AUTO_RETRAIN RW     1     1 retrains after out-of-step recovery
====== ============ ====== ===== ==============================================

**REF0 (0x040).** Refresh scheduling is listed below (section 12). Counts are
in refresh commands of the current mode (REFAB, or REFPB with CTRL.REF_PB).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
3:0    POSTPONE     RW     8     Largest number of postponed refreshes
7:4    PULLIN       RW     8     Largest number of refreshes pulled in
15:8   IDLE         RW     32    Idle cycles before a refresh is pulled in
====== ============ ====== ===== ==============================================

**REF1 (0x044).** Temperature polling is listed below (section 12.5).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
15:0   MR4_PERIOD   RW     16    Ticks between MR4 reads
18:16  TEMP_CODE    RW     6     Refresh-rate code that raises IRQ_TEMP_CHn
19     MR4_EN       RW     0     Periodic MR4 polling enable
====== ============ ====== ===== ==============================================

**REF_RATE (0x048).** The register holds eight 4-bit multipliers E0 to E7 in
bits [4c+3:4c]. The refresh interval for refresh-rate code c is
floor(interval x Ec / 4) ticks, and an Ec of 0 acts as 1. The reset value
gives codes 0 to 2 twice the interval, code 3 the programmed interval, code 4
half of it and codes 5 to 7 a quarter of it.

**PWR0 (0x04C).** The idle times of the power states are listed below
(section 15).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
15:0   PD_IDLE      RW     64    Idle cycles before power-down
31:16  SR_IDLE      RW     4096  Idle cycles before self-refresh
====== ============ ====== ===== ==============================================

**PWR1 (0x050).** The wake latency allowed at each display urgency level is
listed below, in units of 16 cycles. A value of 0xFF sets no limit.

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
7:0    LAT_U0       RW     0xFF  Wake latency allowed at urgency level 0
15:8   LAT_U1       RW     0xFF  Wake latency allowed at urgency level 1
23:16  LAT_U2       RW     0xFF  Wake latency allowed at urgency level 2
31:24  LAT_U3       RW     0xFF  Wake latency allowed at urgency level 3
====== ============ ====== ===== ==============================================

**CAL0 (0x054) and CAL1 (0x058).** CAL0 controls ZQ calibration and CAL1
controls periodic retraining, with the same layout (section 16).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
15:0   PERIOD       RW     1024  Ticks from the last run until the next is due
31:16  LIMIT        RW     256   Ticks after it is due until it is forced
====== ============ ====== ===== ==============================================

**MAINT_WIN (0x05C).** The longest expected window of each kind is listed
below, in refresh intervals of the current mode (section 12.4).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
7:0    SWITCH_WIN   RW     1     Set-point switch blackout
15:8   TRAIN_WIN    RW     1     Retraining window
23:16  UPD_WIN      RW     1     PHY update window
====== ============ ====== ===== ==============================================

**TEMP_STATUS (0x060).** Bits [3c+2:3c] hold the refresh-rate code (MR4
OP[2:0]) of the last valid MR4 result of channel c. The reset value is 0.

**SWITCH_CYC (0x064).** Bits [15:0] hold the cycles from the acceptance of
the last FSP_SWITCH write to the first command under the new set, as defined
in section 13.3, saturating at 0xFFFF. The reset value is 0.

**QOS_P0 to QOS_P3 (0x080 to 0x08C).** Each port has the QoS settings below
(section 10).

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
7:0    RATE         RW     64    Token rate in 1/256 chunk per cycle
15:8   DEPTH        RW     16    Bucket depth in chunks
31:16  AGE_LIMIT    RW     512   Head age that raises priority, 0 disables
====== ============ ====== ===== ==============================================

6.4 Event counters
------------------

Each channel c has eight 32-bit counters at 0x100 + 0x40*c. They count
commands on the command slot of the channel, from traffic and maintenance
alike, and wrap at 2^32. Words 8 to 15 of a block, and the blocks of channels
that are not present, are unmapped.

====== ====== ====================================================
Offset Name   Counts
====== ====== ====================================================
0x00   RD     RD commands (MRR is not counted)
0x04   WR     WR and MWR commands
0x08   ACT    ACT commands
0x0C   PRE    PRE and PREA commands, one each (auto-precharge is not counted)
0x10   REF    REFAB and REFPB commands
0x14   TURN   Column commands whose direction differs from the previous one
0x18   OOS    Out-of-step detections
0x1C   MWR    MWR commands
====== ====== ====================================================

TURN compares each RD, WR or MWR with the previous column command of the
channel, so the first column command after reset is not counted. A clear does
not change the direction it compares with.

6.5 Timing-set windows
----------------------

Word w of set s is at 0x400 + 0x80*s + 4*w in the shadow copy (RW) and at
0x600 + 0x80*s + 4*w in the committed copy (RO). The fields are those of
section 5.1. Word 14 is mapped, reads as 0 and ignores writes. Every word
resets to 0, so a set must be written and committed before it is used.

7. AXI behavior
===============

7.1 Bursts and chunks
---------------------

Every port accepts the transfers listed below. An ID is 6 bits on every port.

======= ================== ====================================================
Burst   Length (beats)     Note
======= ================== ====================================================
INCR    1 to 256           Crossing a 4 KB boundary is not an error, and the
                           addresses simply keep incrementing
WRAP    2, 4, 8 or 16      Start address aligned to the transfer size
FIXED   1 to 16            Every beat uses the start address
======= ================== ====================================================

AxSIZE may be smaller than the port width (narrow transfers), and the start
address of INCR and FIXED may be unaligned. The beat addresses follow AXI4.
The first beat of an unaligned transfer uses the lanes of its size-aligned
container from the start address up, and every later beat uses the lanes of
its own aligned container. Data sits on its natural byte lanes (the byte at
address A uses lane A mod the port width in bytes).

The block splits each transaction into chunks in beat order. A chunk is the
32-byte aligned region that holds a beat, and consecutive beats in the same
region share one chunk. A new chunk starts whenever a beat falls in another
region than the beat before it. A WRAP burst can therefore visit one region
twice, as two chunks. A FIXED burst is one chunk. Its write beats are merged
in beat order into one write command, and every beat of a FIXED read returns
the data of one RD.

AxLOCK, AxCACHE, AxPROT and AxQOS are ignored. An exclusive access is served
as a normal access and answered OKAY, never EXOKAY.

7.2 Write data
--------------

W beats are accepted only for a transaction whose AW has been accepted, in AW
order, so ``wready`` stays low while no AW is waiting for data. The block
counts the beats from AWLEN and does not check WLAST. Each byte is written
exactly when its strobe is set and its lane lies in the beat container, and
every other byte of memory is left unchanged. A chunk whose 32 byte strobes
are all set is written with WR, and any other chunk is written with MWR. A
chunk with no strobe set is still issued, as an MWR that masks every byte.
The order of such an MWR against other accesses to its chunk is free.

7.3 Read data
-------------

Every read returns ARLEN+1 beats, with RLAST on the last one. RRESP is given
per beat. The R beats of one transaction are never interleaved with those of
another. Transactions with the same ID return in the order they were
accepted, and transactions with different IDs may return in any order. The
lanes of a narrow beat that lie outside its container carry no meaning.

7.4 Responses and errors
------------------------

A transaction with a protocol error gets SLVERR and touches no memory. The
protocol errors are:

- a WRAP burst with a length other than 2, 4, 8 or 16,
- a WRAP burst whose start address is not aligned to the transfer size,
- an AxSIZE larger than the port width,
- a FIXED burst longer than 16 beats,
- an AxBURST of 3 (reserved).

Such a read returns ARLEN+1 beats of SLVERR with data 0. Such a write accepts
all its beats and then gets BRESP SLVERR.

A chunk at or above the capacity of NUM_CH * 2^(ROW_BITS+15) bytes is a decode
error (section 9). A read returns DECERR with data 0 on every beat of such a
chunk, and the other beats of the transaction are served normally. A write
gets BRESP DECERR if any of its chunks had a decode error, and its other
chunks are still written. A protocol error takes precedence over a decode
error. A read chunk that is answered during out-of-step recovery returns
SLVERR with data 0 on its beats (section 4.4).

IRQ_STATUS.SLVERR and IRQ_STATUS.DECERR are set in the cycle after the
handshake of a B or R beat with that response (section 6.3).

7.5 Write response
------------------

The B response of a write is sent once every chunk of the transaction has
entered the pending pool of its channel. A chunk enters its pool when its
data is complete. A chunk with a decode error counts as entered when it is
split, and a write with a protocol error counts as entered when its last beat
has been accepted. B responses of one port are sent in AW acceptance order,
whatever their IDs.

The early response guarantees that any read or write accepted on any port
after the B handshake of a write is ordered after that write (section 8).

7.6 Flow control
----------------

``arready`` and ``awready`` are high while the port has a free read or write
transaction slot (section 1.2). Because a slot is freed when its response
enters the output stage, a port with ``rready`` or ``bready`` held low
accepts up to four reads and one write more than its slot counts. ``wready``
is low while the write buffer of the channel that the current chunk maps to
is full. Accepted requests are never dropped. Backpressure on ``rready`` or
``bready`` holds the response and, once the read buffers fill, the reads of
that port, but it never blocks another port.

7.7 Pending work
----------------

Each channel sees two terms from the port side, which its power-state manager
and refresh engine use to judge whether the channel is idle (sections 12.2
and 15). A chunk waits for its channel from the first cycle in which the
splitter of its port presents it with its channel until the cycle in which it
is inserted into the queue of that channel, both included. A write chunk is
presented before its data has arrived, so it waits while its W beats are
still coming. A read or write that has been accepted at a port but not yet
split belongs to no channel yet, and a chunk with a decode error or a
protocol error never waits. A read counts as accepted from the cycle after its
AR handshake.

The front end presents the first chunk of a read in the fifth cycle after its
AR handshake when the port holds no earlier read that is still being split.

Both terms are registered twice on their way from the ports to the channels,
once where they are formed and once next to the channels. In cycle t a
channel sees the state of cycle t-2, as listed below.

================= ============================================================
Term              Set in cycle t when, in cycle t-2
================= ============================================================
Port-side work    a chunk for the channel waited at any port, hazard tracker
                  or arbiter
Unsplit display   port 2 held a read that had been accepted and whose last
read              chunk the splitter had not yet presented
================= ============================================================

A chunk waits at least four cycles, so the port-side work term is set in the
cycle in which the chunk is inserted, and the queue holds the chunk from the
next cycle. A channel that watches the port-side work term and its own queue
therefore sees every chunk without a gap, from two cycles after the chunk
starts to wait until it leaves the queue, and need not watch the insertion
itself. The unsplit display read term covers the last chunk of the read until
the port-side work term of that chunk's channel takes over, with no gap
either. The switch drain of section 13.1 does not use these terms.

8. Ordering
===========

8.1 Accesses to one chunk
-------------------------

The block orders accesses at the granularity of a 32-byte chunk. Every read
of a chunk is one RD command, and every write of a chunk is one WR or MWR
command, so a chunk read is atomic with respect to chunk writes. All writes
to one chunk take effect in one order, the order of their write commands. A
write changes only the bytes whose strobes are set, so writes to different
bytes of one chunk never undo each other.

In the cases below, "accepted" means the AR or AW handshake, "B" means the B
handshake of a write and "last R" means the handshake of the last R beat of a
read. Two accesses are concurrent when neither response handshake came
before the other access was accepted. The cases cover every way in which two
requests can meet on one chunk.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two reads, any ports and IDs
     - No interaction. Reads of one port with one ID return in acceptance order.
   * - Two writes of one port, any IDs
     - They take effect in AW acceptance order, and their B responses follow the same order.
   * - Write W, then a read R accepted after the B of W, any ports
     - R sees W or a later write, for every byte that W wrote.
   * - Write W, then a write W2 accepted after the B of W, any ports
     - W2 takes effect after W.
   * - Read R, then a write W accepted after the last R of R, any ports
     - R does not see W.
   * - Read R and write W concurrent, any ports including one port
     - For each chunk, R returns either the value before W or the value after W, and every byte of that chunk comes from the same one. Chunks of one read may differ in which they return.
   * - Two writes of different ports, concurrent
     - Either order, chosen per chunk. Every read accepted after both B responses sees the same final value, that of the later-ordered write.
   * - Writes to different bytes of one chunk
     - Both take effect.
   * - Write chunk with no strobe set, against any other access to the chunk
     - Order free. Its MWR writes no byte (section 7.2).
   * - FIXED burst with several beats
     - The write beats are merged in beat order into one WR or MWR, so the
       bytes of a later beat win. Every beat of a read returns the data of one
       RD.

A read that is concurrent with several writes returns, per chunk, the value
after some prefix of that chunk's write order, consistent with the rules
above. A chunk with a decode error, and a transaction with a protocol error,
touch no memory. The data of a beat answered with SLVERR or DECERR carries no
ordering information.

8.2 Shared resources
--------------------

Requests also meet on resources that do not depend on the address. The
outcome in each case is listed below. Where the order is free, a test must
accept any order.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Resource and requesters
     - Outcome
   * - Address channels of one port
     - Requests are accepted in handshake order. Ports never wait for each
       other at acceptance.
   * - Hazard tracker and arbiter of a channel, chunks of several ports
     - Order between ports is free within the classes of section 10. Chunks
       of one port and one direction reach the queue in order.
   * - Queue entries, urgent reads against other traffic
     - URG_RSV entries are kept for urgent reads (section 10.3).
   * - Command slot, traffic against maintenance
     - Classes of section 11.2. Maintenance at its deadline goes first, and
       maintenance requesters are ordered refresh, calibration, power and
       sequencer.
   * - R channel of one port, several transactions
     - Same ID in acceptance order, different IDs in any order, never
       interleaved.
   * - B channel of one port, several writes
     - AW acceptance order.
   * - Write and read buffers
     - Private to one port and channel. No sharing between ports.
   * - Set-point switch against a PHY update or retraining request
     - The switch runs first and the request waits (section 13.4).
   * - Refresh against ZQ calibration and retraining
     - Calibration and retraining are placed after a refresh or in idle time.
       Before its deadline a ZQS waits while refresh has a request pending
       (section 16). At a deadline the fixed maintenance order applies.
   * - IRQ_STATUS, hardware event against a clearing write in one cycle
     - The bit stays set.
   * - Event counter, event against CNT_CTRL.CLEAR in one cycle
     - The counter reads 0 and the event is not counted.
   * - COMMIT against a running switch or initialization
     - The commit of the target or boot set is held (section 5.5).
   * - FSP_SWITCH against a running switch
     - The second request is refused.
   * - The two channels
     - Independent, except that a switch and initialization serve both
       together, the refresh tick is shared and all-bank refreshes are
       aligned where traffic allows.

8.3 Rules settled by the ordering models
----------------------------------------

The ordering protocol and the scheduler pipeline were model-checked at their
smallest colliding sizes (two ports and two chunk addresses for the messages,
two banks and two queue entries for the pipeline). The rules below were
settled there, and each one has a counterexample when it is removed.

.. list-table:: Rules settled by the ordering models
   :header-rows: 1

   * - Rule
     - Failure without it
   * - A hazard search ignores the pool entry that is cleared in the same
       cycle.
     - A read records a write that has just left the pool and waits for ever.
   * - A write response counts a chunk as entered in the cycle of its pool
       handshake.
     - A response could follow the departure of the write and the reuse of
       its buffer slot.
   * - The first scheduler stage derives each head command from the bank
       state with the command in the slot register applied, and skips the
       entry whose column command is in the slot register.
     - A second ACT reaches an open bank.
   * - Every maintenance command that changes bank state invalidates the
       heads of its banks when it is picked.
     - A column command reaches a bank that a maintenance PRE has closed.
   * - The legality used by the second stage includes the command in the
       slot register.
     - Two column commands go out one cycle apart.

The models leave out per-port order within one direction, decode errors,
queue admission limits, read and write batching, auto-precharge, refresh and
the urgency and starvation classes. These are covered by simulation only.

9. Address map
==============

Each chunk address is mapped to a channel, bank, row and column by the AMAP
registers. The map works on chunk addresses, so byte address bit k+5 is chunk
address bit k. The steps are:

1. The chunk address C is the AXI address of the chunk divided by 32 (27
   bits).
2. With NUM_CH = 2 the channel is C[CH_BIT], and that bit is removed from C to
   form the channel chunk address D (the bits above CH_BIT move down by one).
   With NUM_CH = 1 there is no channel bit and D = C.
3. The row is D[ROW_BASE +: ROW_BITS].
4. Bank bit i is D[BANKi_BIT] XOR the parity of (row AND XORi), for i = 0 to 3.
5. The column is formed from the six bits of D[ROW_BITS+9:0] that are neither
   row bits nor bank-bit sources, taken in ascending order (the lowest such
   bit is column bit 0).

The capacity of the block is NUM_CH * 2^(ROW_BITS+15) bytes. A chunk at or
above it is a decode error. Below it, D is less than 2^(ROW_BITS+10), so every
chunk maps to exactly one channel, bank, row and column and the map is one to
one.

Software must program a consistent map. ROW_BITS is 13 to 16, CH_BIT is at
most ROW_BITS+10, ROW_BASE+ROW_BITS is at most ROW_BITS+10, and the four bank
sources are distinct bits below ROW_BITS+10 outside the row field. Bank bits
2 and 3 select the bank group. Any other setting is not specified. The map
should only be changed while no traffic is pending.

With the reset values (CH_BIT 2, ROW_BASE 10, ROW_BITS 16, bank sources 6 to
9, no XOR) the channel changes every 128 bytes, D[5:0] is the column, D[9:6]
is the bank and D[25:10] is the row. For example, byte address 0x0000_1260 is
chunk 0x93. Its channel is bit 2, which is 0, and D is 0x4B, so the bank is 1,
the row is 0 and the column is 0x0B.

The map for mixed traffic is AMAP0 at its reset value and AMAP1 0x03020908
(bank sources 8, 9, 2 and 3). D[3:2] then selects the bank group, so
consecutive 128-byte blocks of one channel fall in different groups, D[9:8]
gives bank bits 0 and 1, and D[1:0] and D[7:4] form the column. In the example
above the bank is 8, the row is 0 and the column is 0x13. The reset map is
kept so that software written for it still finds its data.

10. QoS arbiter
===============

10.1 Arbitration order
----------------------

Each channel has its own arbiter. It sees the oldest read chunk and the oldest
write chunk of each port that map to the channel (the heads) and grants at
most one per cycle into the transaction queue of the channel. A head takes
part only when its ordering dependencies have cleared (section 8) and the
queue admits its kind (section 10.3). The arbiter grants from the first
non-empty class in the order below:

1. heads whose age has reached the AGE_LIMIT of their port,
2. urgent display reads (section 10.2),
3. heads of ports that hold at least one token,
4. every other head.

Within a class the heads are served round robin in the order port 0 read,
port 0 write, port 1 read, and so on to port 3 write, starting after the head
that was granted last in that class. The arbiter is work-conserving, so a
head that can be admitted is never left waiting while the queue takes
nothing. An aged head is granted within 8 cycles of reaching its limit while
the queue admits its kind.

10.2 Display urgency
--------------------

A read chunk of port 2 is urgent while ``axi2_urgency`` is at least
SCHED1.URG_LEVEL and is not 0. Urgency is a level and applies to every port 2
read chunk at the arbiter and in the queue while it lasts.

10.3 Queue admission
--------------------

The queue of a channel has 48 entries. TXQ_CFG.URG_RSV entries are kept for
urgent reads. A read that is not urgent is admitted only while more than
URG_RSV entries are free, and an urgent read is admitted while any entry is
free. A write is admitted only while more than URG_RSV entries are free and
fewer than TXQ_CFG.WR_CAP write entries are queued. A WR_CAP of 0 sets no cap,
and values above 48 act as 48.

While a queued write has passed its starvation limit (section 11.1), no read
is admitted, urgent reads included. A read admitted then would pass its own
limit after the write, and no RD issues from the time the write is the
oldest starved entry until it has issued (section 11.3), so the hold keeps
the free entries for writes. The
arbiter then grants writes only, and a port with read heads keeps its
credit (section 10.4).

10.4 Regulators
---------------

Each channel has one token bucket per port, shared by reads and writes. The
bucket counts in units of 1/256 chunk. It gains RATE units every cycle, and
every grant to the port takes 256 units, down to no less than 0. A port holds
a token while its bucket has at least 256 units. The buckets are empty after
reset. A RATE of 0 leaves a port in the last class, where it is still served
when the channel has spare capacity.

The limit of a bucket depends on whether its port has a head at the arbiter
of the channel in that cycle (a read or write head whose dependencies have
cleared, section 10.1). Without a head the bucket is limited to DEPTH * 256
units, so DEPTH is the largest burst that an idle port can save up. With a
head the bucket keeps filling up to 65,535 units, also while the head waits
because the queue does not admit it or because another head is granted. A
port that has work therefore loses no credit to a full queue or to the heads
of a higher class, and takes it back once it is admitted. In a cycle with a
grant in the cycle before, the gain and the limit are applied first and the
256 units of that grant are taken after them.

The regulators guarantee each port a share at each channel on its own. Take
a window of T cycles at one channel, and let D be the units that the bucket
of port p dropped at its DEPTH limit in the cycles of the window in which the
port had no head there. The channel then grants port p at least

    (RATE * T - D) / 256 - DEPTH

chunks in the window, as long as it inserts over the window what the heads
of the first three classes of section 10.1 ask for. A port with a head in
every cycle drops nothing, so its share is RATE * T / 256 - DEPTH chunks. A
bucket never passes credit to the other channel. What a port drops at one
channel while it has no head there, for example because its master has most
of its transactions waiting on the other channel, is not made up at either
channel.

The share over both channels is the sum of the two channel shares. The
chunks that a port moves at its AXI interface also depend on how many
transactions its master keeps outstanding against the latency of the queues,
which the regulators do not control.

10.5 Aging
----------

The age of a head counts the cycles since the chunk became the head of its
port and direction at the arbiter of its channel. A head whose age has
reached AGE_LIMIT is in the first class. An AGE_LIMIT of 0 disables aging for
the port. Aging is what keeps the audio island (port 3) from being starved
by the regulated traffic of the other ports.

11. Scheduler policy
====================

11.1 Bank heads
---------------

The scheduler of a channel chooses one head entry per bank and then picks one
command per cycle among the sixteen heads and the maintenance requests. The
head of a bank is chosen in this order:

1. the oldest entry of the bank that has passed its starvation limit
   (TXQ_CFG.STARVE cycles after it entered the queue),
2. the oldest urgent display read,
3. the oldest row hit of the current direction whose dependencies have
   cleared,
4. the oldest entry of the current direction,
5. the oldest entry.

An entry that an entry of the current direction depends on counts as the
current direction. A starved or urgent entry that is blocked by a dependency
passes its override to the entry it depends on. The next command of a head is
its column command when its row is open, PRE when another row is open and ACT
when the bank is closed. A column command is eligible only when every older
conflicting entry to the same chunk (read after write, write after read and
write after write) has issued its column command.

The heads may be chosen from queue state that is up to two cycles old, which
delays a policy decision and never makes a command illegal. A head whose
command has issued is invalidated at once and is refilled only from state
that includes that command, so no command is issued twice. Any command that
changes the row state of a bank (ACT, PRE, PREA, an auto-precharge, or a
refresh mask) invalidates the heads of the affected banks at once.

11.2 Command classes
--------------------

The scheduler picks from the first non-empty class below, and within a class
the command of the oldest head. Maintenance requests are ordered refresh,
calibration, power and sequencer.

1. Maintenance commands at their deadline.
2. Commands of heads past their starvation limit.
3. Column commands of urgent display reads.
4. Column commands of the current direction.
5. Maintenance commands that are not at their deadline.
6. ACT and PRE of heads of the current direction.
7. ACT and PRE of heads of the other direction.

Maintenance that is not at its deadline ranks above ACT and PRE so that an MR4
read or a pulled-in refresh is not held off indefinitely by a stream of row
misses, which have no deadline of their own.

A traffic PRE is not issued to a row while an eligible row hit of the current
direction is queued for it. Hits of the other direction and hits blocked by a
dependency do not keep a row open. The PRE of a head past its starvation limit
or of an urgent display read head is not held by row hits, because such a head
is the only head of its bank.

In the bank-group organization (CTRL.BANK16 at 0) two further rules order
the commands inside classes 4 and 6, because two column commands in a row to
one group are spaced by tCCD_L rather than tCCD_S. In class 4 a column command
to a group other than that of the last column command issued on the channel
is picked before one to that group. In class 6 an ACT or PRE to a group in
which no head holds a column command of the current direction is picked
before the others. A head counts as holding a column command from the cycle
after its ACT issued. Age decides within each part. Classes 2 and 3 are not
split, so a starved head or an urgent display read can still follow a column
command to its own group. With CTRL.BANK16 at 1 neither rule applies.

11.3 Read and write batching
----------------------------

The scheduler runs in read or write direction and starts in read direction
after reset. The batch length counts the column commands issued in the
current direction since it began.

The oldest starved entry of the channel is, among the entries past their
starvation limit (section 11.1) and the entries that hold that override
through a dependency, the one that entered the queue first, over all banks.
While it is a read, the direction is read and no WR or MWR is issued on the
channel. While it is a write, the direction is write and no RD is issued,
urgent reads included. Either hold lasts until that entry has issued its
column command, and the next oldest starved entry, if there is one, then
takes over. The hold ends a batch of the other direction at once, whatever
its length, and no other condition below ends the batch of its direction.

A read batch ends, and the direction turns to write, when the oldest
starved entry is not a read and one of the following holds:

- the queue holds at least SCHED0.WR_HI write entries and the batch length
  has reached BATCH_MIN,
- the batch length has reached both BATCH_MAX (if it is not 0) and
  BATCH_MIN, and a write is eligible,
- no read is eligible and a write is,
- the oldest starved entry is a write.

A write batch ends, and the direction turns to read, when the oldest
starved entry is not a write and one of the following holds:

- the queue holds at most SCHED0.WR_LO write entries and the batch length
  has reached BATCH_MIN,
- the batch length has reached both BATCH_MAX (if it is not 0) and
  BATCH_MIN,
- no write is eligible,
- an urgent display read waits,
- the oldest starved entry is a read.

The hold cannot deadlock. Of a read and a write past their limits, only the
older one holds the other back. An entry depends only on entries that
entered the queue before it (section 8.1), and with one insertion per cycle
and one TXQ_CFG.STARVE for all entries, entries pass their limits in the
order in which they entered (a change of STARVE can reorder them once). The
oldest starved entry therefore waits on no dependency and on no older
starved entry. It is the head of its bank (item 1 of section 11.1), it masks
the other column commands of its bank so that its PRE can go out (section
11.5), and only the other direction is barred, so it issues. A younger
starved entry of the other direction waits for it and then, once no older
starved entry is left, holds the direction itself. An urgent display read
turns a write batch only while no write is the oldest starved entry, so
urgency never turns the direction away from the oldest starved entry. A
starved write keeps reads out of the queue (section 10.3) but not the older
reads already in it, which passed their limits first and are served first.

The scheduler finds the oldest starved entry among its bank heads, one
register stage after them, so from queue state up to three cycles old. A
head that a row change invalidates keeps the entry it named through its
refill, so a maintenance command that closes the bank of the oldest starved
entry does not let the other direction in. A hold can therefore start up to
four cycles after an entry passes its limit and end up to four cycles after
its column command. That delays a policy decision and never makes a
command illegal.

11.4 Page policy
----------------

SCHED1.PAGE decides when a column command carries auto-precharge. The
adaptive policy keeps a row open while a queued entry hits it and closes it
with the last column command otherwise, so a row miss costs no PRE slot on the
command bus. It is the reset value and the policy for mixed traffic. The open
policy suits a single sequential stream.

===== ========= ===============================================================
PAGE  Policy    Auto-precharge is set when
===== ========= ===============================================================
0     open      never
1     closed    always
2     adaptive  no other queued entry hits the same row
3     open      never
===== ========= ===============================================================

Queue state may be up to three cycles old here, so an entry that joins the
queue within three cycles of the column command does not keep the row open.
The choice is therefore not predicted cycle by cycle, and tests check only its
effect on performance.

11.5 Masks and holds
--------------------

The masks below keep rows from being held open against a deadline. Only the
oldest entry past its starvation limit in a bank masks the other column
commands to that bank, so that its PRE can go out. A maintenance request at
its deadline masks the column commands and ACTs to its target banks, and its
PRE or PREA ignores the row-hit rule. A set-point switch, an update window
and a retraining stop all traffic commands of the channel while maintenance
commands still issue.

11.6 Service bound
------------------

An entry whose command is held only by the policy above issues its column
command within the bound T below, counted from the cycle it entered the queue.
The bound holds while TXQ_CFG.STARVE and SCHED0.BATCH_MAX are not 0, after
initialization and outside out-of-step recovery. It is built from the row
cycle U, the longest time from the moment a starved entry becomes the oldest
starved entry of its bank to its column command.

::

    U = BATCH_MAX * max(tCCD_L, CACOL) + max(tWTR_L, tRTW)
        + tRAS + max(tRTP, tWTP) + tRPpb + tRCD

    T = TXQ_CFG.STARVE + (1 + k + w) * U + W + 64

For an entry queued across a write of STARVE, T uses the larger of the old
and the new value. The terms k, w and W are defined as follows.

- k is the number of entries that entered the queue before the entry and
  were still queued in the cycle the entry reached STARVE, counting those of
  the same bank and, on the other banks, those of the other direction
  (writes for a read, reads for a write). Entries of the same bank pass
  their starvation limits first and are served first (section 11.1), and
  each one that is on another row costs at most one row cycle. An older
  entry of the other direction on another bank can hold the direction
  against the entry (section 11.3), but only while it is the oldest starved
  entry of the channel, which is served within one row cycle. The entry
  keeps its own row open meanwhile (section 11.5), so each such entry also
  costs at most one row cycle.
- w is the number of maintenance windows that overlap the wait, and W is the
  sum of their lengths in cycles. A maintenance window is a run of cycles in
  which traffic is held for maintenance, and each window costs one row cycle
  to reopen the row afterwards.

A cycle belongs to a maintenance window while the scheduler holds traffic
(a set-point switch, PHY update, retraining or power-state transition), while
a maintenance request is at its deadline, while the channel is in power-down
or self-refresh, or while a maintenance command or the device time after it
runs. The device times are listed below.

============================  ==============================================
Maintenance command           Time after the command counted in the window
============================  ==============================================
PREA                          tRPab
PRE (refresh)                 tRPpb
REFab                         tRFCab
REFpb                         tRFCpb
MRW                           max(tMRW, tMRD)
MRR                           tMRD
PDX                           tXP
SRX                           tXSR
ZQS, ZQL                      tZQLAT
PDE, SRE                      1
============================  ==============================================

U is unchanged by the hold of section 11.3. It bounds the wait of an entry
that is the oldest starved entry of its bank while no older starved entry of
the other direction holds the direction, and each such hold is counted in k
above. From the cycle the entry is the oldest starved entry of the channel,
column commands of the other direction go out for at most four more cycles
(section 11.3), so the turnaround max(tWTR_L, tRTW) is paid once, counted from
the last of them, and the cycles before the hold starts are inside the
constant 64 of T. The term BATCH_MAX * max(tCCD_L, CACOL) covered a batch of
the other direction that a starved read did not end before the hold existed.
Such a batch now ends at once, and the term is kept as a margin for the column
commands of the entry's own direction that go out on other banks while the
entry waits for its row, which the hold does not stop. Without the hold, a
write that turned the direction back, or that passed its own limit, restarted
tWTR_L for a starved row-hit read with every WR, and the read waited for the
whole write train, which no value of U covers.

The length of each window is limited by its own rules: refreshes by the
postponement limit of section 12.2 and the headroom of section 12.4, the
switch, retraining and PHY update windows by MAINT_WIN, and power states by
section 15. With k = 0 and no window, T is the bound of one starved entry.
Tests of starvation and of cross-port write-then-read ordering use this
bound.

Under all-bank refresh every refresh interval of the wait adds one window and
one row cycle to T. Where a refresh window plus U is longer than the refresh
interval, T grows faster than the wait and sets no limit. Queued reads then
have the progress bound G of section 12.8, which holds inside its progress
row.

12. Refresh
===========

12.1 Intervals
--------------

The refresh engine of each channel runs while CTRL.REF_EN is 1 and
STATUS.INIT_DONE is 1. It counts time in ticks. Both channels share one
tick, which also paces the MR4 polling of section 12.5 and runs from reset
whatever REF_EN holds. Every cycle adds 1/TICK of a tick to a running sum,
with TICK of the active set (0 acts as 1), and a tick is counted in the cycle
after the one whose addition brings the sum to the next whole number. The
elapsed fraction of a tick is kept when TICK changes. During a switch the
cycles from the first one in which the controller has registered
``clkm_ack`` high (section 4.5) until the swap add 1/TICK of the target set,
because the clock runs at the target period from the rise of ``clkm_ack``
(section 4.6).

The sum is held with 32 fraction bits, and within one set it counts whole
ticks exactly, one every TICK cycles. At each change of TICK the part below
the last fraction bit is rounded up, so a tick never comes later than the
rule above places it, and it comes earlier by less than 2^-32 of a tick for
every switch. After a load of the active copy by initialization, the sum
stops for up to 10 cycles while the reciprocal of the new TICK is derived.
Because the tick runs from reset, a refresh can fall due up to one tick
earlier than a count of whole ticks from the start of refresh places it,
which a device allows because a refresh may always be issued early. A
refresh engine started within those 10 cycles can see its first due up to
10 cycles later.

When TICK is programmed as section 5.1 requires, the ticks follow time
across switches as well. The clock takes its new period in the first cycle
in which the controller has registered ``clkm_ack`` high (section 4.6), and
from that cycle on every cycle adds 1/TICK of the target, so each cycle adds
its own length in ticks. The tick therefore departs from time only by the
rounding at each change of TICK and by the stop after a load by
initialization, both given above.

With CTRL.REF_PB at 0 the engine issues REFAB, and one refresh falls due every
floor(REFIAB * E / 4) ticks. With REF_PB at 1 it issues REFPB, and one falls
due every floor(REFIPB * E / 4) ticks. E is the REF_RATE multiplier of the
current refresh-rate code (section 12.5). It is 4 while REF1.MR4_EN is 0 and
before the first valid MR4 result. A swap sets the length of every interval
that starts at a due after it, and the running interval keeps its length. A
new code sets the length of every interval that starts at a due whose tick is
counted five or more cycles after the cycle in which beat 0 of its MR4 result
is on ``phy_rd_valid``. The five cycles are the input register and the beat 1
capture of the read path (section 4.3), the result register, and the code and
interval registers of the engine.

12.2 Postponement and pull-in
-----------------------------

The debt of a channel is the number of refreshes that have fallen due minus
the number issued. Under traffic a refresh that has fallen due is postponed
while the debt is at most REF0.POSTPONE, unless in all-bank mode it joins a
refresh of the other channel (section 12.7). A refresh that has fallen due
and has not reached its deadline is requested only while every bank it
refreshes is closed or no traffic waits for those banks, and its PRE or PREA
then follows the row-hit rule. In per-bank mode no traffic waits while the
pair that the refresh would take (section 12.3) has no queued work. In
all-bank mode no traffic waits while the queue of the channel is empty, no
chunk waits for the channel and the PHY interface has no command or data in
flight, as the engine registers it for pull-in (below) but without the
REF0.IDLE wait. In every other case the channel is under traffic. A channel
between two queue entries, with a chunk still waiting at a port or read data
still returning, therefore keeps postponing.

When the debt reaches POSTPONE, or when banks are forced by age, the refresh
request reaches its deadline. The age of a pair counts the dues since its last
refresh. In per-bank mode a pair is forced once its age, plus the number of
pairs still owed in the round that are at least as old (itself included),
reaches 8 x (POSTPONE+1). It is forced one due earlier while the next due
forces a refresh through the debt. In all-bank mode the banks are forced once
their age reaches POSTPONE. A pair of age 0 is forced one due later. Column
commands and ACTs to the banks of the request are then masked, its PRE or PREA
ignores the row-hit rule, and the refresh goes out as soon as its banks are
closed and the timing rules allow (an aligned all-bank refresh one cycle
later, section 12.7). The engine compares the debt with its limits in the
cycle in which the debt changes, so the request that reaches its deadline
through the debt is presented three cycles after the tick at which the refresh
fell due.

The debt never exceeds POSTPONE, or 1 while POSTPONE is 0, because a refresh
is owed from its due tick until it goes out. A refresh never takes the debt
below -REF0.PULLIN, except a refresh of banks that have reached their
deadline of section 12.6, in either mode. Such a refresh is forced by the age
of its banks, or paid before a window that the banks would not outlast
(section 12.4). In per-bank mode it is needed because pull-in does not bound
the time since one pair was last refreshed. In all-bank mode a
refresh forced by age follows at least one due since the previous REFAB, so
it never takes the debt below the value that the previous REFAB left, and the
exception does not arise. The engine counts the age of the banks in the dues
that raise the debt, so a change of refresh rate moves both together.

For pull-in the engine counts its channel as idle while the queue of the
channel is empty, no chunk waits for the channel (section 15) and the PHY
interface has no command or data in flight. A PREA, PDE, PDX, SRE or SRX of
the power-state manager in the slot does not end this state, and the state
of the cycle before is kept for that cycle. A channel that leaves power-down
for a pull-in therefore still has the pull-in requested after its PDX. The
engine registers this state before it uses it. Refreshes are pulled in ahead
of time while the channel has been idle for more than REF0.IDLE cycles as
seen by the engine and the debt is above -REF0.PULLIN. A pull-in stops when traffic arrives. No refresh
is pulled in on idle time (unforced and with the debt at 0 or below) in a
slot later than four cycles after the first cycle in which a chunk waits for
the channel or a request is in its queue. The four cycles are the register
of the engine, the request register, and up to two cycles in which the
pending term of the ports is registered before it reaches the channel. In
all-bank mode the two channels issue their REFAB commands together (section
12.7).

REF0.PULLIN may be written while CTRL.REF_EN is 1. The engine takes the new
limit only in a cycle in which it has no refresh request, no refresh command
in the slot and no forced PREA waiting for its REFAB. In the cycle in which it
takes a changed limit it starts no request, except one that reaches its
deadline through the debt or the age of its banks, so any other request
starts one cycle later. A refresh that was
already requested still follows the old limit, so after a write at most that
one refresh takes the debt below the new -PULLIN (apart from a refresh at the
deadline of section 12.6). While the debt is at or below the new -PULLIN, no
refresh is pulled in and no refresh of the other channel is joined, and the
debt comes back inside the limit with the following dues. A raised limit is
taken at the same point.

12.3 Per-bank refresh
---------------------

In per-bank mode the bank field of a REFPB is 0 to 7, and the command
refreshes that bank and the bank 8 above it. Each round refreshes every pair
once. A round may finish early through pull-in. A refresh that has not reached
its deadline takes, among the pairs not yet refreshed in the round, a pair
that has no queued work whenever there is one. A refresh forced by the age of
its banks (section 12.2) takes the pair of the round that was refreshed
longest ago. The choice is made from the queue as it was three cycles before
the grant of the REFPB, or of the first PRE of the refresh, and from the round
as it is after every REFPB granted up to two cycles before that grant. A
refresh whose first command follows a REFPB of the engine by two cycles
counts the pair of that REFPB as refreshed as well. A refresh forced by
age is not forced in the four cycles after a REFPB of another pair,
because the ages include a REFPB only four cycles after its grant.

The pair of a refresh is kept from the grant of its first PRE until its REFPB
goes out, for as long as the engine requests the refresh. A refresh whose
request is withdrawn before its REFPB, such as a pull-in stopped by traffic,
chooses its pair again when it is next requested. A refresh that reaches its
deadline while the engine requests a PRE or REFPB takes the pair of that
command, because the command can be granted in the same cycle and the mask of
the deadline must cover its banks. From its first request at the deadline
until its REFPB goes out, the pair of a refresh does not change.

12.4 Headroom before a window
-----------------------------

Before a set-point switch, a retraining window or a PHY update window, the
engine issues refreshes until the debt plus the requested length is at most
POSTPONE, or the debt has reached -PULLIN. Usually that needs no refresh.
The requested length is one refresh more than the MAINT_WIN field of the
window (SWITCH_WIN, TRAIN_WIN or UPD_WIN, in refreshes of the current mode),
or 255 for a field of 255, because a refresh can fall due between the
headroom and the opening of the window. Before self-refresh entry the
power-state manager asks for POSTPONE+1 (section 12.6).

A pair, or in all-bank mode every bank, whose age in dues plus the requested
length would reach its deadline of section 12.2 is refreshed before the
window as well. Outside the programming condition of section 12.8 a request
pays at most 16 refreshes and the engine then shows the headroom as
restored, so every request ends.

The headroom must still hold in the cycle in which the window opens. The
window of a switch opens with its PREA, an update window with
``phy_upd_ack``, a retraining window with ``phy_train_start``, and
self-refresh entry with its PREA or SRE. A requester opens its window only in
a cycle in which the engine shows the headroom as restored, and a refresh
that falls due in that cycle counts as owed before the window. While the
engine shows the headroom as restored it makes no refresh request, and no
refresh of its channel goes out from the cycle after the first such cycle
until the window ends, unless the engine withdraws the showing before the
window opens (below). A switch opens the windows of both channels together.
The sequencer presents the PREA of a switch on a channel only in a cycle in
which the engines of both channels show their headroom as restored (section
13.1), so that no channel is still paying headroom, at one REFPB per
tpbR2pbR, after the other has begun its blackout. The requester
can wait between the two, for data in flight, for PREA and tRPab, or before a
retraining for tRFCpb or tRFCab of the last refresh, which in per-bank mode
at a high refresh rate can be longer than one refresh interval. If a due takes
the headroom away in that wait, or brings a refresh to its deadline (section
12.2), the engine withdraws it, issues refreshes again, and for every
withdrawal asks one refresh more until the request ends. A window therefore
opens with the debt below the deadline level and at most POSTPONE minus the
requested length, unless the debt has reached -PULLIN, and a window that
lasts no longer than its programmed length never takes the debt past
POSTPONE.

Headroom refreshes are requested at their deadline, so that traffic commands
cannot delay them, and they choose their pairs as a refresh that has not
reached its deadline does (section 12.3), which refreshes pairs without queued
work first. A headroom refresh that is paid only because banks would reach
their deadline inside the window, with the debt already low enough for the
window or at -PULLIN, takes the pair of the round that was refreshed longest
ago.

No refresh is issued during the window, and the debt that builds up in it is
paid afterwards under the normal rules. A window that lasts longer than its
programmed length may cause a deadline to be missed.

12.5 Temperature polling
------------------------

While REF1.MR4_EN is 1, the engine reads mode register 4 with MRR every
REF1.MR4_PERIOD ticks. The refresh-rate code is OP[2:0] of the result. It is
stored in TEMP_STATUS and selects the multiplier of REF_RATE. A code at or
above REF1.TEMP_CODE sets IRQ_STATUS.TEMP_CHn. A result that is discarded by
out-of-step recovery is ignored and the code is kept. A due MR4 read that has
not issued when the next falls due is merged with it.

12.6 Self-refresh and deadlines
-------------------------------

Before SRE the engine brings the debt down to 0 or below. The device refreshes
itself in self-refresh, so no refresh falls due between SRE and SRX, and at
SRX the debt restarts at 0 with every bank counted as refreshed.

The device model checks the two rules below. It counts refresh time from the
clock edges and places the dues by section 12.1 from the tick phase of the
last initialization and the engine's start. Where the ports leave that phase
or start open, it keeps every placement the specification allows and reports
a limit only when every placement breaks it. Bank ages are measured in time
with one tick of tolerance, and the longer of the old and new intervals is
used while a new code settles.

- The debt never exceeds POSTPONE, or 1 while POSTPONE is 0 (section 12.2).
- No bank goes longer than (POSTPONE+1) refresh intervals without a refresh.
  The interval is floor(REFIAB * E / 4) ticks in all-bank mode and 8 *
  floor(REFIPB * E / 4) ticks in per-bank mode. Self-refresh counts as
  refresh, and the check starts at the first cycle with CTRL.REF_EN and
  STATUS.INIT_DONE both 1, with every bank counted as refreshed then.

12.7 Aligned all-bank refresh
-----------------------------

With CTRL.REF_PB at 0 and both channels present, the REFAB commands of the
two channels go out in the same cycle, so that a stream spread over both
channels sees one refresh blackout instead of two. Because both engines count
the same tick, their refreshes fall due in the same cycle.

A channel can join a refresh while its engine runs (CTRL.REF_EN and
STATUS.INIT_DONE at 1, outside self-refresh), it is not inside a
maintenance window (after its headroom refreshes of section 12.4 and until
the window ends), its debt is above -REF0.PULLIN, and at least one of these
holds: its debt is positive, its channel is idle as for a pull-in (section
12.2), or the refresh of the other channel has reached its deadline. A
channel under traffic therefore never joins a pull-in of the other channel.
After a REFAB that a channel issued without the other channel, and after its
SRX, the channel cannot join a refresh that has reached its deadline until a
REFAB of its own would meet the timing rules again (tRFCab or tXSR later), so
that a refresh at its deadline never waits for those times. It can join any
other refresh of the other channel, which then waits for it. Without this,
two idle channels whose pull-ins once went out apart would keep taking turns
and never pair again.

A channel is ready while it has a REFAB to issue, the other channel could
join in the previous cycle, every bank of its channel is closed, it is
outside power-down and self-refresh, no calibration, power-state or switch
command of its channel is waiting to go out, and a REFAB presented in that
cycle would meet the timing rules, so that it could go out in the next cycle.
A channel whose power-state manager waits for the refreshes that bring the
debt down before SRE (section 12.6) is outside both states and can be ready.
Those refreshes are at their deadline, so the other channel joins them
whenever it can and holds its own traffic until they go out (below).

When one engine has a refresh to issue, for any reason of sections 12.2 to
12.6, and that refresh has reached its deadline or is ready, the other engine
joins it if it can. It joins as a pull-in when its own debt is not positive. The joining
refresh is treated as at its deadline (section 12.2), so its PREA ignores
the row-hit rule. A refresh that the other channel has only requested, not
yet ready or at its deadline, is joined as an ordinary request under the
row-hit rule, so that two channels under traffic can both postpone. A
channel under traffic with a positive debt therefore ends its postponement
at the first refresh of the other channel that is ready or at its deadline.
Below its deadline the other channel requests a refresh only while its banks
are closed or no traffic waits for them (section 12.2). Once the PREA of a
joining refresh is requested, the refresh stays at its
deadline until its REFAB goes out, even if the other channel is no longer
ready. A joining channel in power-down leaves it, and each
channel then closes its banks. A refresh that another channel postpones
under traffic therefore does not keep an idle channel awake. An idle channel
that leaves power-down for its own refresh waits only until the other
channel has closed its banks.

Each channel sees these terms of the other channel (its request, whether
that request has reached its deadline, whether it can join and whether it is
ready) one cycle late, through registers between the channels, and uses its
own ready term of the previous cycle as well. The two REFAB commands
therefore go out together one cycle after the first cycle in which both could
have gone out: if both channels are ready in cycle n, both REFAB commands go
out in cycle n+2. Once a paired REFAB is ready, its channel keeps it requested until it goes
out or one of the two channels can no longer join, even when the request
of the other channel was the only reason for it. From the first cycle in
which a channel with a paired REFAB has every bank closed, or its refresh
has reached its deadline, until the REFAB goes out, ACTs and column
commands to every bank of that channel are held. A REFAB that goes out together is treated as a refresh at its deadline
in that cycle.

A channel issues REFAB alone only while the other channel could not join in
the previous cycle. The rule is checked by an assertion in the top-level
testbench, which fails on any REFAB of one channel without a REFAB of the
other in the same cycle while both could join one cycle earlier. Because a
channel is not ready while another of its maintenance commands waits, such a
command delays the REFAB commands of both channels and never separates them.
A calibration command delays them only while no refresh of the pair has
reached its deadline. At a deadline the calibration command waits for the
REFAB.

12.8 Programming condition
--------------------------

Every deadline of section 12.6 can be met only if the refresh programming
leaves the engine room to keep up at the highest refresh rate it can be
asked for. The condition below is given in programmed values of the active
set and of the refresh registers, in cycles of the controller clock. L is the
shortest refresh interval in cycles.

::

    L = max(floor(REFI * Emin / 4), 1) * max(TICK, 1)

REFI is REFIAB with CTRL.REF_PB at 0 and REFIPB with REF_PB at 1. Emin is the
smallest multiplier the engine can use, which is 4 while REF1.MR4_EN is 0,
and otherwise the smallest of 4 and the eight REF_RATE entries, with an
entry of 0 counted as 1. In the rows below a TICK of 0 is counted as 1.

The rows bound the waits that a refresh at its deadline can meet before its
REFAB or REFPB meets the rules of section 5.3. They use the terms below.

::

    M   = max(tRAS, tRTP, tWTP, tRDA_ACT, tWRA_ACT, tZQLAT, tMRD)
    Cab = M + tPPD + max(tRPab, tRPpb)
    Cpb = M + 3 * tPPD + max(tRPab, tRPpb) + Z
    Hab = max(Cab, tCKE + tXP)
    Hpb = max(Cpb, tCKE + tXP)

Z is max(tFAW, tRRD) with CTRL.REFPB_FAW at 1, and 0 otherwise. Cab and Cpb
are the close-outs of all banks and of a pair, and Hab and Hpb the longest
wait of a refresh after the last command that was granted before its
deadline request. The terms count tZQLAT, tMRD, tCKE, tXP and tXSR whatever
CTRL.ZQ_EN, REF1.MR4_EN and the power-state enables hold.

The table below gives the rows. The programming is inside the condition when
every row of the current mode holds.

=========== ====================================================================
Mode        Row
=========== ====================================================================
All-bank    L >= max(tRFCab, Hab) + Hab + 32
All-bank    2 * L >= tXSR + TICK + Hab + 32
Per-bank    L >= max(tpbR2pbR, Hpb) + 24
Per-bank    2 * L >= tXSR + TICK + 24
Per-bank    8 * L >= tRFCpb
Both        W <= POSTPONE + PULLIN
All-bank    W <= POSTPONE
Per-bank    W + 9 <= 8 * (POSTPONE + 1)
=========== ====================================================================

W stands for each of MAINT_WIN.SWITCH_WIN + 1, MAINT_WIN.TRAIN_WIN + 1 and
MAINT_WIN.UPD_WIN + 1, the lengths requested before the windows (section
12.4), and every window row must hold for all three. The first window row
follows because headroom is paid at most down to -PULLIN. The other two keep
the window inside the age deadline of the banks. A window opens at most one
interval after the last refresh of a bank, so in all-bank mode the window and
the REFAB after it fit in POSTPONE+1 intervals. In per-bank mode every pair
may have been refreshed just before the window, and the eight REFPB commands
after it take up to eight intervals, one each by the per-bank rows. With one
interval more for the due at which the window opens, a headroom request also
ends once every pair has been refreshed. With POSTPONE at 0 no window fits
in per-bank mode.

A refresh reaches its deadline at a due (section 12.2), and its REFAB or
REFPB must go out before the next due. The engine presents the deadline
request 2 cycles after the due when the debt forces it and 5 cycles after it
when the age of the banks does. An MR4 read of the engine in the slot at
that time delays the request by 5 cycles more, because the engine makes no
request in the 4 cycles after a command of its own, and in per-bank mode a
force by age waits up to 4 cycles after a REFPB of another pair (section
12.3). Until the request is presented, traffic, ZQ calibration and
power-down entry can still be granted. Afterwards the only commands that go
out before the refresh and hold it are traffic PRE commands to other banks,
the engine's own PRE or PREA, a PDX and, in per-bank mode, ACTs to other
pairs. The terms cover the waits after the last command granted before the
request:

- M covers the spacing to a PRE or PREA after an ACT (tRAS), an RD (tRTP), a
  write (tWTP) and a column command with auto-precharge (tRDA_ACT, tWRA_ACT),
  which hold a PREA even though their own bank is closed. It also covers a
  ZQL (tZQLAT) or an MRR (tMRD) granted just before the request, which holds
  the PRE, the PREA and the refresh alike.
- tPPD covers a traffic PRE to a bank outside the refresh. It is not masked
  and can take the last cycle before the engine's PRE or PREA becomes legal.
- max(tRPab, tRPpb) covers the PREA or PRE before the refresh, whether the
  engine or traffic closed the last bank.
- In per-bank mode the engine can need a PRE for each bank of the pair. The
  second follows the first by at least tPPD, and a traffic PRE can hold each
  of them, which gives 3 * tPPD. With CTRL.REFPB_FAW at 1 the REFPB also
  waits for tFAW and tRRD after the ACTs that traffic keeps issuing to other
  pairs, which Z covers.
- tCKE + tXP covers a channel that entered power-down just before the
  request. Its PDX follows the PDE by tCKE and the refresh follows the PDX by
  tXP. Every bank is closed in power-down, so this wait never adds to a
  close-out.

In all-bank mode the REFAB before a refresh at its deadline went out no later
than the due, so tRFCab of that REFAB ends at most tRFCab after the due and
overlaps the close-out. An aligned REFAB (section 12.7) also waits for the
other channel. A channel that cannot join when the refresh reaches its
deadline, because it is in a window or within tRFCab of a REFAB it issued
alone or tXSR of its SRX, can become able to join while this channel still
waits. This channel then holds its REFAB until the other channel has closed
its own banks, which takes up to Hab more. The first all-bank row therefore
adds Hab to max(tRFCab, Hab). Its constant 32 covers the cycles from the due
to the presentation of the request (up to 10 with an MR4 read in the slot),
the same cycles of the joining channel, the registered join and ready terms
of section 12.7, and the engine's own cycles between a PREA, a PDX or a ZQL
and the REFAB.

At SRX the debt and the ages restart (section 12.6), and the first due comes
at least one interval less one tick after the SRX. A refresh forced at that
due waits for tXSR, in all-bank mode also for the close-out of the other
channel, and must go out before the next due. This gives the second row of
each mode.

In per-bank mode a refresh at its deadline masks the column commands and
ACTs of its pair only, so its REFPB waits up to Hpb after the last command
granted before the request, and tpbR2pbR after the REFPB before it. Both
waits are already running when the request is presented and overlap, so a
forced REFPB goes out within max(tpbR2pbR, Hpb) after its request and the
engine's own cycles. The constant 24 covers a request presented up to 12
cycles after its due, the engine's two cycles between its PRE commands and
the cycles of the grant.

A refresh at its deadline keeps its pair until its REFPB goes out (section
12.3), so a pair that reaches its age deadline in that time waits for that
REFPB and then for its own. A force by age that left one interval for each
pair still owed would not cover that wait at the per-bank rows. With
one-cycle ticks close to the first per-bank row, a refresh forced through the
debt at the same due, whose pair had just been opened, goes out up to about
Hpb after its request, and the waiting pair can then miss its deadline. While
the next due forces a refresh through the debt, the engine therefore counts
that refresh as owed as well and forces by age one interval earlier. The two
REFPB commands then have two intervals. Each waits at most
max(tpbR2pbR, Hpb) and the engine's own cycles, the first after its request
and the second after the first, because the mask of the second pair starts
only with its own request. Each interval is at least 24 cycles longer than
that wait, so the constant covers both refreshes, as it does a single forced
refresh.

At the top set point of the testbench (tRAS 26, tRTP 5, tWTP 28, tRDA_ACT 16,
tWRA_ACT 39, tZQLAT 18, tMRD 9, tPPD 2, tRPab 13, tRPpb 11, tCKE 5, tXP 5,
tRFCab 168, tXSR 173, tpbR2pbR 54, TICK 30) M = 39, Hab = 54 and Hpb = 58.
The all-bank rows then give L >= 254 cycles and the per-bank rows
L >= 114 cycles.

Inside the condition the controller meets every deadline of section 12.6 for
windows no longer than their programmed lengths. Outside it, a deadline can be
missed, and the controller does the following:

- STATUS.REF_UNMET of the channel is 1 while CTRL.REF_EN is 1 and the
  programming is outside the condition, and 0 otherwise.
- IRQ_STATUS.REF_UNMET_CHc is set when STATUS.REF_UNMET of channel c rises.
- The engine keeps to every other rule of this section and issues refreshes
  at the best rate they allow. The debt can then rise above POSTPONE.

The engine evaluates the condition once every 14 cycles, so STATUS.REF_UNMET
follows a change of the programmed values or of the active set within 30
cycles. The active copy is all 0 until initialization loads it (section 5.5),
so with REF_EN set before INIT_START both STATUS.REF_UNMET and
STATUS.PROG_UNMET read 1, and their interrupts are set, until the boot set is
loaded. After REF_UNMET falls, the debt left from outside the condition is
paid under the normal rules, and the limits of section 12.6 hold again from
the first cycle in which the debt is below POSTPONE.

The rows above guarantee deadlines and say nothing of traffic. Close to them
a forced refresh can close a row before its column command, and queued reads
can then wait without bound while every deadline is met. The progress
condition below adds that guarantee. Its rows use the terms below, in the
same programmed values, with BATCH_MIN and BATCH_MAX taken from SCHED0 and a
CA occupancy field of 0 counted as 1.

::

    X     = max(tCCD_L, tWTR_L, tRTW, RWIN + 1, 2, CACOL)
    tRCD' = max(tRCD, CAACT, 2)
    C     = 2 * Cab + 8
    S     = tRFCab + C + 8
    F     = max(max(tRFCab, tFAW, tRC) + tRCD', X)
    R     = max(tRAS + tRPpb, tRRD, tFAW)
    T     = max(tpbR2pbR, 1)
    D     = max(tpbR2act, tRRD, tFAW)
    E     = 2 * CAPRE + CAREF
    K     = max(BATCH_MIN, BATCH_MAX)

X is the longest spacing of two column commands, and tRCD' the shortest
spacing of an ACT and a column command to its row. C is the longest
close-out of a forced REFAB, from the last traffic command granted before
its deadline request to the first cycle in which that REFAB can go out. Cab,
the term of the deadline rows above, is the close-out of its own channel,
with every wait that the deadline rows count in it: a column command with auto-precharge to one bank while another
bank is open holds the PREA for tRDA_ACT or tWRA_ACT before tRPab, and a
traffic PRE to another bank can hold the PREA by tPPD. An aligned REFAB
(section 12.7) also waits for the other channel, which can become able to
join while this channel still waits and then closes its own banks, within
the second Cab. The constant 8 covers the registered join and ready terms
between the channels and the request of the joining channel. S is the longest
spacing of two REFAB commands of one channel while its debt stays positive,
and F the longest time from a REFAB to the column command of the first row
opened after it. R is the longest time from an ACT until another row can be
opened. T is the shortest spacing of two REFPB commands, D the longest wait
of an ACT after another ACT or after a REFPB of another pair, and E the
command-bus cycles that one per-bank refresh (two PRE and a REFPB) can take.
K is the longest batch of section 11.3.

The rows are listed below. The programming is inside the progress condition
when the row of its mode for reads and writes holds, and the last row holds.
The rows for reads alone are less strict and give the guarantee while no
write is queued on the channel.

=========== ================ ================================================================
Mode        Traffic          Row
=========== ================ ================================================================
All-bank    Reads            L >= C + F + 8
All-bank    Reads and writes L >= C + F + 2 * R + 20
Per-bank    Reads            T >= D + E and 7 * T >= max(tRFCpb, tRC) + D + tRCD' + X + 2 * E
Per-bank    Reads and writes T >= D + E and
                             7 * T >= max(tRFCpb, tRC) + D + tRCD' + (K + 1) * X + 2 * E
Both        Any              TXQ_CFG.STARVE, BATCH_MIN and BATCH_MAX are not 0
=========== ================ ================================================================

The controller reports the progress condition beside the deadline condition:

- STATUS.PROG_UNMET of the channel is 1 while CTRL.REF_EN is 1 and the
  programming is outside the progress condition, and 0 otherwise.
- IRQ_STATUS.PROG_UNMET_CHc is set when STATUS.PROG_UNMET of channel c rises.

The engine evaluates the progress condition together with the deadline
condition, once every 14 cycles, so STATUS.PROG_UNMET follows a change of the
programmed values, of the active set, of TXQ_CFG.STARVE or of SCHED0 within
30 cycles. The two flags are independent, and both can be 1. The all-bank
rows do not imply the all-bank deadline rows, which also count power-down
exit, self-refresh exit and the tRFCab of the previous REFAB. The
per-bank rows do not depend on L, because in per-bank mode a refresh closes
only its own pair, and the row bounds how closely the refreshes of one pair
can follow each other. They do not depend on Cpb either, because a close-out
only delays a REFPB, and the rows take T as the shortest spacing of REFPB
commands.

At the top set point of the testbench (tRFCab 168, tRFCpb 84, tRPab 13,
tRPpb 11, tRAS 26, tRC 37, tRCD 11, tRRD 3, tFAW 12, tRTP 5, tWTP 28,
tRDA_ACT 16, tWRA_ACT 39, tWTR_L 13, tRTW 9, tCCD_L 4, RWIN 3, tpbR2pbR 54,
tpbR2act 5, CAACT 2, every other CA occupancy 1, and tZQLAT 18, tMRD 9 and
tPPD 2 as for the deadline rows) the terms are X = 13, C = 116, S = 292,
F = 179, R = 37, T = 54, D = 12 and E = 3. The all-bank rows then give
L >= 303 cycles for reads and L >= 389 cycles for reads and writes, against
254 cycles for the deadline rows. The per-bank rows hold for reads,
and for reads and writes they hold while K is at most 19. The reset value of
SCHED0 (K = 32) is therefore outside the progress condition in per-bank mode
there, and STATUS.PROG_UNMET is 1 with it.

**All-bank mode.** The all-bank rows follow from these rules:

- After a REFAB every bank is closed. While the debt is positive at the end
  of tRFCab, the engine requests the next REFAB, which ranks above every ACT
  (section 11.2), and the hold of a paired REFAB (section 12.7) keeps ACTs
  out. Such REFAB commands are at most S apart, and S is shorter than L, so
  the debt reaches 0 after at most N of them (below).
- The first ACT therefore goes out after a REFAB that left the debt at 0 or
  below, and the column command of its row follows within F of that REFAB,
  unless a refresh of either channel is forced first. That can happen only
  from the next due on. A row opened in that case is closed unused, and the
  next REFAB goes out at most C + 8 cycles after its due. The following due
  then comes at least F after that REFAB, so the column command goes out.

The constant 8 covers the three cycles from a due to the deadline
presentation (section 12.2), the registered join of section 12.7 and the
request and slot registers.

While reads and no writes are queued on a channel, inside the all-bank row
for reads, the channel issues an RD at least once in every G cycles. With
TXQ_CFG.STARVE not 0 the oldest read past its starvation limit takes the
first ACT after such a REFAB (section 11.2), so every queued read is served
in turn. G holds while neither channel is inside or preparing a switch,
update or retraining window, ZQ calibration and MR4 polling are off, no
power state is entered and no out-of-step recovery runs. Each of these adds
its own window to the wait.

::

    N = ceil((POSTPONE + 1) * L / (L - S))
    G = N * S + 2 * L

At the top set point with POSTPONE 2 and L = 303, N = 83 and G = 24,842
cycles.

With writes queued as well, C and X already cover the spacings after a write,
but the batch direction can turn (section 11.3) between the first ACT after a
REFAB and the column command of its row. That command then waits, and the
column command of the next row comes at most R + 6 cycles later, where the 6
cycles are the command-bus occupancy of a PRE and an ACT. While BATCH_MIN is
at least 1 and no display read is urgent, the direction turns at most twice in
that span. A turn restarts the batch length, so after the first turn only an
entry that becomes the oldest starved entry of the other direction turns the
direction again, and that entry then holds the direction until its own column
command (section 11.3). A batch does not end otherwise while no column command
goes out and no display read is urgent. The row for reads and writes allows
two turns, and inside it the channel issues a column command at least once in
every G cycles under the same conditions as above. It is a sufficient row and
not an exact one. It does not cover turns made for urgent display reads, which
STATUS.PROG_UNMET cannot see. A read past its starvation limit waits for a
write past its own only while that write is older and holds the direction,
and the write's column command is then the next column command of the span,
so that wait is covered.

**Per-bank mode.** Only a refresh of its own pair closes the row of the oldest
entry past its starvation limit before its column command (section 11.5), and
each round refreshes every pair once (section 12.3). Counted from one REFPB of
a pair to the next, a span holds eight or more REFPB commands unless the pair
moved to an earlier place in the round, which can happen at most seven times
in a row. Among eight such spans at least one therefore holds eight REFPB
commands and lasts at least 7 * T until the REFPB before the last one, and the
refresh of the pair that ends it is requested only after that REFPB. In such a
span the entry's ACT goes out within max(tRFCpb, tRC) + D + E of the first
REFPB, because T >= D + E leaves room for it between two REFPB commands of
other pairs. Its column command follows within tRCD' + E and the wait for the
other column commands that go out while it is not yet legal. For reads alone
that is one spacing X. With writes queued the current batch can go on while a
read waits for tWTR_L, for at most K further column commands, which is (K + 1)
* X.

The per-bank rows rely on the starvation order of section 11.1. With
TXQ_CFG.STARVE not 0, the oldest entry past its starvation limit issues its
column command before the ninth REFPB of its pair that follows the cycle in
which it became that entry, under the same conditions as G above. The oldest
entry past its starvation limit of the channel also holds the batch direction
at its own and bars the column commands of the other direction (section
11.3), so a read is not held back by a younger write past its limit, and a
write past its limit that is older than the read is that entry instead. The
rows are sufficient and not exact. They use only the shortest
spacing of REFPB commands, and they hold at every refresh interval, whereas
the refreshes of one pair are in practice about 8 * L apart. A bound on the
wait in cycles is not given for per-bank mode.

Outside the progress condition, with the deadline rows met, every deadline
is still met, but a queued read can wait without bound, because each opened
row can be closed by a forced refresh before its column command. Near the
all-bank deadline rows the headroom before a window (section 12.4) is also
slow to pay, because each REFAB gains only about L - tRFCab cycles on the
dues, and traffic stays stopped while it is paid (section 4.7).

13. Frequency change
====================

13.1 Switch sequence
--------------------

A switch is requested by a write to FSP_SWITCH (section 5.5). The sequencer
runs the steps below. The drain, the handshakes and the swap are common to
both channels, while steps 6 and 7 run on each channel on its own. The AXI ports keep
accepting requests during a switch, and queued transactions stay in the
queues and run under the new set.

1. The request is accepted. STATUS.SWITCH_BUSY and FSP_SWITCH.BUSY are set
   and the target is latched.
2. New traffic commands stop on both channels. With a the cycle of the
   access phase that accepts the FSP_SWITCH write, a traffic command can go
   out up to cycle a+2 and no later.
3. The sequencer waits until every issued write beat has been sent and every
   outstanding read has returned on both channels. It registers the idle
   state of each channel before acting on it, and only idle states sampled
   while new traffic commands are stopped count, so step 3 ends one cycle
   after the first cycle in which both channels are idle.
4. A channel in power-down or self-refresh leaves it.
5. The refresh engines restore headroom for MAINT_WIN.SWITCH_WIN (section
   12.4).
6. PREA is requested on every channel in one cycle. That is the first cycle
   after step 3 in which every channel shows its headroom as restored
   (section 12.4) and the registered idle state of step 3 is set for every
   channel. No channel therefore opens its switch window while the refresh
   engine of another channel still pays headroom, and no refresh goes out on
   any channel from the first switch PREA until the switch ends.
7. After tRPab of the PREA and tRPpb of every earlier PRE, MRW commands go
   out on each channel in this order: MR16 with
   FSP-WR set to the inactive device FSP and FSP-OP to the current one, the
   entries 0 to MRCNT-1 of the mode-register table of the target set, and MR16
   with FSP-WR and FSP-OP both set to the inactive device FSP. Each channel
   steps through this list on its own. Each MRW goes out on the earliest cycle
   that meets the timing rules on its channel, counting tRPab after the PREA
   for the first one, and the other channel never delays it. The sequencer
   learns that a command has gone out when it sees the command in the
   channel's slot, and presents the next one in the cycle after that. Two
   commands of the sequencer on one channel are therefore at least two cycles
   apart, and a tRPab, tMRW or tMRD of 0 or 1 costs one cycle.
8. The sequencer waits until both channels have sent their lists and every
   timing constraint of the issued commands has expired on both channels.
   It registers the idle state of the timing engines before acting on it, so
   step 8 ends one cycle after the last constraint has expired.
9. The frequency-change handshake runs with both PHYs (section 4.5), then the
   clock-manager handshake (section 4.6).
10. The active copy is loaded from the committed copy of the target in one
    cycle (the swap), and STATUS.ACTIVE_FSP changes. The swap is the first
    cycle in which the sequencer sees ``clkm_ack`` low at the end of the
    clock-manager handshake (section 13.3).
11. No command goes out before max(tFC, 6) cycles have passed since the
    swap, with tFC of the new set. The lower bound of 6 lets the timing
    engine take up the new set before a command loads its counters. With
    CTRL.TRAIN_EN at 0, a traffic command that is ready goes out on exactly
    that cycle.
12. With CTRL.TRAIN_EN at 1, both channels are retrained (section 4.8).
13. SWITCH_BUSY and BUSY clear, IRQ_STATUS.SWITCH_DONE is set and a held
    commit is applied. Traffic resumes. With CTRL.TRAIN_EN at 0, SWITCH_BUSY
    and BUSY read 0 from cycle s+max(tFC, 6), where s is the swap. With
    TRAIN_EN at 1 they read 0 from that cycle or from the second cycle after
    the first cycle in which ``phy_train_start`` of both channels is low again,
    whichever is later.

The mode-register table and the timing values of the switch come from the
committed copy of the target, which cannot change during the switch. The
MRW commands of step 7 run under the old set, and the commands after step 11
run under the new one. Because step 8 lets every constraint of the old set
expire, no constraint is carried across the swap except tFC. A checker
measures a pair of commands that straddles a swap in time, with the spacing
of the earlier command taken from the old set and the old clock period.

13.2 Device set points
----------------------

The device has two FSP slots, and the controller alternates between them.
After initialization the device runs in FSP 0, and each switch writes the
target table into the other slot and then moves to it. A switch to the set
point that is already active is allowed and moves to the other slot in the
same way. MR16 has FSP-WR in OP[1:0] and FSP-OP in OP[3:2], and its other
bits are written as 0. Mode registers 16 and 4 are the only addresses that
the controller uses of its own. All other addresses come from the tables.

13.3 Overhead budget
--------------------

The controller overhead of a switch is the number of cycles from the
acceptance of the FSP_SWITCH write to the first command under the new set,
less the programmed device and PHY waits. It must not exceed 64 cycles, with
traffic pending on both channels. It is measured at the ports as follows.

The count runs over a window of cycles. The window starts with the cycle in
which the FSP_SWITCH write is accepted (its APB access phase) and ends with
the cycle before the first command on either slot after the swap. Every cycle
of the window counts as overhead unless it is a wait cycle. A cycle is a wait
cycle when at least one of the following holds in it:

- A command issued on either channel before the swap holds it. A command at
  cycle n holds the cycles n to n+H-1, where H is the hold of the command in
  the table below, with every value taken from the set that was active at
  cycle n. Commands issued before the acceptance count as well.
- ``phy_freq_req`` and ``phy_freq_ack`` of a channel differ, or ``clkm_req``
  and ``clkm_ack`` differ.
- It is one of the tFC cycles of the swap. With c the first cycle, once
  ``clkm_ack`` has risen, in which ``clkm_req`` and ``clkm_ack`` are both
  low, the swap is at cycle s = c+1 (``clkm_ack`` is registered at the pin,
  section 4.5). The cycles s to s+max(tFC,1)-1 are tFC cycles, with tFC of
  the new set.
- ``phy_train_start``, ``phy_train_done`` or ``phy_upd_ack`` of a channel is
  high. A switch that is accepted while an update or retraining window is
  open starts its drain (step 3) only once that window has closed.

The hold H of a command is the largest value in its row below. A CA
occupancy of 0 counts as 1, so H is at least 1. The data terms cover the
in-flight data of a column or mode-register command up to the last cycle
that its beat 1 can occupy.

====================== ========================================================
Command                Hold H, the largest of
====================== ========================================================
ACT                    CAACT, tRCD, tRAS, tRC, tRRD, tFAW
RD                     CACOL, tCCD_L, tCCD_S, tRTW, tRTP, RDLY+RWIN+2
RD with AP             the RD values and tRDA_ACT
WR, MWR                CACOL, tCCD_L, tCCD_S, tCCDMW, tWTR_L, tWTR_S, tWTP,
                       WDLY+2
WR, MWR with AP        the WR values and tWRA_ACT
PRE                    CAPRE, tRPpb, tPPD
PREA                   CAPRE, tRPab, tPPD
REFAB                  CAREF, tRFCab
REFPB                  CAREF, tRFCpb, tpbR2pbR, tpbR2act, and with
                       CTRL.REFPB_FAW also tRRD and tFAW
MRW                    CAMR, tMRW, tMRD
MRR                    CAMR, tMRW, tMRD, RDLY+RWIN+2
PDE                    CAOTH, tCKE
PDX                    CAOTH, tXP
SRE                    CAOTH, tSR
SRX                    CAOTH, tXSR
ZQS                    CAOTH, tZQCAL
ZQL                    CAOTH, tZQLAT
====================== ========================================================

These waits cover in-flight data, the exit times of power states, refreshes
paid for headroom, tRPab after the PREA, the spacing of the MRW commands and
the remaining counters of the timing engine, the response times of the PHYs
and the clock manager, tFC and the retraining. Every other cycle of the
window is controller overhead, including the cycles the controller takes to
react to the end of a wait.

SWITCH_CYC counts the whole time of the last switch in cycles, waits
included. Let a be the cycle of the APB access phase that accepts the
FSP_SWITCH write, and f the first cycle after the swap in which
``phy_cmd_valid`` of either channel is high. No command goes out between the
cycle in which ``clkm_ack`` falls at the end of the clock-manager handshake of
the switch and the swap, so f is also the first cycle after that fall with a
command on either slot. The count is 0 in cycle a and rises by one in every
cycle after it, so it is f-a in cycle f. SWITCH_CYC is loaded with that value
at the rising clock edge that ends cycle f, and a read whose setup phase is in
cycle f+1 or later returns it (section 6.1). The count saturates at 0xFFFF.

The cycle f can come before or after SWITCH_BUSY falls. A switch that is
accepted before cycle f of the previous switch restarts the count, and
SWITCH_CYC keeps its value until the new switch reaches its own cycle f.
Initialization does not change SWITCH_CYC, and a reset clears it.

13.4 Interactions
-----------------

A second FSP_SWITCH write during a switch, or one before INIT_DONE, is
refused (section 5.5). A commit to the target is held until the switch
finishes. A PHY update request, or a retraining request from the PHY or from
the calibration manager, waits until the switch has finished. A switch
requested while refresh is postponed to its limit pays refreshes in step 5
only until the headroom covers SWITCH_WIN. When one channel has more
refreshes to pay than the other, the PREA of step 6 waits for the slower
channel on both channels, so the window of each channel starts with its
headroom restored and lasts no longer than the switch itself.

14. Initialization
==================

Initialization starts with a write of 1 to CTRL.INIT_START. It is honored only
while STATUS.INIT_DONE and STATUS.INIT_BUSY are both 0.

With CTRL.SKIP_INIT at 1, the active copy is loaded from the committed copy of
set CTRL.BOOT_FSP at once, INIT_DONE is set and no device command or handshake
is issued. The device must already run at that set point in device FSP 0, with
every bank closed and outside power-down and self-refresh. This mode is meant
for bring-up and tests.

With SKIP_INIT at 0, STATUS.INIT_BUSY is set and the sequencer runs the steps
below on both channels together.

1. Once ``phy_freq_ack``, ``phy_init_ack`` and ``clkm_ack`` are all low (a
   reset can leave an acknowledge high for any length of time, see section
   4.5), the recovery handshake of section 4.9 runs with both PHYs. Each
   device is then idle, with every bank closed and no timing constraint
   pending, whatever state the reset left it in.
2. The frequency-change handshake with both PHYs and then the clock-manager
   handshake request the boot set point. A reset that came while the block
   ran at a faster set point therefore never runs the boot timings on the
   fast clock.
3. The active copy is loaded from the committed copy of BOOT_FSP (the swap),
   and no command goes out before max(tFC, 6) cycles have passed, as in step
   11 of section 13.1.
4. PREA is issued on each channel, as in a switch.
5. After tRPab of the PREA and tRPpb of every earlier PRE, MRW commands go
   out on each channel: MR16 with operand 0
   (FSP-WR and FSP-OP both 0), the entries 0 to MRCNT-1 of the boot set, and
   MR16 with operand 0 again. Each channel steps through these commands on
   its own, as in step 7 of section 13.1.
   The first MR16 makes the table land in FSP 0 even when a reset left the
   device writing into FSP 1 or running in it.
6. ZQS is issued on each channel, and ZQL after tZQCAL.
7. Once tZQLAT has passed, INIT_BUSY clears, INIT_DONE is set and
   IRQ_STATUS.INIT_DONE is set. With z the cycle of the later of the two ZQL
   commands, STATUS.INIT_DONE reads 1 from cycle z+tZQLAT+3.

The frequency change of step 2 is not a switch. The device can still hold
the MR16 value that a reset left (FSP-WR and FSP-OP may differ), and the FSP
it runs in does not hold the boot table before step 5. The alternation of
section 13.2 starts from FSP 0 at the end of initialization. The commands of
steps 4 to 6 run under the boot set.

A commit to BOOT_FSP while initialization runs is held as for a switch.
Traffic commands issue only once INIT_DONE is set.

15. Power states
================

The power-state manager of a channel enters power-down and self-refresh after
idle time. The idle time of a cycle is the number of consecutive cycles
before it in which none of the following held:

- the queue of the channel held an entry, or in the cycle before, a chunk
  was inserted into it or the channel saw its port-side work term set
  (section 7.7),
- a traffic command was in the slot, an RD was in the slot in one of the
  RDLY + RWIN + 1 cycles before, or a WR or MWR was in the slot in one of the
  WDLY + 1 cycles before (the data time of sections 4.2 and 4.3),
- a switch or initialization ran, or a PHY update or retraining handshake of
  the channel was being prepared or ran (sections 4.7 and 4.8),
- STATUS.INIT_DONE was 0.

A traffic command is an ACT, RD, WR or MWR, or a PRE that the scheduler
issues for a queued entry. Every other command is a maintenance command: the
PRE, PREA, REFAB and REFPB of the refresh engine, the MRR of MR4 polling, ZQS
and ZQL, and the manager's own PREA, PDE, PDX, SRE and SRX. A maintenance
command, its request, its device time and its read data never restart the
idle time, and neither does a traffic burst that the PHY interface still
holds after its data time (it only keeps the channel from being quiet). The idle time therefore keeps counting across refreshes, ZQ
calibrations and MR4 reads that are issued while the channel has no traffic,
and across an exit from power-down for one of them.

The channel is quiet while no refresh, calibration or sequencer request is
pending for it and the PHY interface has no command or data in flight other
than a command of the manager itself. Entry commands are requested only
while the channel is quiet. The timing rules of section 5.3 then hold the
PREA, PDE or SRE of an entry until the device time of the last maintenance
command has passed.

An urgent display read is pending while the display urgency is active
(section 10.2) and the unsplit display read term of section 7.7 is set. The
channel of the remaining chunks of such a read is not known, so it blocks
entry on every channel. Once split, its chunks wait for their channel like
any other chunk.

The manager registers both terms once more after the two registers of
section 7.7, so it sees the port side three cycles late. A chunk that starts
to wait for the channel in cycle t, or a display read accepted in cycle t
(the cycle after its AR handshake), holds off entry commands from cycle t+3,
so an entry command (PREA, PDE or SRE) picked in cycle t+2 or earlier still
goes out, in cycle t+3 at the latest. The channel then leaves the state again
by the exit rule below, as soon as the timing rules allow, so such a request
waits for at most one entry and one exit. A chunk that reaches the queue in
that time is held there, because the queue is never emptied by a power
state. The wake latency that this costs an urgent display read is bounded in
section 15.1.

Every other cause below holds off an entry command from the cycle in which it
appears. A cause that appears in cycle u keeps every entry command off the
command slot from cycle u+1 on, which includes a command picked in cycle u.
This holds for a change of ``axi2_urgency`` too, and for a write of PWR1,
which appears in the cycle after its access phase. An entry command that was
picked before such a change is withdrawn from the slot, so the slot carries
no command in that cycle.

The channel enters power-down when all of the following hold:

- CTRL.PD_EN is 1 and the idle time has reached PWR0.PD_IDLE,
- the channel is quiet and no urgent display read is pending,
- the wake latency of power-down (section 15.1) is at most
  16 * PWR1.LAT_Un, where n is the current ``axi2_urgency``, unless LAT_Un
  is 0xFF.

It enters self-refresh under the same conditions with CTRL.SR_EN, PWR0.SR_IDLE
and the wake latency of self-refresh. Self-refresh is chosen when both
entries are allowed. Before PDE or SRE the manager issues PREA if any bank is
open, and before SRE the refresh debt is brought to 0 or below (section 12.4).
In all-bank mode those refreshes go out together with the other channel
whenever it can join them (section 12.7).

The wake latencies are taken from the active timing set. A switch or
initialization keeps the idle time at 0 until it ends, and the latencies of
the new set are in force from then on.

When the idle time reaches SR_IDLE while the channel is in power-down, the
channel leaves power-down with PDX as soon as tCKE allows and then enters
self-refresh. When it reaches SR_IDLE while a maintenance request is pending
or a maintenance command is in progress, that command is allowed to finish.
The entry starts in the first cycle in which the channel is quiet again, and
its first command waits for the device time of that maintenance command.

No entry command is issued while the refresh engine, the calibration manager
or the sequencer has a request pending for the channel. A request that
appears during an entry ends it before its next command, including a refresh
that falls due after the debt has been brought down for SRE. The idle time is
not restarted by this, so the entry starts again as soon as the channel is
quiet.

The channel leaves its power state with PDX or SRX, as soon as the timing
rules allow, when any of the following happens:

- the port-side work term of the channel is set (section 7.7),
- in power-down, a refresh, a ZQ calibration or a periodic retraining falls
  due, or the all-bank refresh of the other channel needs this channel to
  join it (section 12.7),
- a PHY update, a retraining request from the PHY or a switch needs the
  channel.

ZQ calibration and periodic retraining that fall due in self-refresh wait for
the next exit. A channel that left power-down for a refresh, a ZQ calibration
or an all-bank refresh of the other channel keeps its idle time. Once the
channel is quiet again it enters power-down at once, or self-refresh if the
idle time has reached SR_IDLE by then. Self-refresh is therefore reached at
every set point, whatever the refresh interval, after SR_IDLE cycles without
traffic.

15.1 Wake latency of an urgent display read
-------------------------------------------

The bound below holds for a read on port 2 whose AR handshake is in cycle h,
with ``axi2_urgency`` at or above SCHED1.URG_LEVEL from cycle h on, while the
port holds no earlier read that is still being split. The front end then
presents the first chunk in cycle h+5 (section 7.7), and the manager of its
channel sees it from cycle h+8. The read holds off every entry command from
cycle h+4 until it has been served, so an SRE or PDE that the read has to
wait for goes out in cycle h+4 at the latest. The exit command then goes out
no later than the cycle given below, and the channel can issue its next
command tXSR or tXP after it. The chunk is inserted in cycle h+8 at the
earliest, so by section 5.4 the first command of the read itself goes out in
cycle h+14 at the earliest, which sets the floor of 14 in the table.

========================= ======================= ===============================
State                     Exit command no later   Wake latency (charged, at most)
========================= ======================= ===============================
Self-refresh              h + max(tSR+4, 10)      max(max(tSR+4, 10) + tXSR, 14)
Power-down                h + max(tCKE+4, 10)     max(max(tCKE+4, 10) + tXP, 14)
========================= ======================= ===============================

The charged latency is counted from cycle h to the first command of the
channel after the exit command. The last column is the wake latency of the
state, which the entry conditions of section 15 compare with
16 * PWR1.LAT_Un. A read that meets the conditions above is therefore never
charged more than the limit of the urgency level under which the entry
command was sent.

15.2 Entry bounds
-----------------

The bounds below hold for a channel whose last traffic command is in cycle c,
under the following conditions from cycle c+1 on:

- no chunk for the channel waits at a port or in its queue,
- no switch, PHY update, retraining or out-of-step recovery runs,
- no urgent display read is pending, and the entry is allowed at the current
  ``axi2_urgency`` by PWR1,
- the refresh debt is at most 0 in the cycle in which the idle time reaches
  the threshold of the entry, and with CTRL.REF_EN at 1 the debt is at
  -PULLIN, or REF0.IDLE is not below the threshold, when the idle time
  reaches it,
- W is shorter than the refresh interval L of section 12.8 and than
  CAL0.PERIOD and REF1.MR4_PERIOD ticks, so that each of R, Z and M below
  arises at most once.

With CTRL.SR_EN at 1, SRE then goes out no later than cycle c + SR_IDLE + W.
With CTRL.PD_EN at 1 and self-refresh not allowed (CTRL.SR_EN at 0, or the
wake latency of self-refresh over the limit of PWR1), PDE goes out no later
than cycle c + PD_IDLE + W_PD. The values are in cycles of the controller
clock at the active set.

::

    W    = D + P + 3 * F + Z + M + 16
    W_PD = D + tRPab + 2 * F + Z + M + 16

    D = max(RDLY + RWIN, WDLY) + 2
    P = max(tCKE + tXP, tRPab)
    F = tRPab + tRFCab + C + 8                   all-bank (CTRL.REF_PB at 0)
    F = tRPpb + max(tRFCpb, tpbR2pbR) + 8        per-bank (CTRL.REF_PB at 1)
    Z = tZQCAL + tZQLAT + 8                      with CTRL.ZQ_EN at 1, else 0
    M = max(tMRD, RDLY + RWIN + 8)               with REF1.MR4_EN at 1, else 0

C is the close-out of section 12.8, and F is 0 while CTRL.REF_EN is 0. The
bound adds the delays listed below, as if they all came together.

============ =================================================================
Term         Delay covered
============ =================================================================
D            Data time of the last traffic command, after which the idle
             time starts
P            Either an exit from power-down (a PDE just before the idle time
             reached SR_IDLE, PDX after tCKE and tXP after it) or the PREA of
             the entry and tRPab
3 * F        A refresh in progress when the idle time reaches SR_IDLE, one
             refresh that falls due, and the headroom refresh that takes the
             debt to -1 (section 12.4), each with its precharge and, in
             all-bank mode, the close-out of the other channel (section
             12.7)
2 * F        The same without the headroom refresh, for power-down
Z            One ZQ calibration, from ZQS to the end of tZQLAT after ZQL
M            One MR4 read and its data
16           The manager's own steps: the registered entry decision, the
             headroom handshake, and the request and slot registers
============ =================================================================

An entry usually takes far less than W after the idle time has reached its
threshold. From power-down with no refresh owed, SRE follows PDX by tXP and a
few cycles.

16. Calibration and training
============================

With CTRL.ZQ_EN at 1, ZQ calibration falls due CAL0.PERIOD ticks after the
last one (the ZQ of initialization counts). The calibration manager places
it right after a refresh of the channel or in idle time, and at CAL0.LIMIT
ticks after it fell due the request reaches its deadline. It issues ZQS and,
after tZQCAL, ZQL. Traffic continues between the two, and no command follows
ZQL within tZQLAT. A refresh can go out between ZQS and ZQL, and a refresh at
its deadline goes before a waiting ZQS or ZQL.

Before its deadline a ZQS is never requested in a cycle that follows a cycle
in which the refresh engine or the sequencer had a request pending. A ZQS
request that meets such a request is withdrawn in the next cycle and placed
again by the rules above, so a ZQS never goes out between the PRE or PREA
step of a refresh and its REFAB or REFPB. At
its deadline the ZQS is requested regardless, and the fixed maintenance order
of section 11.2 applies. Idle time for placement is taken one cycle late
from a registered idle term.

With CTRL.TRAIN_EN at 1, retraining falls due CAL1.PERIOD ticks after the last
retraining of the channel and is forced CAL1.LIMIT ticks later. It is placed
after a refresh or in idle time like ZQ calibration and runs the handshake of
section 4.8. Retraining requested by the PHY or by out-of-step recovery runs
as soon as the channel has been prepared. Each channel is calibrated and
retrained on its own.

Both intervals count the refresh tick of section 12.1, which the channels
share. The ZQ count restarts in the cycle in which the ZQS is issued, and the
retraining count in the cycle before ``phy_train_start`` rises. A tick in
that cycle belongs to the interval that ended there. The calibration is due,
and counts as due for the placement rules above, from the second cycle after
the tick that completes CAL0.PERIOD, and the deadline follows CAL0.LIMIT
ticks later in the same way. CAL1 is counted likewise.

With TICK programmed as section 5.1 requires, every tick lasts the same time
at every set point, and the tick keeps the elapsed fraction of a tick across
a swap. CAL0.PERIOD ticks therefore last more than PERIOD - 1 and at most
PERIOD tick times, as measured from the issue of the ZQS to the time at which
the sum of section 12.1 reaches its last whole number, whatever switches fall
inside the interval. A switch moves an interval against time only as it moves
the tick inside the clock-manager handshake (section 12.1), and the rounding
at each change of TICK makes the tick earlier by less than 2^-32 of a tick.

17. Error cases
===============

Every error case and its effect are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Effect
   * - WRAP length other than 2, 4, 8 or 16, unaligned WRAP start, AxSIZE
       above the port width, FIXED longer than 16 beats, AxBURST of 3
     - SLVERR on every R beat with data 0, or BRESP SLVERR after all W beats.
       No memory is touched. IRQ_STATUS.SLVERR is set.
   * - Read chunk at or above capacity
     - DECERR with data 0 on the beats of that chunk. IRQ_STATUS.DECERR is set.
   * - Write chunk at or above capacity
     - The chunk is dropped and BRESP is DECERR. The other chunks are written.
       IRQ_STATUS.DECERR is set.
   * - Exclusive access (AxLOCK 1)
     - Served as a normal access, answered OKAY.
   * - INCR burst across a 4 KB boundary
     - Served with linear addresses, no error.
   * - WLAST on the wrong beat
     - Ignored. The beat count comes from AWLEN.
   * - Read burst outside its window, data with nothing expected, or a
       missing beat 1
     - Out-of-step recovery (section 4.4). Outstanding reads get SLVERR,
       IRQ_STATUS.OOS_CHn and STATUS.OOS are set, the OOS counter counts, and
       retraining follows when PHY_CFG.AUTO_RETRAIN is 1.
   * - MR4 result during out-of-step recovery
     - Ignored, and the previous refresh-rate code is kept.
   * - Read data before INIT_DONE
     - Ignored.
   * - APB access to an unmapped address
     - PSLVERR, the access is ignored and a read returns 0.
   * - APB write to a read-only register
     - PSLVERR, the write is ignored.
   * - APB write with PPROT[0] at 0
     - PSLVERR, the write is ignored.
   * - APB write to the shadow of a held set
     - Stalled with PREADY low until the held commit is applied.
   * - FSP_SWITCH write during a switch or before INIT_DONE
     - Refused, nothing changes, IRQ_STATUS.SWITCH_REFUSED is set.
   * - COMMIT naming the target of a running switch or the boot set during
       initialization
     - Held and applied when the switch or initialization finishes.
       STATUS.COMMIT_HELD is set meanwhile.
   * - CTRL.INIT_START while INIT_DONE or INIT_BUSY is 1
     - Ignored.
   * - PHY update or retraining request during a switch or initialization
     - Waits until it has finished.
   * - PHY or clock manager that never acknowledges
     - The handshake waits without a time limit and the switch does not finish.
   * - Timing set with WDLY below 4, MRCNT above 16, or an inconsistent address
       map
     - WDLY below 4 is not specified. MRCNT above 16 acts as 16. An
       inconsistent map is not specified.
