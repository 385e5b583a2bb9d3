.. ----------------------------------------------------------------------------
.. architecture.rst : Kinvara-LDPC microarchitecture
.. ----------------------------------------------------------------------------

==========================
Kinvara-LDPC Architecture
==========================

1. Design
=========

Kinvara-LDPC decodes quasi-cyclic LDPC codes with a layered, weighted min-sum
schedule. One base-graph edge (one circulant) is processed per cycle across Z
lanes, so a layer of degree d takes d cycles to read and d cycles to write
back. The write-back of one layer overlaps the reads of the next ones, and a
per-column scoreboard holds back any read of a column whose update is still in
flight.

The datapath is one loop around the APP memory. A column is read, rotated by
``kvr_rot`` into the lane order of the current layer, turned into
variable-to-check (V2C) messages and two-minimum state by ``kvr_cnu``, and
written back in the rotation in which it was read. Each column therefore stays
in the rotation of its last writer, and only the shift difference between
successive visits is applied. No reverse network is needed. The same rotator
takes every column back to natural order in a final pass at the end of a frame.

The block has one clock (``clk_i``) and one active-low reset (``rst_ni``).
Control flops reset asynchronously, and datapath registers carry no reset. The
integrator releases ``rst_ni`` synchronously to ``clk_i``, as AXI requires of
ARESETn. The block therefore has no synchronizer.

The following table lists the units and the state that each one owns.

==============  ======================================  =======================
Unit            Function                                State it owns
==============  ======================================  =======================
``kvr_top``     Instances, APP memory, APP write-data   APP memory
                select
``kvr_csr``     AXI4-Lite slave, registers, job queue,  Job queue, profile
                reload refusal, counters, interrupt     descriptors, counters,
                                                        interrupt status
``kvr_ingest``  Input unpacking, 6-bit saturation,      Channel slots, column
                column assembly, length errors          register
``kvr_sched``   Frame and iteration control, edge       Edge table, scoreboard,
                fetch, layer slots, scoreboard, early   rotation state,
                termination, copy and final pass        write-order lists
``kvr_wram``    Weight and offset memory, weight        Weight memory, word
                streams, host read-modify-write         FIFOs, write banks
``kvr_rot``     Cyclic rotation of Z lanes for any      Pipeline registers only
                legal Z
``kvr_cnu``     V2C subtraction, two-minimum,           V2C buffer, sign memory,
                weighted output, APP update, layer      old and slot record
                check, decision flips                   memories
``kvr_egress``  Hard decisions, bits-changed count,     Decision buffer
                output packing, status beat
==============  ======================================  =======================

Units exchange request and response structs that the receiving unit takes as
type parameters. All sizes come from the one configuration struct
``kvr_cfg_t``.

2. Configuration
================

The fields of ``kvr_cfg_t``, their defaults and the tested values are given in
the Kinvara-LDPC Interface Specification, section 3. ``kvr_pkg`` builds the
default configuration ``KvrDefaultCfg`` from the defines ``KVR_ZMAX``,
``KVR_APP_WIDTH`` and ``KVR_WEIGHT_WIDTH``. The parameter builds, the synthesis
build (ZMax 128) and the layout build (ZMax 32) set these defines and share one
source and one SDC.

The following table gives the widths that ``kvr_pkg`` derives from the
configuration, with their values in the default build.

=============  ==========================  =======  ===========================
Function       Definition                  Default  Used for
=============  ==========================  =======  ===========================
``z_w``        clog2(ZMax + 1)             8        Run-time Z
``shift_w``    clog2(ZMax)                 7        Shift, rotation, delta
``col_w``      clog2(MaxCols)              6        Column
``layer_w``    clog2(MaxLayers)            4        Layer index
``pos_w``      clog2(MaxDegree)            5        Read position, write order
``edge_w``     clog2(MaxEdges)             9        Edge table index
``iter_w``     clog2(MaxIter)              5        Iteration
``rec_w``      2 * (AppWidth - 1) + pos_w  19       min1, min2 and idx per lane
=============  ==========================  =======  ===========================

A weight has WeightWidth bits, of which WeightWidth - 1 are fractional. A
weight of 1.0 therefore exists at every width.

3. Arithmetic
=============

The arithmetic is specified in the Kinvara-LDPC Interface Specification,
section 8. The following table gives the widths of the quantities that the
datapath carries.

=================  =========================  ==============================
Quantity           Width                      Range
=================  =========================  ==============================
Channel LLR        6                          -32 to 31
APP                AppWidth                   -(2^(A-1)-1) to 2^(A-1)-1
V2C                AppWidth                   As APP
Minimum m          AppWidth - 1               0 to 2^(A-1)-1
C2V                Sign and 5-bit magnitude   -31 to 31
Weight             WeightWidth                0 to 2 - 2^-(WeightWidth-1)
Offset             3                          0 to 7
=================  =========================  ==============================

The stored record of a layer is min1, min2 and idx per lane (raw, unweighted
magnitudes) and one C2V sign per edge and lane. The old C2V of an edge is
rebuilt from that record with the weight and offset of the previous iteration,
so no C2V value is stored. The weight is common to all lanes of an edge. It is
recoded once per edge, outside the lanes, into at most
ceil(WeightWidth / 2) + 1 signed power-of-two terms, and each lane forms w * m
with a few adders and term selects.

A column held in rotation r stores natural bit (j + r) mod Z in lane j. Reading
it for a circulant of shift s applies the rotation δ = (s - r) mod Z, so lane i
receives natural bit (i + s) mod Z, and the write-back leaves the column in
rotation s. The final pass applies δ = (Z - r) mod Z. The copy of a new frame
clears the rotation of every column it writes.

``kvr_rot`` computes out[i] = in[(i + δ) mod Z] for i < Z, and no modulo or
divide is applied to a signal. The shift is split as δ = 8q + f. Because Z is a
multiple of 8, one fine rotation by f over all ZMax lanes is shared by two
coarse rotations modulo ZMax, a direct one by 8q and a wrap one by 8q - Z. Lane
i takes the direct result when i + δ < Z and the wrap result otherwise. Each
level of the three rotations selects one of the shifts 0, 1 and 2 times a power
of three, and the last level of the wrap rotation is merged into the per-lane
select.

4. Decoding schedule
====================

4.1 Edge table and layer slots
------------------------------

A profile is a contiguous range of the 512-entry edge table, listed layer by
layer, and the entries of a layer are in read order. Each entry holds the
column, the shift, a last-in-layer flag and a write-order index. Entry k of a
layer gives, in its write-order index, the read position that is written back
at step k. Read order and write order are independent permutations chosen by
the host. ``kvr_sched`` fetches the running frame's range sequentially into a
small FIFO ahead of issue and wraps at the end of the range into the next
iteration.

A layer in flight occupies one of three layer slots from its first read to its
last write. A slot owns one bank of the V2C buffer, one bank of the write-side
weights, both indexed by read position, one slot record and one write-order
list in step order. Each V2C buffer entry carries the column and shift of its
edge beside the lane data, so a write step reads the write-order list at step
k, then the V2C buffer and the weight bank at that position, and no array needs
two reads in one cycle. A layer starts reading only when a slot is free.

A slot must not be handed to a new layer while write steps of its old layer are
still between W0 and W3. The scoreboard records the owning slot of each pending
column, so the new layer would find its own slot on a column that the old layer
still has to write and would read it without stalling. ``kvr_sched``
therefore hands a slot over only after the old layer's last W3.

4.2 Pipeline
------------

The following table gives the stage plan at 320 MHz. The exact cycle contract
between the units is section 5. Work can move between stages, but the
read-to-write latency Λ must stay at 9 cycles or less. Λ is counted from R0 of
a layer's last read to W3 of the layer's first write step.

=====  ============================================  ========================================
Stage  Read side (one edge per cycle)                Write side (one step per cycle)
=====  ============================================  ========================================
0      Scoreboard check, rotation δ, APP read,       Write-order list, V2C buffer and slot
       weight stream                                 record read, weight bank read
1      APP data into the rotator, iteration t-1      V2C data, magnitude select, iteration t
       weight, read-side recoding                    weighting
2      Rotator first half, old record read           Rounding, offset, sign, sign memory
                                                     write
3      Rotator second half, sign memory read, old    APP write, pending clear, rotation
       C2V weighting, rounding and offset            update
4      V2C subtraction, check parity, old hard       Flip report (one cycle later)
       decision
5      Two-minimum update, V2C buffer write, record
       memories write after the last edge
F      Check report (two cycles later)
=====  ============================================  ========================================

The first write step of a layer enters W0 no earlier than the layer's finalize
cycle F, which is six cycles after its last R0. With a free write side, Λ is
therefore 9 cycles.

4.3 Scoreboard and ordering
---------------------------

Each column has a pending bit and the slot number of its pending writer. A read
of column c sets pending[c], and the APP write of c in W3 clears it. A read of
c stalls while pending[c] is held by another slot, and passes the check at the
earliest in the cycle after the APP write, reading the written value. A read of
c whose own slot already holds pending[c] is a repeated column in one layer,
which is a profile error. The read proceeds without stalling and the job is
flagged, so the scoreboard never waits on itself.

Write-backs run in layer order, one layer at a time, so the APP memory sees
every column's writes in visit order. A layer's records are written in R5 of
its last edge, before its first APP write, and are read at every edge of its
next visit. Together with the scoreboard this guarantees that a layer's next
visit sees its own record, its signs and every column update of the previous
visit, also in a code of one layer. The rotation state r[c] is updated at the
APP write, not at the read, so a layer whose write-back is cancelled leaves no
trace.

Two profile errors would let a layer read an old record or a sign entry that
an older layer still writes, so ``kvr_sched`` starts such a layer only when
every layer slot is free. In a range of more than MaxLayers layers, every layer
from MaxLayers - 1 on uses the old record and the sign entries of layer
MaxLayers - 1, and a layer waits when the layer before it in the same
iteration had the same number. A repeated column is cleared from the
scoreboard by its first write step, so the next visit of its layer could read
a sign before the later step has written it. After a read of a repeated
column, or a layer whose write order is not a permutation, every later layer
of the frame waits in the same way. A profile without errors never meets
either wait, so its throughput is unchanged.

A column that layer L writes at step k and a later layer reads at position j
stalls that read unless j comes at least Λ + 1 + k cycles after L's last read.
This holds for the next layer and for the one after it, whose reads overlap L's
write-back too. The edge order recommended in the Kinvara-LDPC Interface
Specification, section 7.3, follows from this rule, and the test code generator
applies it. The scoreboard rule is proved by k-induction for every state of a
decode in a reduced build (ZMax 16, four columns, degree 4), as the
Kinvara-LDPC Test Plan, section 2.3, describes.

4.4 Early termination
---------------------

During the read of a layer every lane XORs the hard decisions it receives,
which is the layer's check under the current APP. During write-back every lane
compares the new hard decision with the old one, which is carried as one extra
bit per lane in the V2C buffer. An iteration converges when all checks of all
its layers held and no decision changed in any of its write-backs. Because the
scoreboard orders every read after the previous write of the same column, no
decision change means that every read of the iteration saw the final decisions.

The verdict is known a few cycles after the iteration's last write-back ends,
when its last flip report has arrived. With ET_EN the reads of the next
iteration's first layers can already have started, so their write-back is held
until the verdict, and no layer of iteration t+2 starts reading before the
verdict of iteration t. This matters only for codes of one or two layers. If
the iteration converged, every layer in flight beyond iteration t is discarded,
including one stalled at its first read. Their pending bits are cleared and
their APP, sign and rotation writes never happen, so the APP memory holds
exactly the converged decisions. Reads already issued for a discarded layer
still flow through ``kvr_cnu`` without effect. No read of an iteration at or
beyond the cap is issued.

5. Unit interfaces and timing
=============================

Every type named below is declared by the ``KVR_TYPEDEF_ALL`` macro of
``kvr_typedef.svh`` from the one ``kvr_cfg_t`` of the build, and every unit
takes it as a type parameter. Stage names count clock cycles. R0 is the cycle
in which a decode read is issued, and W0 the cycle in which a write step is
issued. A struct "in R0" is driven by a register of its producer during that
cycle, and the consumer samples it at the end of the cycle. RAM wrappers take
address and enable in one cycle and return read data in the next one.

5.1 Read side
-------------

The following table gives what travels with one decode read (a
``kvr_rd_edge_t`` with ``valid`` set and ``fin`` clear).

=====  ===========================================  ===========================
Stage  Producer and signal                          Consumers
=====  ===========================================  ===========================
R0     ``kvr_sched`` drives ``rd_edge``             APP read address (``col``),
                                                    ``kvr_cnu`` control pipeline,
                                                    ``kvr_wram`` read stream,
                                                    ``kvr_egress`` (final pass)
R1     APP memory read data, ``kvr_wram`` drives    ``kvr_rot`` request
       ``rd_wt`` (iteration t-1 weight of the       (data, ``delta``, ``z``),
       edge)                                        ``kvr_cnu``
R4     ``kvr_rot`` output (three cycles after R1)   ``kvr_cnu`` V2C subtraction
R5     ``kvr_cnu`` two-minimum update               accumulator
F      cycle after R5 of the last edge, finalize    check report
=====  ===========================================  ===========================

``kvr_cnu`` reads the old record of the layer (min1, min2 and idx of
iteration t-1) from its per-layer record memory in R2 of every edge, and the
C2V sign of the edge from the sign memory at address ``layer * 32 + pos`` in
R3. No lane register holds a record on the read side. With ``iter0`` set the
weight and offset are forced to zero, so the old C2V is zero. The old hard
decision that goes into the V2C buffer is the sign of the rotated APP value in
R4.

A final-pass read (``valid`` and ``fin`` both set) uses the same APP read
port and rotator. ``kvr_cnu`` and ``kvr_wram`` ignore it, and ``kvr_egress``
takes the rotated column in R4 and pipelines ``col`` and ``last`` itself.

5.2 Write side
--------------

The following table gives what travels with one write step.

=====  ===========================================  ===========================
Stage  Producer and signal                          Consumers
=====  ===========================================  ===========================
W0     ``kvr_sched`` drives ``wr_step`` with the    ``kvr_cnu`` V2C buffer and
       read position ``pos`` from the write-order   slot record read,
       list                                         ``kvr_wram`` write bank
W1     ``kvr_wram`` drives ``wr_wt`` (iteration t)  ``kvr_cnu``
W2     ``kvr_cnu`` C2V signs                        sign memory write
W3     ``kvr_cnu`` drives ``wb`` (column, shift,    APP write, ``kvr_sched``
       new APP column)                              pending clear and rotation
                                                    update
=====  ===========================================  ===========================

The first write step of a layer enters W0 no earlier than its finalize cycle
F, which is six cycles after the layer's last R0. The read-to-write latency Λ
is therefore nine cycles when the write side is free. A read of a column
written in W3 of cycle c passes the scoreboard in R0 of cycle c+1 at the
earliest and reads the new value.

The write side of a layer needs the finalized record (min1, min2, idx and the
sign product of the layer). ``kvr_cnu`` writes it in R5 of the layer's last
edge, from the accumulator's next value, into a three-entry slot record memory
as well as into the per-layer old record memory. Every write step reads the
slot record of its slot in W0, so no write-side record register exists. Both
record memories are 1R1W, each has one write and one read port user, and no
access ever waits for another. The sign memory write in W2 comes at least four
cycles ahead of the next read of the same entry, which the scoreboard
guarantees together with the layer start rule of section 4.3 for malformed
profiles.

5.3 Reports and weights
-----------------------

``kvr_cnu`` reports on ``rpt`` once per layer whether every check of lanes
below Z held (``chk_valid``, ``chk_slot``, ``chk_ok``), and once per write
step whether any hard decision of lanes below Z changed (``flip_valid``,
``flip_slot``, ``flip_last``, ``flip_any``). Each report arrives a fixed number
of cycles after F or W3 (two cycles after F, one after W3), and in issue
order.

``kvr_wram`` streams the weights of the running frame in issue order. A
``wt_start`` pulse with the profile's edge base and count resets both streams
to the first edge of iteration 0. Every decode read in R0 consumes one edge of
the iteration t-1 stream, whose weight is returned in R1, and writes the
iteration t weight of the same edge into the write bank of its layer slot at
its read position. ``wt_rdy`` is high while the weights of the next edge to be
issued are available, and ``kvr_sched`` issues no decode read without it. A
layer slot is only handed to a new layer after the last write step of its old
layer has passed W3 (section 4.1), so no bank entry is overwritten while it can
still be read.

6. Frame flow
=============

6.1 Job queue
-------------

``kvr_csr`` holds up to eight jobs from submission to the acceptance of their
status beat. It offers the oldest job that has no frame yet to ``kvr_ingest``.
A job passes in order through ingest, copy and decode, final pass and output,
with one job per stage at a time. Outputs therefore leave in submission order,
and every accepted job produces exactly one output. At the status beat's
acceptance ``kvr_egress`` pulses ``retire_o`` with the result, and ``kvr_csr``
retires the queue head, updates the counters and sets the interrupt bits.

A profile is in use while any queued job names it. ``kvr_csr`` compares the
target of every descriptor, edge and weight write with the descriptors and edge
ranges of the in-use profiles, and a refused write never reaches a memory. Host
accesses to the edge table go to ``kvr_sched`` and accesses to the weight
memory go to ``kvr_wram``. Each request is held until its one-cycle response,
and only one is outstanding.

6.2 Ingest
----------

``kvr_ingest`` takes a job when one of its two channel slots is free. It
saturates each input byte to 6 bits, assembles one column of Z LLRs in a column
register and writes it to the slot as one word, because the slot memories have
no write mask. Lanes at or above Z are written as zero. When the slot is full
it offers the frame (job, profile, slot and length-error flag) to ``kvr_sched``
in order. Length errors are handled as the Kinvara-LDPC Interface
Specification, section 9.2, describes. A short frame is padded one column per
cycle, and the tail of a long frame is dropped with ``s_axis_tready`` high.

6.3 Copy, decode and final pass
-------------------------------

``kvr_sched`` takes a frame when it starts copying its channel columns from the
slot into the APP memory, sign-extended, and clears their rotation state. The
copy starts no earlier than the final pass of the frame before it and covers
all columns of the frame's own profile. While the previous frame's final pass
runs, copy column c waits for the final-pass read of column c when c is below
the finishing frame's column count, and proceeds freely above it, so a profile
change never leaves a stale column or rotation. A ``wt_start`` pulse resets the
weight streams to the frame's edge range, and decoding starts when the copy has
finished and ``wt_rdy`` is high.

When decoding ends and ``kvr_egress`` has finished sending the previous frame,
``kvr_sched`` hands the frame's result to ``kvr_egress`` and runs one read per
column through ``kvr_rot`` back to natural order. ``kvr_egress`` compares the
hard decisions with the channel signs read from the frame's own slot, counts
the differing bits, and stores the information columns in its decision buffer.
The slot is freed when the final pass ends. The final pass does not wait for
the next frame. Output backpressure stalls decoding and then ingest, and
nothing is lost.

The APP memory has one read port, used by decode reads and final-pass reads,
and one write port, written by ``wb`` in W3 or by the copy. The two writers
never meet, because a frame's copy and the previous frame's write-backs are
separated by that frame's final pass.

6.4 Output
----------

``kvr_egress`` packs the decisions of the information columns into 64-bit beats
through a 128-bit gearbox that loads the decision buffer at most 64 bits at a
time, so a column of Z above 64 is loaded in two pieces and its beats leave at
two cycles per beat. Any Z that is a multiple of 8 packs without a divide.
The status beat follows the data beats. Every output register holds its value
under backpressure.

6.5 Reset
---------

Reset clears the control state of every unit: the job queue, frames in flight,
the scoreboard, layer slots, counters, interrupt state and the profile
descriptors. Memory contents are not cleared. A reset asserted during a write
can damage the edge table or weight word being written. Both memories are
therefore undefined after any reset and must be reloaded. Every ready output is
a register that is 0 in reset.

7. Memories
===========

The following table lists the memories at the default (ZMax 128) and the layout
(ZMax 32) configuration with AppWidth 8 and WeightWidth 6. Arrays above 4,096
bits map to ASAP7 macros behind the RAM wrappers. Smaller ones are flops,
except where a register file costs less than their read multiplexer.

===============  ==========  ==============================  =====  =========  =========
Memory           Unit        Organization                    Ports  Bits at    Bits at
                                                                    ZMax 128   ZMax 32
===============  ==========  ==============================  =====  =========  =========
APP              kvr_top     48 x ZMax*AppWidth              1R1W   49,152     12,288
V2C buffer       kvr_cnu     96 x (ZMax*(AppWidth+1) + 6 +   1R1W   111,840    28,704
                             log2 ZMax)
Sign             kvr_cnu     384 x ZMax                      1R1W   49,152     12,288
Old record       kvr_cnu     12 x ZMax*(2*(AppWidth-1) + 5)  1R1W   29,184     7,296
Slot record      kvr_cnu     3 x ZMax*(2*(AppWidth-1) + 6)   1R1W   7,680      1,920
Channel slots    kvr_ingest  2 x (48 x ZMax*6)               1RW    73,728     18,432
Weight           kvr_wram    2,048 x 8*(WeightWidth+3)       1RW    147,456    147,456
Edge table       kvr_sched   512 x (12 + log2 ZMax)          1RW    9,728      8,704
Decision buffer  kvr_egress  48 x ZMax                       1RW    6,144      1,536
Write banks      kvr_wram    96 x (WeightWidth+3)            1R1W   864        864
Write orders     kvr_sched   3 x 32 x 5, read in step order  1R1W   480        480
===============  ==========  ==============================  =====  =========  =========

The V2C buffer holds, per slot and read position, the V2C value and the old
hard decision of every lane and the column and shift of the edge. The old
record memory holds min1, min2 and idx of every lane per layer. It is written
in R5 of the layer's last edge and read in R2 of every edge of its next visit.
The slot record memory holds the same and the sign product, written in the same
cycle and read in W0 of every write step. No access to either memory ever
waits.

At ZMax 128 each record memory is ZMax times about 20 bits wide, so the number
of macros is set by its width and not by its depth. The old record memory
tiles into 53 and the slot record memory into 56 ``fakeregfile_32x46`` macros,
of which only 12 and 3 of the 32 rows are used. The two memories cannot share
macros, because both are read in every cycle of a busy decode (R2 and W0) and
a register file has one read port. A one-port ``fakeram`` macro cannot take
the record write in R5, which meets a read of the next layer in the same
cycle. Of the ASAP7 macros with a read and a write port, the 32 x 46 register
file has the smallest area per bit of width (about 2.2 square micrometres,
against 3.7 for the 64 x 64 and 4.4 for the 128 x 64 register file), so the
unused rows cost no area that another macro would save. Holding the records
in flops instead would remove the macros but add 36,864 flops at ZMax 128,
which is 288 cells per lane before any write or read multiplexer.

The write banks take one register-file macro, because their read multiplexer
costs more cells than the macro saves.

The write orders of the three layer slots take one ``fakeregfile_128x64``
macro, of which 96 rows and 5 bits are used. In flops the list and its 96-way
read multiplexer take about 1,650 cells at ZMax 128, and the macro of 275
square micrometres takes about the area of those cells. The list is read one
cycle ahead of the write step, so the read register of the macro replaces that
of the flop list and the cycle timing is unchanged. The read data arrives
218 ps after the clock in the macro's library timing and passes one multiplexer
into the write step.

A weight word holds eight consecutive edges of one iteration at word address
64 * t + e / 8. ``kvr_wram`` streams the weights of the running frame in issue
order through two small word FIFOs, one for iteration t-1 and one for
iteration t. The memory is read twice for every eight edges. It writes the
iteration t weight of each issued edge into the write bank of its slot at its
read position. A host write of one weight is a read-modify-write of its word,
and host reads and writes use the memory cycles that the streams leave free.
The edge table is read once per edge ahead of issue, and a host access takes
its port for one cycle.

8. Budgets
==========

8.1 Cycles
----------

The throughput profile has 8 layers, 40 columns, 140 circulants, Z = 128 and
ten iterations. In such a rate-0.8 code consecutive layers share about 7.5
columns and layers two apart about 5. The following table gives the cycle
budget per frame for back-to-back frames, with Λ = 9 and the edge order of
section 4.3.

================================================  ======
Item                                              Cycles
================================================  ======
Read issue, 10 x 140 edges                        1,400
Scoreboard and slot stalls, at most 2 per layer   160
Write-back drain of the last layer (Λ + d + 1)    28
Final pass and copy (40 columns and pipeline)     50
Total                                             1,638
================================================  ======

The target is 1,800 cycles, which gives 0.73 Gbit/s of information at 320 MHz.

8.2 Area
--------

The area target is 700 standard cells per lane (89,600 at ZMax 128) in
``make synth``, with macros counted apart. The ASAP7 library has no enable
flop, so every register that holds a value costs a multiplexer per bit, and
such registers are kept out of the lanes by the following rules:

1. Once an edge passes R0, or a write step passes W0, it runs to the end of
   its pipeline without stalling. Lane pipeline registers are free-running
   and carry no enable and no reset.
2. The weight is recoded once per edge outside the lanes (section 3). Each
   lane weights with a few adders instead of a multiplier.
3. A finalized record goes to the slot record memory and is loaded back when
   its write-back starts, so each lane holds one read-side record, one
   accumulator and one write-side record.
4. Registers that load once per layer (the records) sit behind the clock-gate
   wrapper instead of hold multiplexers.

The following table gives the estimate per lane under these rules.

================  ================================================  =========
Item              Contents                                          Cells per
                                                                    lane
================  ================================================  =========
Rotator           Two shifters of 8 bits and merge, with pipeline   150
Read side         Old C2V weighting, V2C, parity, two-minimum       190
Write side        Weighting, rounding, offset, APP update, flip     150
Records           Three records of about 20 bits, pipeline          110
                  registers
APP write select  Write-back or copy                                8
Shared control    Ingest column register, egress, rotation state,   75
                  sequencer, registers and queue, divided over 128
                  lanes
Total                                                               683
================  ================================================  =========

The margin is small. A weighting path of a few adders with term selects is well
under the 1.5 ns of a 16 x 16 multiply at the slow corner and fits one stage of
the 3.125 ns period. The 128-lane reductions (check parity, decision flips,
bits changed) are registered trees of at most three levels per stage.