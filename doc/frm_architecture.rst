===============================
Kinvara-FRM Architecture
===============================

1. Design
=========

Kinvara-FRM is a transport framer for the line side of a coherent modem. The
transmitter maps a constant-rate client stream into frames spread over L
lanes, and the receiver finds the frame on every lane, removes the skew
between the lanes, restores their order and delivers the client stream. Every
frame has room for the parity rows of an FEC code whose encoder and decoder
sit outside the block. The amount of room is the FEC mode, and the mode can be
changed while traffic runs, with no client beat lost, repeated or reordered.

Both directions sit in one block because the switching protocol couples them.
A switch of the direction from this end to the far end is requested in the
overhead of the frames that this end sends and answered in the frames that
come back, so each end's receiver feeds its own transmitter. The ports,
registers, frame format and protocol are given in the Kinvara-FRM Interface
Specification. This document gives the structure behind them.

The block has one clock at 320 MHz and one active-low asynchronous reset.
Control flops are reset, and datapath registers carry no reset.

2. Configuration
================

One configuration struct ``kvr_frm_cfg_t`` sizes the block. The following
table gives the builds that are tested.

==================  =======  ============================================
Field               Default  Tested values
==================  =======  ============================================
``NumLanes``        4        2, 4, 8
``LaneFrameWords``  1,024    256, 1,024, 4,096
``DeskewDepth``     128      64 with M = 256, 128 with M = 1,024 and 4,096
``InFifoDepth``     8        8
``OutFifoDepth``    8        8
==================  =======  ============================================

M must be at least four times ``DeskewDepth``, so an alignment row can be
paired across lanes without doubt. The largest skew removed is
``DeskewDepth``/2 words, 64 words or 200 ns in the default build.

3. Units
========

The following table lists the units, what each does and the state it owns.
Units exchange request and response structs that are type parameters of the
receiving unit, declared once by ``KVR_FRM_TYPEDEF_ALL``.

====================  ===================================  =====================
Unit                  Function                             State
====================  ===================================  =====================
``kvr_frm_top``       Instances and wiring                 None
``kvr_frm_csr``       AXI4-Lite slave, registers, mode     Registers, mode
                      table and its protection, counters,  table, counters
                      interrupt
``kvr_frm_tx``        Input FIFO, row sequencer, payload   Input FIFO, row and
                      accumulator, markers with BIP-8,     frame counters, BIP
                      overhead with CRC-8, line register   accumulators
``kvr_frm_switch``    Request, answer, countdown, timeout  Protocol state
                      and receive schedule
``kvr_frm_lane``      Offset search, realignment, lock     Lock state, offset,
                      state machine, lane number           word position
``kvr_frm_deskew``    Deskew stores, skew measurement,     Stores, pointers,
                      alignment check, reorder             lane map
``kvr_frm_deframe``   Row counter, frame checks, CRC and   Frame state, modes,
                      mode decision, payload accumulator   BIP accumulators
``kvr_frm_egress``    Output FIFO and ``m_axis``           Output FIFO
====================  ===================================  =====================

4. Transmit path
================

The row sequencer advances one row per line transfer. At row 0 it takes the
frame's mode and the protocol fields from the switch unit, reads P from the
mode table and starts the payload accumulator. The accumulator adds P to a
running sum at every data row and marks a payload row whenever the sum
reaches D, which gives the rule of the interface specification without a
divider. A payload row takes the head beat of the input FIFO, or an idle row
when the FIFO is empty. The markers carry the BIP-8 accumulated over the
previous frame, and the overhead CRC-8 is a parallel XOR network over the 56
covered bits. Both are prepared while row 0 and row 1 are on the line, so the
line can take a row in every cycle.

The input FIFO sits behind a registered ``s_axis_tready``. Its depth covers
the ready's delay and the gaps of the client, which must supply beats at the
payload rate because the line never waits.

5. Receive path
===============

5.1 Lanes
---------

Each lane keeps its previous word and searches the 64-bit window for the
alignment pattern at all 32 offsets, exactly, while it hunts. The match and
the lowest matching offset are registered, and the lane then realigns every
word to that offset and counts words modulo M. While the lane verifies or is
locked, only the word at the expected row 0 is compared, with a population
count of its differences from the pattern and a tolerance of 3 bits. Four
misses in a row end a lock. The row-0 flag that goes with every word comes
from the word count, never from a match, so an errored pattern cannot
misplace a row.

5.2 Deskew
----------

Every lane has a store of ``DeskewDepth`` words and the row-0 flag in one 1R1W
register-file macro behind the project's RAM wrapper. A small counter per lane
holds the row of the lane's last word, saturating just above
``DeskewDepth``/2. Once every lane is locked with distinct numbers below L, an
attempt waits until every counter is above ``DeskewDepth``/2, and each lane
then starts writing at its next row 0. A legal skew keeps the row 0 words of
one frame within ``DeskewDepth``/2 words of each other, so at that point no
lane can be at the row 0 of a frame that another lane has not begun, and the
lanes of an attempt start in the same frame. With a legal skew the wait
lasts at most ``DeskewDepth`` + 1 words and always ends before the row 0 of the
next frame, so an attempt aligns on the first frame whose row 0 words all
arrive after the lanes are ready, and the wait adds no frame to the lock time.
A skew above the limit can keep some lane at or below ``DeskewDepth``/2 in
every cycle (eight lanes spread evenly over a frame of at most 4 x
``DeskewDepth`` + 8 words). A one-bit count of the row 0 words of physical
lane 0 therefore starts the attempt at lane 0's second row 0 after the lanes
qualify. A legal skew always ends the wait within that frame of lane 0, so
only an illegal skew starts an attempt this way, and the attempt ends in a
skew error. When the last
lane's row 0 has been written, the skew of every lane is its write count, and
a skew above the limit is counted and a new attempt made. Otherwise the stores
are read together whenever every store holds a word, and a registered lane map
puts the words in logical order. Every row that leaves must have the same
row-0 flag on all lanes, or alignment is lost.

5.3 Deframing
-------------

The deframer counts rows from the aligned row 0 and makes the checks of the
interface specification: the alignment word on every lane at row 0, the BIP-8
per logical lane, the CRC of every lane's overhead and the frame counter. The
alignment word is checked with a population count like the lane's, but with
the wider tolerance of the frame check, because one errored word drops a whole
frame while a lock needs four misses in a row. The mode decision needs the
overhead of all lanes, so every row passes through a short delay line, and the
frame's mode is known before its first data row leaves the delay line. The
payload accumulator then marks each data row, and the payload rows, or every
data row in the every-row setting, go to the egress unit with their marks.

The table entries named by the overheads under evaluation are reported to
the CSR as being checked, from the cycle in which they are compared until the
decision takes effect. The CSR refuses writes to them, so a write and a
comparison of the same entry cannot split.

5.4 Egress
----------

The output FIFO holds ``OutFifoDepth`` beats in flops and drives ``m_axis``.
A row that finds it full is dropped and counted, and the next delivered beat
carries the loss mark.

6. Switching protocol
=====================

The switch unit holds both halves of the protocol. The transmit half runs a
request from an accepted SWITCH write, counts the frames sent with the
request for the timeout, and starts the countdown when an accept of the
current ``REQ_ID`` arrives. The receive half answers the far end's request,
holds the accepted mode, and turns a read countdown into a schedule that the
deframer takes as the expected mode of the switch frame. It also tells the
deframer to hold rule 3 off while the far end may be counting down without a
schedule here, that is while an accepted mode is held, or from reset or the
setting of RX_EN until an overhead with REQ = 0 is read. A mode number is
tied to its P by the ``ROWS`` and ``REQ_ROWS`` fields, so a rewritten entry
can never be taken with a stale P. The protocol was model-checked before its
RTL was written, as section 8 describes.

The transmit half also guards against answers to older requests, because
``REQ_ID`` has one bit. It keeps the answer of the last read overhead in six
flops, and a request that starts while that answer names it ignores the
answer until the far end sends a different one. After an enable with the
last request unanswered, the timeout counter, idle between requests, counts
the frames sent, and the first read after T frames marks the request
answered. Reset leaves the last request unanswered in the same wait, and a
flop that is set by the first request after the reset keeps the answers
that name the reset value of ``REQ_ID`` from ending it, because the
``REQ_ID`` of the request before the reset is lost.

7. Memories
===========

The following table lists the memories at the default build.

==============  ================================  ==========================
Memory          Organization                      Access per cycle
==============  ================================  ==========================
Deskew store    One per lane, ``DeskewDepth``     One write per lane, one
                words of 33 bits, register-file   common read
                macro
Input FIFO      ``InFifoDepth`` beats, flops      One write, one read
Output FIFO     ``OutFifoDepth`` beats, flops     One write, one read
Mode table      Eight 12-bit entries, flops in    Read by the transmitter,
                the CSR                           the deframer and the
                                                  switch unit
==============  ================================  ==========================

8. Protocol models
==================

``make model`` runs two Murphi models with rumur, outside CI. The first has
both ends exchanging frames whose overhead is read or unreadable, with loss of
alignment, a transmitter restart and host requests at both ends, at S = 2 and
T = 3. The second runs the table write path against the receiver's checks,
the transmitter's request read and its intake of answers, cycle by cycle,
with TX_EN cleared and set. What they cover and leave out is given in the
Kinvara-FRM Design Review.
