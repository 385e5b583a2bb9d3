====================================
Kinvara-FRM Interface Specification
====================================

1. Design
=========

Kinvara-FRM is a transport framer for the line side of a coherent modem. The
transmitter maps a constant-rate client stream into frames spread over L
parallel lanes. The receiver finds the frame on every lane, removes the skew
between the lanes, restores their order and delivers the client stream. Every
frame has room for the parity rows of an external FEC code, and the FEC mode
can be changed while traffic runs without losing, repeating or reordering a
client beat.

The block has one clock (``clk_i``, 320 MHz) and one active-low asynchronous
reset (``rst_ni``) that is released synchronously to the clock. Each direction
has an enable in CTRL that acts as its own soft reset. Two instances connected
back to back form a link, and one instance whose lanes are looped back to
itself is a valid link too.

2. Ports
========

The following table lists the ports of ``kvr_frm_top``. L is the lane count
of section 3, and a beat is L x 32 bits.

===================  =========  ======  ======================================
Port                 Direction  Width   Description
===================  =========  ======  ======================================
``clk_i``            in         1       Clock
``rst_ni``           in         1       Asynchronous reset, active low
``s_axil_*``         \-         \-      AXI4-Lite slave, 8-bit address, 32-bit
                                        data, all five channels
``s_axis_tdata``     in         32L     Client beat, lane k in bits 32k+31 to
                                        32k
``s_axis_tvalid``    in         1       Client beat valid
``s_axis_tready``    out        1       Client beat ready, from a register
``line_tx_data_o``   out        32L     Transmit row, lane k in bits 32k+31 to
                                        32k
``line_tx_kind_o``   out        3       Row kind, section 4.4
``line_tx_mode_o``   out        3       MODE of the frame the row belongs to
``line_tx_valid_o``  out        1       Row valid, common to all lanes
``line_tx_ready_i``  in         1       Row ready, common to all lanes
``line_rx_data_i``   in         32L     Received words, lane k in bits 32k+31
                                        to 32k
``line_rx_valid_i``  in         L       One valid per lane, no ready
``m_axis_tdata``     out        32L     Delivered beat, lane k in bits 32k+31
                                        to 32k
``m_axis_tuser``     out        6       Beat marks, section 7.3
``m_axis_tlast``     out        1       Last delivered beat of a frame
``m_axis_tvalid``    out        1       Delivered beat valid
``m_axis_tready``    in         1       Delivered beat ready
``irq_o``            out        1       Interrupt, active high
===================  =========  ======  ======================================

3. Configuration
================

One ``kvr_frm_cfg_t`` parameter ``Cfg`` sizes the block. The following table
gives its fields, their defaults and their legal range.

==================  =======  =============================================
Field               Default  Range
==================  =======  =============================================
``NumLanes`` (L)    4        2 to 8
``LaneFrameWords``  1,024    M, 32 to 4,096, at least 4 x ``DeskewDepth``
(M)
``DeskewDepth``     128      Power of two, 8 to 128
``InFifoDepth``     8        Power of two, 4 to 16
``OutFifoDepth``    8        Power of two, 4 to 16
==================  =======  =============================================

The data rows of a frame number D = M - 4. The mode table has eight entries.

4. Frame format
===============

4.1 Rows
--------

A frame is M words on every lane. The transmitter sends row r of every lane
in the same line transfer, rows 0 to M-1 in order. A word is sent most
significant bit first. The following table gives the rows of a lane frame.

=========  =============  ===================================================
Row        Name           Content
=========  =============  ===================================================
0          Alignment      0x34811E8E on every lane
1          Marker         Section 4.2
2          Overhead high  Overhead bits 63 to 32, the same on every lane
3          Overhead low   Overhead bits 31 to 0, the same on every lane
4 to M-1   Data           Data row r = row - 4, a payload, idle or FEC row
=========  =============  ===================================================

The alignment pattern has an aperiodic autocorrelation of at most 3 in
magnitude at every nonzero shift.

4.2 Lane marker and BIP-8
-------------------------

The marker of lane k holds the fields below.

=======  ========  ===========================================================
Bits     Field     Value
=======  ========  ===========================================================
[31:24]  LANE      Logical lane number k
[23:16]  LANE_N    Complement of LANE
[15:8]   BIP       BIP-8 of the lane's previous frame
[7:0]    BIP_N     Complement of BIP
=======  ========  ===========================================================

The BIP-8 of a lane frame is the XOR of every byte of rows 1 to M-1 of that
lane, FEC rows left out, so bit i of BIP is the even parity of bit i of those
bytes. Idle rows are included. The first frame after the transmitter is
enabled carries BIP 0x00 and BIP_N 0xFF.

4.3 Overhead
------------

The overhead is 64 bits, sent as rows 2 and 3. Its fields are listed below.
Reserved bits are sent as 0 and ignored on receipt.

=======  ==========  =======================================================
Bits     Field       Meaning
=======  ==========  =======================================================
[63:56]  FC          Frame counter, 0 in the first frame after enable, plus
                     one per frame modulo 256
[55:53]  MODE        FEC mode of this frame
[52:41]  ROWS        P of this frame, the mode table entry of MODE
[40]     REQ         A switch request of this direction is pending
[39]     REQ_ID      Toggles with every new request, holds its value when
                     REQ is 0
[38:36]  REQ_MODE    Requested mode, 0 when REQ is 0
[35:24]  REQ_ROWS    P of the requested mode, 0 when REQ is 0
[23:21]  CD          Frames left before the switch, 0 when no countdown runs
[20:19]  ACK         Answer to the request received: 0 none, 1 accept,
                     2 refuse
[18]     ACK_ID      REQ_ID of the request answered
[17:15]  ACK_MODE    REQ_MODE of the request answered
[14:8]   \-          Reserved
[7:0]    CRC         CRC-8 of bits 63 to 8
=======  ==========  =======================================================

The CRC-8 has the polynomial x^8 + x^2 + x + 1 and is preset to 0xFF. It is
computed over bits 63 to 8 in that order, with no reflection and no final
inversion. When ACK is 0, ACK_ID and ACK_MODE hold the last answer's values.

4.4 Data rows and row kinds
---------------------------

P is the payload row count of the frame's mode, 1 to D. Data row r (0 to
D-1) is a payload row when floor((r+1)P/D) > floor(rP/D), and an FEC row
otherwise. Data row D-1 is always a payload row. A payload row carries one
client beat. When the input FIFO is empty at a payload row, the row is sent
as an idle row of 0x00000000 on every lane. FEC rows are sent as 0.

``line_tx_kind_o`` names the kind of the row presented: 0 alignment,
1 marker, 2 overhead, 3 payload, 4 FEC and 5 idle. The receiver sees no
kind. An idle row is delivered by the far receiver as a payload beat of
zeros.

5. Transmitter
==============

5.1 Line output
---------------

While CTRL.TX_EN is 1, ``line_tx_valid_o`` is 1 and every transfer
(``line_tx_valid_o`` and ``line_tx_ready_i`` both 1) sends one row. The line
can take rows at any rate up to one per cycle, and ``line_tx_ready_i`` may
fall at any time. The presented row and its side band are held until they
are transferred.

When TX_EN is set, the transmitter starts at row 0 of a frame with FC = 0 in
the mode of START_MODE. When TX_EN is cleared, ``line_tx_valid_o`` is 0 from
the cycle after the write is served, a presented row is withdrawn without a
transfer, and the frame is abandoned.

5.2 Client input
----------------

The input FIFO holds ``InFifoDepth`` beats. ``s_axis_tready`` is a register
that is 1 while TX_EN is 1 and the FIFO will have room in the next cycle, so
the client may rely on it only as the usual AXI4-Stream ready. A payload row
takes the head beat of the FIFO when its row is presented. The client must
supply beats at the payload rate, because the transmitter never waits.

Every client beat accepted while TX_EN is 1 is sent in the next payload rows
in order, exactly once. When TX_EN is cleared, ``s_axis_tready`` is 0 from the
cycle after the write is served, and the beats in the FIFO, including one
transferred in the serve cycle, are discarded.

5.3 Frame fields
----------------

The overhead of a frame carries the mode and the protocol state of section 8
as they are in the cycle in which the frame's row 0 is transferred. A change
made in that cycle, by a register write or by a received frame, appears from
the next frame on. The frame's P is taken from the mode table in the same
cycle and cannot change during the frame, because the transmit mode is
protected (section 8.5).

6. Receiver
===========

6.1 Lane words and bit offset
-----------------------------

Each lane carries a bit stream. In a cycle with ``line_rx_valid_i[k]`` at 1,
the 32 bits of lane k are the next bits of its stream, the most significant
first. Lanes may have gaps at different times and may be permuted. A lane
frame may start at any bit of a received word. The window of a lane is its
previous and current received words, 64 bits. The word at bit offset o (0 to
31) is bits 63-o to 32-o of the window, so offset 0 is the previous word.
LANE_STATUS reports o for the lane's lock.

6.2 Lock
--------

Each physical lane runs the lock state machine below, once per received word.

==========  ===================================================================
State       Behaviour
==========  ===================================================================
HUNT        Every offset of the window is compared with the alignment
            pattern. The lowest offset with an exact match is taken, the
            word is row 0 of a lane frame, and the lane goes to VERIFY.
VERIFY      The words are counted from row 0. At the next row 0 the word at
            the offset is compared with the pattern. With at most 3 bit
            errors it is found, and after the second found pattern in a row
            the lane goes to LOCKED. A missing pattern returns it to HUNT.
LOCKED      A found pattern (at most 3 bit errors) clears the miss count.
            The fourth missing pattern in a row returns the lane to HUNT,
            counts a lock loss in LOCK_LOSSES and sets STATUS.LOCK_LOST.
==========  ===================================================================

After reset or enable the first received word only fills the window, so the
search starts with the second word. After a miss that returns the lane to
HUNT, the search starts with the next word, and the window that held the
missed row 0 is not searched. The offset of a new match applies from the word
after the matched row 0.

A locked lane reads its number from the marker at row 1 when LANE equals the
complement of LANE_N, also in a frame whose row 0 was missed. The first such
marker after lock sets the number. A different number replaces it only when
the agreeing markers of two consecutive frames name it, and a marker that
does not agree, or repeats the current number, cancels a pending change. The
number is cleared when the lane leaves LOCKED. LANE_STATUS.OFFSET keeps the
last offset found, also while hunting, and NUMBER reads 0 while no number is
known. Both read 0 after reset and after RX_EN is cleared.

6.3 Deskew
----------

The lanes qualify for alignment in every cycle in which every lane is locked
and the lane numbers are distinct and below L. An attempt starts in the first
cycle, from the one in which the lanes qualify, in which the last word that
every lane passed on before that cycle is of a row above ``DeskewDepth``/2.
When no such cycle has come by the cycle in which physical lane 0 passes on
its second row 0 word, counted from the first qualifying cycle after the
stores were last emptied, the attempt starts in that cycle instead. A skew
within the limit always gives the first kind of cycle before the second, so
only a skew above the limit starts an attempt at a row 0 of lane 0, and that
attempt ends in a skew error. From the cycle in which an attempt starts, each
lane writes its words into its own store of ``DeskewDepth`` words, starting
with its next row 0, which can be the word of that cycle. A skew within the
limit places the row 0 words of one frame on every lane within
``DeskewDepth``/2 words of each other, so the lanes of an attempt start in the
same frame. The skew of a lane is the number of words it has written before
the last lane writes its row 0. In the cycle after a lane has written more
than ``DeskewDepth``/2 words while another lane has not written its row 0, the
stores are emptied with any word of that cycle, SKEW_ERRORS increments and a
new attempt starts by the same rule from the next cycle. LANE_STATUS.SKEW then
shows ``DeskewDepth``/2 + 1 for the lanes that went over, and the words they
had written for the others. When the lanes stop qualifying before alignment,
the stores are emptied and nothing is counted, even in the cycle of a skew
error. Otherwise the lanes are aligned (RX_STATE.ALIGNED). From then on,
whenever every store holds a word, one word leaves each store in the same
cycle and the row is passed on in the order of the lane numbers.

The row 0 flag of every stored word comes from the lane's word count, never
from a pattern match. Alignment is lost when a row leaves with the row 0 flag
set on some lanes and not on others, when any lane leaves LOCKED or changes
its number, or when a word finds its store full, even in a cycle in which
the store is read. A row with unequal flags is not delivered. A loss increments
ALIGN_LOSSES, sets STATUS.ALIGN_LOST, ends the frame in progress without
delivering its remaining rows, and starts the alignment again.

Lane gaps are absorbed by the stores. The lanes must have the same average
word rate.

6.4 Frame checks
----------------

The receiver counts the rows of every aligned frame from its row 0 and makes
the following checks. Logical lane n is the lane whose number is n.

- Alignment word. At row 0, the word of every lane must differ from the
  pattern in at most 6 bits. A frame in which any lane misses it is dropped:
  none of its rows is delivered, DROPPED_FRAMES increments, STATUS.DROP_FRAME
  is set, and the next delivered beat carries the loss mark. The tolerance is
  wider than that of the lock (section 6.2), because one miss here costs a
  frame while a lock ends only after four. When the far transmitter restarts
  in mid-frame, the rows up to the next counted row 0 are delivered as rows
  of the frame in progress, without a mark. The frames after it are dropped
  by this check until the lanes lose lock, and delivery resumes after they
  lock again.
- BIP-8. At row 1 of frame F+1, the BIP and BIP_N fields of logical lane n
  are compared with the BIP-8 that the receiver computed over frame F of that
  lane. Either field differing increments BIP_ERRORS[n] once. The check runs
  only when frame F was received in the same alignment and had a mode.
- Overhead CRC. The overhead of every lane is checked. Every lane whose CRC
  fails increments CRC_ERRORS once.
- Frame counter. When the overhead of frame F is read (section 6.5) and an
  earlier frame of the same alignment was read, FC must equal the FC of the
  last read frame plus the frames received since, modulo 256. A difference
  increments FC_ERRORS, and the received FC is taken as the new reference.

6.5 Frame mode
--------------

An overhead is good when its CRC is correct. A good overhead confirms mode m
when its MODE is m and its ROWS equals the local mode table entry m, which
must not be 0. The overhead of a frame is read when the good overheads of at
least two lanes are equal in all 64 bits. The read overhead is that of the
agreeing pair with the lowest logical lane. Only a read overhead carries the
protocol fields to section 8.

The expected mode E of a frame is the mode of the previous frame, or the
scheduled mode of section 8.3 in the frame where a switch takes effect. The
mode of the frame is decided by the first rule below that applies.

=====  ==============================================  =====================
Rule   Condition                                       Frame mode
=====  ==============================================  =====================
1      E is known and a good overhead confirms E       E
2      The read overhead confirms m, m differs from E  m, and if E is known
       or E is unknown                                 MODE_MISMATCHES
                                                       increments and
                                                       STATUS.MISMATCH is
                                                       set
3      No overhead is good, E is known, and rule 3 is  E
       not held off
4      E is known                                      Unknown: dropped as in
                                                       section 6.4
5      E is unknown                                    None: not delivered,
                                                       not counted
=====  ==============================================  =====================

Rule 3 is held off while no schedule of section 8.3 exists and either an
accepted mode is held or no overhead with REQ = 0 has been read since reset
or since RX_EN was set. The far end may then be counting down, on an accept
that this end holds or on one that reset or the clearing of RX_EN has
cleared, and a frame without a good overhead could be its switch frame. Such
a frame is dropped by rule 4.

A frame dropped for its alignment word still has its overheads checked, so
its CRC errors are counted, its overhead can be read and its FC is checked.
Its mode is E, and it is counted as dropped only when E is known. After a
frame found unknown by rule 4, and after a loss of alignment, E is unknown,
so the next frame needs rule 2. After alignment,
the first frame with a mode is the first frame delivered, so the frames of a
far end that has just started are not delivered until two lanes agree on its
mode. RX_STATE gives the mode of the last decided frame.

6.6 Delivery
------------

The receiver delivers the data rows of every frame with a mode. With
CTRL.ALL_ROWS at 0 it delivers the payload rows of the frame's P as in
section 4.4. With ALL_ROWS at 1 it delivers every data row, each with its
kind. Each delivered row is one beat, lane k of the beat holding logical lane
k. The rows wait in the receiver until the frame's mode is decided, which
adds a fixed delay of a few cycles to every row. ALL_ROWS is read at the row
0 of each frame, so a write takes effect at a frame boundary.

7. Output stream
================

7.1 Output FIFO
---------------

Delivered rows are written into an output FIFO of ``OutFifoDepth`` beats that
drives ``m_axis``. The AXI4-Stream rules hold: a presented beat and its marks
stay until they are transferred. A row that finds the FIFO full is dropped,
DROPPED_ROWS increments, STATUS.OVERFLOW is set, and the next delivered beat
carries the loss mark. A dropped row that carried FIRST passes it on with
LOSS to the next row written, so FIRST stays on the first delivered beat of
the frame. The sink must take beats at the payload rate, and the FIFO covers
short stalls.

7.2 Latency and rate
--------------------

With every lane valid in every cycle and ``m_axis_tready`` at 1, a payload row
leaves on ``m_axis`` at most 16 cycles after the cycle in which the last bit
of that row's word on the latest lane is presented on ``line_rx_data_i``. With every lane
valid in every cycle, every row is received and the P payload beats of every
frame are delivered.

7.3 Beat marks
--------------

The following table gives the bits of ``m_axis_tuser``.

======  ======  ============================================================
Bits    Field   Meaning
======  ======  ============================================================
[0]     FIRST   First delivered beat of a frame
[1]     LOSS    First delivered beat after a loss: a dropped frame, a lost
                alignment or a dropped row
[2]     FEC     The row is an FEC row, only with ALL_ROWS at 1
[5:3]   MODE    Mode of the frame
======  ======  ============================================================

``m_axis_tlast`` is 1 on the beat of data row D-1, the last delivered beat of
a frame. A frame cut by a loss of alignment has no beat with
``m_axis_tlast``. LOSS is not set on the first beat after reset or after RX_EN
is set.

8. Hitless switching
====================

8.1 Request
-----------

A host switches the transmit direction to mode m by writing m to SWITCH. The
write is refused when any of the following holds in the cycle in which it is
served: TX_EN is 0, a request or countdown is running, entry m is 0, m is
the transmit mode, or the last request has not been answered. A request is
answered when a read overhead has carried ACK accept or refuse with ACK_ID
equal to its REQ_ID since it started. Because REQ_ID has one bit, a new
request could otherwise take a late answer to the request before the last
one. TX_STATE.ANSWERED shows the condition. A refused write is answered
with SLVERR, increments REFUSED_WRITES and sets STATUS.REFUSED.

An accepted write toggles REQ_ID and captures REQ_MODE = m and REQ_ROWS =
entry m. From the next frame on, every frame carries REQ = 1 with these
fields until the switch frame or the end of the request.

When the far end never reads the last request, setting TX_EN is the way out.
If the last request is unanswered when TX_EN is set, it counts as answered
from the first overhead read after the row 0 of the T-th frame sent since the
enable, where T is SWITCH_CFG.TIMEOUT in the cycle of the read. An overhead
read in the cycle of that row 0 transfer does not count. Clearing TX_EN again
before then starts the wait anew with the next enable, and an answer to the
request read meanwhile answers it as usual. The wait lets every frame of the
request before the last reach the far end and the far end's answer come back,
so the host must set T to at least the round trip of the link: the answer to
a frame must be read before the row 0 of the T-th frame after it is
transferred. With a smaller T every request times out.

Reset leaves the last request unanswered, because a request sent before the
reset can still be on the line or answered by the far end, and its REQ_ID is
not kept. TX_STATE.ANSWERED resets to 0, and until the wait of an enable ends
as above, no read overhead answers the request, whatever its ACK_ID. The first
request after a reset can therefore start only after the first overhead read
after the row 0 of the T-th frame sent since an enable.

The transmitter keeps the answer of the last read overhead (ACK, ACK_ID and
ACK_MODE). Reset sets it to none, and neither enable clears it. An answer
names a request when its ACK is accept or refuse and its ACK_ID and ACK_MODE
equal the request's REQ_ID and REQ_MODE. When a request starts while the
kept answer names it, that answer is stale, because the far end gave it to
an older request with the same REQ_ID. The request then ignores every answer
equal to the stale one in ACK, ACK_ID and ACK_MODE, for its countdown (section
8.3) and its end (section 8.4), until a read overhead carries a different
answer. That overhead and every later one are taken as usual. An answer that
is ignored still makes the request answered. An overhead read in the cycle in
which the SWITCH write is served is kept before the request starts.

8.2 Answer
----------

When a frame's overhead is read with REQ = 1, the receiver answers accept if
its own entry REQ_MODE is not 0 and equals REQ_ROWS, and refuse otherwise.
The answer (ACK, ACK_ID = REQ_ID, ACK_MODE = REQ_MODE) is sent in the
overhead of every frame of the local transmitter until it is replaced. After
an accept, the entry is protected as the accepted mode. The answer returns to
none, and the accepted mode is released, when two read overheads with REQ = 0
have arrived since the last one with REQ = 1. Frames whose overhead is not
read do not count. The accepted mode is also released when a frame is decided in it. The
accepted mode is the mode of the current answer, so a refuse releases it and
a new accept replaces it. A loss of alignment keeps the answer and the
accepted mode. In a read overhead with REQ = 0, REQ_ID, REQ_MODE and REQ_ROWS
are ignored, and with ACK = none, ACK_ID and ACK_MODE are ignored.

8.3 Countdown and schedule
--------------------------

When a read overhead carries an accept that names the running request, and
the request does not ignore it as stale (section 8.1), the countdown starts.
The next S frames carry CD = S, S-1 down to 1, still with REQ = 1, where S is
SWITCH_CFG.COUNTDOWN as it is when the countdown starts. The frame after the
one with CD = 1 is the switch frame: it is the first in mode m, carries REQ =
0 and CD = 0, increments TX_SWITCHES and sets STATUS.TX_SWITCH. A started
countdown cannot be cancelled, except by clearing TX_EN or by reset. An
answer whose ACK_ID or ACK_MODE differs from the running request is ignored.

When a read overhead carries CD = c above 0 and no schedule exists, the
receiver schedules a switch to REQ_MODE, c frames after this one, provided
that its entry REQ_MODE is not 0 and equals REQ_ROWS. Otherwise no schedule
is made, and the switch frame will be found unknown (rule 4 of section 6.5)
unless two lanes agree on its mode. A frame that takes its mode from the
schedule by rule 1 increments RX_SWITCHES and sets STATUS.RX_SWITCH. The
schedule is consumed by the switch frame, whatever its rule, and cancelled by
a loss of alignment.

8.4 End of a request
--------------------

A read overhead with a refuse that names the running request ends it,
unless the request ignores it as stale (section 8.1). So does the timeout:
when T frames (SWITCH_CFG.TIMEOUT) have been sent with REQ = 1 and no accept
has been taken before the row 0 of the next frame is transferred, that frame
carries REQ = 0. Either way FAILED_SWITCHES increments, STATUS.SWITCH_FAIL is
set and the transmit mode is unchanged. An accept for the request that
arrives after its end is ignored, and the next request carries the other
REQ_ID.

8.5 Mode table protection
-------------------------

An entry is protected while it is the transmit mode (TX_EN at 1), the
requested mode of a running request or countdown, the receive mode, the
scheduled mode or the accepted mode. An entry is also protected while the
receiver evaluates an overhead that names it in MODE or REQ_MODE, from the
cycle in which the entry is compared up to and including the cycle in which
the receive mode, answer, accepted mode and schedule that the overhead causes
are registered. A write to a protected entry is refused as in section 8.1. Every
other entry can be rewritten while traffic runs, with effect from the next
cycle. PROTECT shows the protected entries.

A write served in a cycle in which the same entry is compared is refused.
A write served before the comparison lands, and the comparison reads the new
value. Which cycle of a frame holds the comparison is not given, so a
testbench must accept a refused write in the cycles around the overhead rows
of a frame that names the entry.

9. Registers
============

9.1 Register map
----------------

The following table lists every register. Offsets are byte addresses.
Registers are 32 bits wide, and bits that no field occupies read 0 and are
ignored on write. Address bits 1 and 0 are ignored.

==========  ==============  ======  ==========  ===============================
Offset      Register        Access  Reset       Description
==========  ==============  ======  ==========  ===============================
0x00        ID              RO      0x4B46524D  Identification
0x04        CAP             RO      see 9.2     Build parameters
0x08        CTRL            RW      0x00000000  Enables and delivery setting
0x0C        CNT_CLEAR       WO      \-          Writing 1 clears every counter
0x10        START_MODE      RW      0x00000000  Mode of the first frame
0x14        SWITCH_CFG      RW      0x00001004  Countdown S and timeout T
0x18        SWITCH          WO      \-          Switch request, reads 0
0x1C        STATUS          W1C     0x00000000  Sticky status
0x20        IRQ_ENABLE      RW      0x00000000  Interrupt enable per STATUS bit
0x24        TX_STATE        RO      0x00000000  Transmit protocol state
0x28        RX_STATE        RO      0x00000000  Receive state
0x2C        PROTECT         RO      0x00000000  Protected table entries
0x30-0x4C   MODE_TABLE[m]   RW      0x00000000  P of mode m, 0 for empty
0x50-0x6C   LANE_STATUS[k]  RO      0x00000000  Physical lane k
0x70-0x8C   BIP_ERRORS[n]   RO      0x00000000  BIP errors of logical lane n
0x90-0xAC   LOCK_LOSSES[k]  RO      0x00000000  Lock losses of physical lane k
0xB0        CRC_ERRORS      RO      0x00000000  Overheads with a bad CRC
0xB4        FC_ERRORS       RO      0x00000000  Frame counter errors
0xB8        SKEW_ERRORS     RO      0x00000000  Skews above the limit
0xBC        ALIGN_LOSSES    RO      0x00000000  Alignments lost
0xC0        MISMATCHES      RO      0x00000000  Mode mismatches
0xC4        DROPPED_FRAMES  RO      0x00000000  Frames dropped
0xC8        TX_SWITCHES     RO      0x00000000  Transmit switches done
0xCC        RX_SWITCHES     RO      0x00000000  Scheduled receive switches
0xD0        FAILED_SWITCH   RO      0x00000000  Requests ended by refuse or
                                                timeout
0xD4        UNDERRUN_ROWS   RO      0x00000000  Idle rows sent
0xD8        DROPPED_ROWS    RO      0x00000000  Rows dropped at a full FIFO
0xDC        REFUSED_WRITES  RO      0x00000000  Writes refused
==========  ==============  ======  ==========  ===============================

The arrays have eight registers each, at a stride of 4. The registers of lanes
at or above L read 0. Every other address is unmapped.

9.2 Fields
----------

The following table gives the fields of the registers that have more than one
or that restrict a written value.

==============  =======  ============  ======================================
Register        Bits     Field         Description
==============  =======  ============  ======================================
CAP             [12:0]   FRAME_WORDS   M
CAP             [16:13]  LANES         L
CAP             [20:17]  DESKEW_LOG    log2 of ``DeskewDepth``
CAP             [24:21]  IN_FIFO_LOG   log2 of ``InFifoDepth``
CAP             [28:25]  OUT_FIFO_LOG  log2 of ``OutFifoDepth``
CTRL            [0]      TX_EN         Transmit enable
CTRL            [1]      RX_EN         Receive enable
CTRL            [2]      ALL_ROWS      Deliver every data row
CNT_CLEAR       [0]      CLEAR         Writing 1 clears every counter
START_MODE      [2:0]    MODE          Mode when TX_EN is set
SWITCH_CFG      [2:0]    COUNTDOWN     S, 1 to 7
SWITCH_CFG      [15:8]   TIMEOUT       T in frames, 1 to 255
SWITCH          [2:0]    MODE          Requested mode m
STATUS          [0]      LOCK_LOST     A lane left LOCKED
STATUS          [1]      ALIGN_LOST    Alignment lost
STATUS          [2]      MISMATCH      Mode mismatch
STATUS          [3]      UNDERRUN      Idle row sent
STATUS          [4]      OVERFLOW      Row dropped at a full output FIFO
STATUS          [5]      TX_SWITCH     Transmit switch done
STATUS          [6]      RX_SWITCH     Scheduled receive switch done
STATUS          [7]      SWITCH_FAIL   Request refused or timed out
STATUS          [8]      REFUSED       Write refused
STATUS          [9]      DROP_FRAME    Frame dropped
IRQ_ENABLE      [9:0]    ENABLE        One enable per STATUS bit
TX_STATE        [2:0]    TX_MODE       Transmit mode
TX_STATE        [5:4]    STATE         0 idle, 1 request, 2 countdown
TX_STATE        [10:8]   REQ_MODE      Mode of the running request
TX_STATE        [11]     REQ_ID        REQ_ID of the last request
TX_STATE        [14:12]  CD            CD of the next frame, 1 until the
                                       switch frame starts
TX_STATE        [15]     ANSWERED      The last request was answered
RX_STATE        [2:0]    RX_MODE       Mode of the last decided frame
RX_STATE        [3]      MODE_VALID    RX_MODE is known
RX_STATE        [4]      ALIGNED       Lanes aligned
RX_STATE        [10:8]   SCHED_MODE    Scheduled mode
RX_STATE        [11]     SCHED_VALID   A schedule exists
RX_STATE        [14:12]  ACCEPT_MODE   Accepted mode
RX_STATE        [15]     ACCEPT_VALID  An accepted mode is protected
RX_STATE        [17:16]  ANSWER        ACK that the transmitter sends
PROTECT         [7:0]    ENTRIES       One bit per protected entry
MODE_TABLE[m]   [11:0]   ROWS          P, 0 or 1 to D
LANE_STATUS[k]  [1:0]    STATE         0 HUNT, 1 VERIFY, 2 LOCKED
LANE_STATUS[k]  [2]      NUMBER_VALID  A lane number is known
LANE_STATUS[k]  [15:8]   NUMBER        Lane number from the marker
LANE_STATUS[k]  [20:16]  OFFSET        Bit offset o
LANE_STATUS[k]  [31:24]  SKEW          Skew in words of the last alignment
==============  =======  ============  ======================================

The CAP register reads 0x066E8400 in the default build.

9.3 Write rules
---------------

The following table gives the writes that are refused. A refused write is
answered with SLVERR, changes nothing, increments REFUSED_WRITES and sets
STATUS.REFUSED.

==============  =============================================================
Register        Refused when
==============  =============================================================
CTRL            TX_EN goes from 0 to 1 while entry START_MODE is 0
SWITCH_CFG      COUNTDOWN or TIMEOUT is 0
SWITCH          Section 8.1
MODE_TABLE[m]   Entry m is protected (section 8.5), or the value is above D
==============  =============================================================

A write to START_MODE while TX_EN is 1 takes effect at the next enable. A
write of SWITCH_CFG takes effect for the next countdown, the next timeout
check and the next read that may end the wait after an enable (section 8.1).

9.4 Counters
------------

The counters are 16 bits wide, saturate at 65,535 and never wrap. They are
cleared by reset and by CNT_CLEAR, not by the enables. An event is counted
within 24 cycles of the event, and the order between a read and that
increment is free. The same margin holds for the STATUS bit of an event.

9.5 Access rules
----------------

The following table gives the response to each access that is not a plain
read or write of a mapped register.

==================  ======  ==================================================
Access              Resp    Effect
==================  ======  ==================================================
Unmapped read       SLVERR  Read data 0
Unmapped write      SLVERR  None, not counted as refused
RO register write   OKAY    Ignored
WO register read    OKAY    Read data 0
==================  ======  ==================================================

The write strobes are ignored, so every write writes all 32 bits.

10. Interrupt
=============

The STATUS bits are sticky and are cleared by writing 1. ``irq_o`` is 1 while
any STATUS bit and its IRQ_ENABLE bit are both 1. It changes one cycle after
the first cycle in which a read returns the changed STATUS or IRQ_ENABLE.

11. Enables and reset
=====================

11.1 Enables
------------

The following table gives what clearing each enable does. Setting an enable
starts the direction from its reset state.

========  ====================================================================
Enable    Effect of clearing it
========  ====================================================================
TX_EN     ``line_tx_valid_o`` and ``s_axis_tready`` are 0 from the next
          cycle. The input FIFO is emptied. A running request or countdown
          ends with no event. REQ_ID keeps its value.
RX_EN     Every lane returns to HUNT, and the deskew stores, LANE_STATUS, the
          frame in progress, the receive mode, the answer, the accepted mode
          and the schedule are cleared, with no loss counted. Received words are
          ignored while RX_EN is 0. The output FIFO is emptied, except the
          beat presented on ``m_axis`` in the first cycle with RX_EN at 0,
          which stays until it is transferred.
========  ====================================================================

11.2 Reset
----------

Reset clears every state of both directions, the counters, STATUS and
IRQ_ENABLE, and sets every register to its reset value. The last request is
left unanswered (section 8.1). While ``rst_ni`` is
low every ready and valid output and ``irq_o`` are 0, so no port accepts a
transfer in reset. ``rst_ni`` must be held low for at least one rising edge of
``clk_i``.

The first rising edge of ``clk_i`` with ``rst_ni`` high is edge 1. The AXI4-Lite
readies rise after edge 1, so a request presented from the release is
accepted at edge 2. ``s_axis_tready`` and ``line_tx_valid_o`` stay 0 until
TX_EN is set, and the lanes are ignored until RX_EN is set.

12. Concurrent requests
=======================

The following table gives the outcome wherever two requests meet on one
address or resource. The AXI4-Lite slave serves one access at a time. An
access is served in the cycle before its response is valid. A read returns the
state of that cycle, and a write changes the state from the next cycle on.
Where the order is free, either outcome can be seen and a testbench must
accept both.

===============  ===============================  ============================
Resource         Requests                         Outcome
===============  ===============================  ============================
AXI4-Lite slave  Read and write presented in the  The write is served first
                 same cycle
Mode table       Write and a comparison of the    Section 8.5
                 same entry
Switch state     SWITCH write served in the       The request starts with the
                 cycle of a row 0 transfer        next frame
Switch state     SWITCH write during a request    Refused
                 or countdown
Switch state     SWITCH write served in the       The answer of the overhead
                 cycle in which an overhead is    is kept first, and the
                 read                             request cannot take it
                                                  (section 8.1)
Switch state     Overhead read in the cycle of    The read does not end the
                 the row 0 transfer that ends     wait (section 8.1)
                 the wait after TX_EN is set
STATUS           Event and write of 1 to the      The set wins and the bit
                 same bit in one cycle            stays 1
Counter          Read during an increment         Order free
Counter          CNT_CLEAR and an increment in    The clear wins and the event
                 one cycle                        is not counted
CTRL             TX_EN cleared in the cycle of a  The beat is accepted and
                 client transfer                  discarded
CTRL             RX_EN cleared in the cycle of    The beat is transferred
                 an output transfer
===============  ===============================  ============================

13. Performance targets
=======================

The following table gives the targets of the design. They are requirements,
not measured results.

==============  ===========================================================
Target          Value and condition
==============  ===========================================================
Clock           320 MHz
Rate            At L = 4 and M = 1,024 with every lane valid in every cycle,
                P beats delivered per frame and P beats taken per frame with
                no idle row, for P = 1,020, 765 and 127
Latency         At most 16 cycles, section 7.2
Lock            From any bit offset, lane order and skew up to
                ``DeskewDepth``/2 words, with per-lane gaps, the first payload
                beat leaves within 5 frame periods of the lanes starting
Line errors     At a bit error ratio of 1e-2 on every lane, 1,000 frames
                with no lock, alignment or frame lost and none parsed in a
                wrong mode
Switching       200 switches between random loaded modes, both directions at
                once with random S, with no beat lost, duplicated or
                reordered, no lock lost and no idle row
Cells           At most 25,000 standard cells in the default build, memory
                macros counted apart
==============  ===========================================================
