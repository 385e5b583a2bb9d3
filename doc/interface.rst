.. ----------------------------------------------------------------------------
.. interface.rst : Kinvara-LDPC ports, registers and decoding rules
.. ----------------------------------------------------------------------------

=====================================
Kinvara-LDPC Interface Specification
=====================================

1. Design
=========

Kinvara-LDPC is a layered weighted min-sum decoder for quasi-cyclic LDPC codes
that are loaded at run time. A code is described by a base matrix of up to 12
layers by 48 columns and a lifting size Z, which can be any multiple of 8 from
16 to ZMax (128 in the default build). The longest codeword is therefore 6,144
bits. Every base-graph edge carries its own learned weight and offset for each
of up to 32 iterations. With a weight of 1.0 and an offset of 0 on every edge
the decoder is a plain min-sum decoder.

The host loads up to eight code profiles through a 32-bit AXI4-Lite slave and
submits decoding jobs into a queue of eight. Every accepted job takes one frame
of channel LLRs from the 64-bit AXI4-Stream input and returns the decided
information bits followed by one status beat on the 64-bit AXI4-Stream output.
Outputs leave in submission order. One interrupt line reports completed jobs
and errors.

The block has one clock (``clk_i``) and one active-low reset (``rst_ni``).
``rst_ni`` can be asserted asynchronously and must be released synchronously to
``clk_i``. The block contains no reset synchronizer and no clock domain
crossing.

2. Ports
========

The following table lists the ports of ``kvr_top``. All AXI signals follow the
AMBA AXI4-Lite and AXI4-Stream rules, and signals of those protocols that are
not listed are not present.

===================  =========  =====  ==========================================
Port                 Direction  Width  Description
===================  =========  =====  ==========================================
``clk_i``            in         1      Clock, 320 MHz target
``rst_ni``           in         1      Reset, active low
``s_axil_awaddr``    in         17     Write address, byte address
``s_axil_awvalid``   in         1      Write address valid
``s_axil_awready``   out        1      Write address ready
``s_axil_wdata``     in         32     Write data
``s_axil_wstrb``     in         4      Write strobes, ignored
``s_axil_wvalid``    in         1      Write data valid
``s_axil_wready``    out        1      Write data ready
``s_axil_bresp``     out        2      Write response, OKAY (0) or SLVERR (2)
``s_axil_bvalid``    out        1      Write response valid
``s_axil_bready``    in         1      Write response ready
``s_axil_araddr``    in         17     Read address, byte address
``s_axil_arvalid``   in         1      Read address valid
``s_axil_arready``   out        1      Read address ready
``s_axil_rdata``     out        32     Read data
``s_axil_rresp``     out        2      Read response, OKAY (0) or SLVERR (2)
``s_axil_rvalid``    out        1      Read data valid
``s_axil_rready``    in         1      Read data ready
``s_axis_tdata``     in         64     Input beat, eight LLRs
``s_axis_tvalid``    in         1      Input valid
``s_axis_tready``    out        1      Input ready
``s_axis_tlast``     in         1      Last beat of a frame
``m_axis_tdata``     out        64     Output beat, decided bits or status
``m_axis_tkeep``     out        8      Valid bytes of the beat
``m_axis_tvalid``    out        1      Output valid
``m_axis_tready``    in         1      Output ready
``m_axis_tlast``     out        1      Status beat, last beat of a result
``irq_o``            out        1      Interrupt, active high level
===================  =========  =====  ==========================================

3. Configuration
================

``kvr_top`` has one parameter ``Cfg`` of type ``kvr_pkg::kvr_cfg_t``. The
following table gives its fields, the default build and the values that are
tested. Fields marked fixed must keep their default. ZMax 16 with MaxCols 4 is
used only by the formal proofs of the scheduler.

===============  =======  ============================  ========================
Field            Default  Tested values                 Meaning
===============  =======  ============================  ========================
``ZMax``         128      32, 64, 128, 256              Lanes, largest Z
``AppWidth``     8        7, 8, 9                       APP and V2C width (A)
``WeightWidth``  6        4, 6, 8                       Weight width
``LlrWidth``     6        fixed                         Channel LLR width
``MagWidth``     5        fixed                         C2V magnitude width
``OffsetWidth``  3        fixed                         Offset width
``MaxLayers``    12       fixed                         Layers per profile
``MaxCols``      48       fixed                         Columns per profile
``MaxDegree``    32       fixed                         Edges per layer
``MaxEdges``     512      fixed                         Edge table entries
``MaxIter``      32       fixed                         Iteration cap
``Profiles``     8        fixed                         Profile descriptors
``QueueDepth``   8        fixed                         Job queue entries
===============  =======  ============================  ========================

The CAP register reports ZMax, AppWidth, WeightWidth and QueueDepth so that
software can adapt to the build.

4. Operation
============

4.1 Loading a profile
---------------------

A profile describes one code. To load one, the host writes the profile's edge
entries into a contiguous range of the 512-entry edge table, writes the weight
and offset of every edge of that range for every iteration that jobs will use,
writes the descriptor fields (Z, layers, columns, information columns, edge
base and edge count) and finally writes 1 to the descriptor's VALID register.
Setting VALID checks every field (section 5.7). Several profiles can share edge
entries and weights by naming overlapping ranges.

A profile is in use from the acceptance of a job that names it to the
acceptance of that job's status beat. Writes that would change an in-use
profile are refused (section 5.10). Any other profile can be reloaded while
decoding continues.

4.2 Jobs and frames
-------------------

A job is submitted with one write to JOB_SUBMIT, which names the profile, the
iteration cap, the early-termination enable and a 16-bit tag. An accepted job
stays in the queue until its status beat is accepted on the output.

Frames on the input stream are assigned to jobs in submission order. A frame
belongs to the oldest queued job that has no frame yet, and its length is given
by the job's profile (section 6.1). ``s_axis_tready`` is low while no such job
exists or while both channel slots are occupied, except while the tail of an
overlong frame is dropped (section 9.2). With two channel slots in the block,
the next frame can be received while the current one decodes. A result held
on the output keeps no channel slot, so while it is held the block takes the
frames of the next two jobs and then holds ``s_axis_tready`` low.

Every accepted job produces exactly one result on the output stream, and
results leave in the order the jobs were accepted. A refused submission
produces nothing. A result consists of the data beats of the decided
information bits followed by one status beat with ``m_axis_tlast`` set
(section 6). Output backpressure is unlimited. It stalls decoding and then the
input, and nothing is lost.

4.3 Interrupt
-------------

``irq_o`` is driven by a register. It is high while a bit is set in both
IRQ_STATUS and IRQ_ENABLE, and it follows a change of either register within
one cycle. It stays high until the host clears the status bits or disables
them.

5. Registers
============

5.1 Register map
----------------

The following table lists every register. Offsets are byte addresses on the
17-bit AXI4-Lite address. Every register is 32 bits wide, and bits that no
field occupies read 0 and are ignored on write.

================  ===============  ======  ==========  ===========================
Offset            Register         Access  Reset       Description
================  ===============  ======  ==========  ===========================
0x00000           ID               RO      0x4B565231  Identification
0x00004           CAP              RO      see 5.2     Build parameters
0x00008           CTRL             WO      0x00000000  Control, reads 0
0x0000C           STATUS           RO      0x00000000  Activity
0x00010           JOB_SUBMIT       WO      0x00000000  Job descriptor, reads 0
0x00014           QUEUE_STATUS     RO      0x00000200  Queue fill level
0x00018           IRQ_STATUS       W1C     0x00000000  Interrupt status
0x0001C           IRQ_ENABLE       RW      0x00000000  Interrupt enable
0x00020           JOBS_DONE        RO      0x00000000  Jobs retired
0x00024           JOBS_CONVERGED   RO      0x00000000  Jobs retired converged
0x00028           WRITES_REFUSED   RO      0x00000000  Refused writes
0x0002C           SUBMITS_REFUSED  RO      0x00000000  Refused submissions
0x00030           LENGTH_ERRORS    RO      0x00000000  Jobs with a length error
0x00034           PROFILE_ERRORS   RO      0x00000000  Jobs with a profile error
0x00100 + 0x20*p  Profile p        RW      0x00000000  Descriptor of profile p
0x01000 + 4*e     EDGE[e]          RW      undefined   Edge table entry e
0x10000 + 4*i     WEIGHT[i]        RW      undefined   Weight entry i = 512t + e
================  ===============  ======  ==========  ===========================

Every other address is unmapped (section 5.10). Address bits 1 and 0 and
``s_axil_wstrb`` are ignored. Every write is a full 32-bit write.

5.2 ID and CAP
--------------

ID reads 0x4B565231. CAP describes the build as shown in the following table.
The default build reads 0x08680080.

=======  ============  =======================================================
Bits     Field         Value
=======  ============  =======================================================
[15:0]   ZMAX          ``Cfg.ZMax``
[19:16]  APP_WIDTH     ``Cfg.AppWidth``
[23:20]  WEIGHT_WIDTH  ``Cfg.WeightWidth``
[31:24]  QUEUE_DEPTH   ``Cfg.QueueDepth``
=======  ============  =======================================================

5.3 CTRL, STATUS and QUEUE_STATUS
---------------------------------

The following table gives the fields of the control and status registers.

============  ======  ==========  ====  =======================================
Register      Bits    Field       Type  Description
============  ======  ==========  ====  =======================================
CTRL          [0]     CNT_CLEAR   WO    Writing 1 clears the six counters,
                                        reads 0
STATUS        [0]     BUSY        RO    The job queue is not empty
STATUS        [1]     INGEST      RO    A frame is being received or dropped
STATUS        [2]     DECODE      RO    A frame is being copied, decoded or
                                        read out in its final pass
STATUS        [3]     OUTPUT      RO    A result is formed, held or sent
QUEUE_STATUS  [3:0]   COUNT       RO    Jobs in the queue, 0 to 8
QUEUE_STATUS  [8]     FULL        RO    COUNT is 8
QUEUE_STATUS  [9]     EMPTY       RO    COUNT is 0
============  ======  ==========  ====  =======================================

INGEST is 1 from the cycle in which ``s_axis_tready`` rises for a frame to the
transfer with ``s_axis_tlast`` that ends the frame or its dropped tail, and
for one more cycle for every column that a short frame leaves incomplete. From
0, DECODE rises three cycles after the beat that completes a frame's length,
or two cycles after INGEST falls for a short frame. Unless a further frame is
complete by then, it falls before the first beat of the frame's result is
valid. OUTPUT is 1 from the start of a frame's final pass, at least COLS + 9
cycles before the first beat of its result is valid, to the transfer of its
status beat. When the status beat of the last job in the queue is
transferred, OUTPUT reads 0 from the next cycle and BUSY from the cycle after,
and INGEST and DECODE are already 0 unless a tail is still being dropped.

5.4 JOB_SUBMIT
--------------

A write to JOB_SUBMIT submits one job. The write returns OKAY when the job is
accepted into the queue. It returns SLVERR, increments SUBMITS_REFUSED and sets
IRQ_STATUS bit 1 when the queue is full, the profile's VALID is 0, or CAP is 0
or above 32. A refused submission leaves the queue unchanged. JOB_SUBMIT
reads 0. The following table gives the fields of the job descriptor.

=======  =======  ============================================================
Bits     Field    Description
=======  =======  ============================================================
[15:0]   TAG      Returned in the status beat
[18:16]  PROFILE  Profile number, 0 to 7
[19]     ET_EN    Early termination enable
[25:20]  CAP      Iteration cap, 1 to 32
=======  =======  ============================================================

5.5 Interrupt registers
-----------------------

IRQ_STATUS and IRQ_ENABLE share the bit layout of the following table. A status
bit is set by its event and cleared by writing 1 to it. IRQ_ENABLE is read and
written normally.

===  ==============  ========================================================
Bit  Name            Set by
===  ==============  ========================================================
0    JOB_DONE        Every retired job
1    SUBMIT_REFUSED  Every refused submission
2    WRITE_REFUSED   Every refused descriptor, edge or weight write, including
                     a refused setting of VALID
3    LENGTH_ERR      Every retired job with LENGTH_ERR set
4    PROFILE_ERR     Every retired job with PROFILE_ERR set
===  ==============  ========================================================

A job retires when its status beat is accepted on the output stream. The
counters and interrupt bits that count jobs are updated within two cycles of
that acceptance, and so are QUEUE_STATUS and STATUS.BUSY.

5.6 Counters
------------

The six counters are 32 bits wide, wrap at 2^32, are cleared by reset and by
CTRL.CNT_CLEAR, and ignore writes. The following table gives what increments
each of them by one.

===============  ===========================================================
Counter          Increment
===============  ===========================================================
JOBS_DONE        A job retires
JOBS_CONVERGED   A job retires with CONVERGED set
WRITES_REFUSED   A descriptor, edge or weight write or a setting of VALID is
                 refused
SUBMITS_REFUSED  A submission is refused
LENGTH_ERRORS    A job retires with LENGTH_ERR set
PROFILE_ERRORS   A job retires with PROFILE_ERR set
===============  ===========================================================

5.7 Profile descriptors
-----------------------

Profile p (0 to 7) occupies eight words from 0x100 + 0x20 * p. The following
table gives its registers. Each holds one field in its low bits, and every
field resets to 0. Offset +0x1C is unmapped.

======  ==========  ======  ===================================================
Offset  Register    Bits    Description
======  ==========  ======  ===================================================
+0x00   Z           [8:0]   Lifting size
+0x04   LAYERS      [3:0]   Number of layers
+0x08   COLS        [5:0]   Number of columns, n
+0x0C   INFO_COLS   [5:0]   Number of information columns, kb
+0x10   EDGE_BASE   [8:0]   First edge table entry
+0x14   EDGE_COUNT  [9:0]   Number of edge table entries
+0x18   VALID       [0]     The profile can be named by a job
======  ==========  ======  ===================================================

A descriptor write to an in-use profile is refused without effect (section
5.10). Otherwise an accepted write to any register except VALID clears VALID,
and writing 0 to VALID clears it. Writing 1 to VALID checks every field against
the rules below. If they all hold, VALID becomes 1 and the write returns OKAY.
Otherwise VALID stays 0 and the write returns SLVERR, increments WRITES_REFUSED
and sets IRQ_STATUS bit 2. The rules are:

* Z is a multiple of 8 and 16 <= Z <= ZMax.
* 1 <= LAYERS <= 12.
* 1 <= COLS <= 48.
* 1 <= INFO_COLS <= COLS.
* EDGE_COUNT >= 1 and EDGE_BASE + EDGE_COUNT <= 512.

A valid profile therefore always holds checked values. The edge entries are not
checked at this point. Their faults are handled during decoding (section 9.3).

5.8 Edge table
--------------

Entry e (0 to 511) of the edge table is at 0x1000 + 4 * e. The following table
gives its fields. SHIFT stores only its low log2(ZMax) bits, and the bits above
them read 0.

=======  ======  ============================================================
Bits     Field   Description
=======  ======  ============================================================
[5:0]    COL     Base-matrix column of the circulant
[15:8]   SHIFT   Circulant shift s, 0 to Z-1
[20:16]  WORDER  Read position written back at this entry's write step
[24]     LAST    Last entry of its layer
=======  ======  ============================================================

5.9 Weight memory
-----------------

The weight and offset of edge e in iteration t (0 to 31) are at
0x10000 + 4 * (512 * t + e). The following table gives the fields. WEIGHT
stores only its low WeightWidth bits, and the bits above them read 0.

======  ======  ==============================================================
Bits    Field   Description
======  ======  ==============================================================
[7:0]   WEIGHT  Unsigned weight w in steps of 2^-(WeightWidth-1)
[10:8]  OFFSET  Unsigned offset o, 0 to 7
======  ======  ==============================================================

A weight of 1.0 is 2^(WeightWidth-1), which is 32 in the default build. Weights
are indexed by the absolute edge table entry. Profiles that share entries
therefore share their weights.

5.10 Access rules
-----------------

The following table gives the response to each access that is not a plain read
or write of a mapped register.

==================  ======  =================================================
Access              Resp    Effect
==================  ======  =================================================
Unmapped read       SLVERR  Read data 0
Unmapped write      SLVERR  None
RO register write   OKAY    Ignored
JOB_SUBMIT read     OKAY    Read data 0
Refused submission  SLVERR  Section 5.4
Bad VALID setting   SLVERR  Section 5.7
In-use write        SLVERR  Memory and descriptor unchanged, WRITES_REFUSED
                            incremented, IRQ_STATUS bit 2 set
==================  ======  =================================================

A write changes an in-use profile when it targets any register of that
profile's descriptor (VALID included), an edge entry inside [EDGE_BASE,
EDGE_BASE + EDGE_COUNT) of any in-use profile, or a weight of such an entry in
any iteration. Reads are never refused. Writes to other profiles, edges and
weights proceed while decoding continues. Edge and weight writes leave VALID
unchanged. A job decodes with the entries and weights that its profile holds
when the job is accepted.

The slave handles one transaction at a time. AW and W can arrive in either
order or together. B and R are held until they are accepted.

6. Stream formats
=================

6.1 Input beats
---------------

Beat b of a frame carries LLRs 8b to 8b+7, with LLR 8b+i in byte i (bits 8i+7
to 8i). Each byte is an 8-bit two's complement container, and the block
saturates it to the 6-bit range -32 to 31. A positive LLR favors a 0 bit. The
codeword is column-major. LLR c * Z + j belongs to lane j of base-matrix
column c. A frame is COLS * Z / 8 beats long, and ``s_axis_tlast`` is set on
its last beat.

6.2 Output data beats
---------------------

A result carries the K = INFO_COLS * Z decided information bits. Bit 64b+i of
the result is in bit i of data beat b, bit c * Z + j is the decision of lane j
of column c, and a decided bit is 1 when its APP value is negative. The
following table gives the beats of one result, where D = ceil(K / 64).

==========  ==============  ===========  ====================================
Beat        ``tkeep``       ``tlast``    ``tdata``
==========  ==============  ===========  ====================================
0 to D-2    0xFF            0            Decided bits
D-1         see below       0            Decided bits, bits beyond K are 0
D           0xFF            1            Status
==========  ==============  ===========  ====================================

K is a multiple of 8. The last data beat has ``tkeep`` 0xFF when K is a
multiple of 64 and otherwise 2^((K mod 64) / 8) - 1.

6.3 Status beat
---------------

The following table gives the fields of the status beat. All other bits are 0.

=======  ============  ======================================================
Bits     Field         Description
=======  ============  ======================================================
[15:0]   TAG           Tag of the job
[21:16]  ITERATIONS    Completed iterations, 1 to 32
[24]     CONVERGED     Verdict of the last completed iteration
[25]     LENGTH_ERR    The frame was too short or too long
[26]     PROFILE_ERR   The profile's edge entries were malformed
[47:32]  BITS_CHANGED  Decisions that differ from the channel LLR signs
=======  ============  ======================================================

BITS_CHANGED counts the bit positions among all COLS * Z bits of the frame
whose decision differs from the sign of the saturated channel LLR. A channel
LLR counts as 1 when it is negative and as 0 when it is zero or positive.

7. Profiles
===========

7.1 Layers
----------

A profile's entries are the range [EDGE_BASE, EDGE_BASE + EDGE_COUNT) of the
edge table, listed layer by layer in decoding order. Within a layer, the
entries are in read order, and the entry with LAST set ends the layer. The
position of an entry within its layer (0 to d-1 for a layer of degree d) is its
read position. Each column appears at most once in a layer.

A circulant with shift s connects check row i of its layer to bit (i + s) mod Z
of its column.

7.2 Write order
---------------

The write-back of a layer takes d steps. WORDER of the entry at read position k
gives the read position whose update is written back at step k. The WORDER
values of a layer must be a permutation of 0 to d-1. Read order and write order
do not change the decoded result, because every column appears once in a layer,
but they decide how often reads stall.

7.3 Recommended edge order
--------------------------

The decoder overlaps the write-back of a layer with the reads of the next two
layers. A read of a column stalls until the column's pending update has been
written. Its read-to-write latency Λ is 9 cycles, so a column that layer L
writes at step k can be read by a later layer without a stall only at least
Λ + 1 + k cycles after L's last read. To reach the throughput of section 12 the
host should order each layer's entries as follows:

* In read order, the columns the layer shares with its two predecessors come
  last, and those it shares with the layer just before come last of all.
* In write order, the columns the layer shares with its successor come first,
  followed by those it shares with the layer after the successor. Each group
  is written in the order the reading layer reads it.

The predecessors of the first layers are the last layers of the range, and
the successors of the last layers are the first. Any other order decodes to
the same result and only costs cycles.

8. Decoding
===========

This section defines the result of a job exactly. A decoder that follows it
sequentially, one layer at a time, produces the same output and status as the
block. The overlapped schedule of the block is not visible.

8.1 Notation
------------

A is AppWidth, F is WeightWidth - 1 and M is 2^(A-1) - 1. Every value is a
two's complement integer, and the following functions are used::

   sat(x)    = min(M, max(-M, x))          symmetric APP saturation
   sgn(x)    = 1 if x < 0, otherwise 0     sign and hard decision
   mag(w, o, m) = min(31, max(0, ((w * m + 2^(F-1)) >> F) - o))

The channel LLR of bit n is y[n], the input byte saturated to -32 to 31. For
entry e of the edge table, c[e] is its column, s[e] its shift, and w[t][e] and
o[t][e] its weight and offset in iteration t. Lanes at or above Z take no part
in decoding.

8.2 Layer update
----------------

The APP memory holds one value per bit. At the start of a frame
APP[c][j] = y[c * Z + j] for every column c < COLS and lane j < Z. Each layer
of degree d with entries e_0 to e_(d-1) in read order is then processed in
iteration t for every lane i < Z as follows::

   for k = 0 .. d-1                                   read phase
       a[k]  = APP[c[e_k]][(i + s[e_k]) mod Z]
       v[k]  = sat(a[k] - old[e_k])
   par   = XOR over k of sgn(a[k])                    layer check
   S     = XOR over k of sgn(v[k])                    sign product
   min1  = M, min2 = M, idx = 0
   for k = 0 .. d-1                                   two minima
       if |v[k]| < min1:  min2 = min1, min1 = |v[k]|, idx = k
       elif |v[k]| < min2: min2 = |v[k]|
   for q = 0 .. d-1                                   write phase
       k     = WORDER of the entry at read position q
       m     = min2 if k == idx, otherwise min1
       r     = mag(w[t][e_k], o[t][e_k], m)
       new   = (S XOR sgn(v[k])) ? -r : r
       u     = sat(v[k] + new)
       APP[c[e_k]][(i + s[e_k]) mod Z] = u
       flip[k] = (sgn(u) != sgn(a[k]))                decision change
       old[e_k] = new

old[e] is 0 in iteration 0. In a later iteration it is the check-to-variable
value that entry e produced in the previous iteration. The block does not store
it but rebuilds it from the layer's stored minima, index and sign with the
weight and offset of iteration t-1, which gives the same value. The minima
start at M and idx at 0 in every layer, which defines min2 for a layer of
degree 1. Because a magnitude replaces min1 only when it is strictly smaller,
idx is the first read position that holds the minimum.

Layers are processed in table order, and the last layer of the range is
followed by the first layer of the next iteration. Every read sees every write
of earlier layers.

8.3 Iterations and early termination
------------------------------------

Iterations are counted from 0 and run up to CAP - 1. An iteration converges
when the layer check ``par`` is 0 in every lane below Z for every layer of the
iteration, and no ``flip`` is 1 in any lane below Z in any write phase of the
iteration. With ET_EN set, decoding stops after the first iteration that
converges. Without it, decoding always runs CAP iterations.

ITERATIONS is the number of completed iterations. CONVERGED is the verdict of
the last completed iteration, and it is reported whether ET_EN is set or not.

8.4 Results
-----------

When decoding stops, bit c * Z + j is decided as sgn(APP[c][j]). The result
carries the decisions of the columns below INFO_COLS, and BITS_CHANGED compares
the decisions of all COLS columns with the channel LLRs.

9. Errors
=========

9.1 Error summary
-----------------

The following table gives every error condition and its outcome. No error stops
the block, and every accepted job produces its result.

==================  ==============================  =========================
Error               Condition                       Outcome
==================  ==============================  =========================
Bad submission      Queue full, profile not valid,  SLVERR, counted, queue
                    or CAP 0 or above 32            unchanged
Bad VALID setting   A descriptor field out of       SLVERR, counted, VALID
                    range                           stays 0
In-use write        Write that changes an in-use    SLVERR, counted, memory
                    profile                         unchanged
Unmapped access     Address outside the map         SLVERR, read data 0
Length error        Frame shorter or longer than    LENGTH_ERR, counted at
                    the profile                     retirement, section 9.2
Profile error       Malformed edge entries          PROFILE_ERR, counted at
                                                    retirement, section 9.3
Output stall        ``m_axis_tready`` low for any   Decoding and input stall,
                    time                            registers stay accessible
==================  ==============================  =========================

9.2 Length errors
-----------------

A frame ends after the number of beats that its profile gives (section 6.1). If
``s_axis_tlast`` comes earlier, the rest of the frame is filled with zero LLRs.
If it is missing on the frame's last beat, the frame ends there, and every
following beat up to and including the next one with ``s_axis_tlast`` is
dropped. While those beats are dropped ``s_axis_tready`` is held high, whether
or not a job or a slot is free. Both cases set the job's LENGTH_ERR. The job
then decodes the frame as received, padded or truncated, and its data and
status are exact.

9.3 Profile errors
------------------

The layers of a profile's range are delimited by the LAST flags, by a limit of
32 entries per layer and by the end of the range. The job's PROFILE_ERR is set
when any of the following holds for the profile's range and descriptor:

* An entry has COL >= COLS or SHIFT >= Z. The column or shift is replaced by
  0.
* A layer reaches 32 entries without LAST. It ends after its 32nd entry.
* The last entry of the range has LAST clear. The layer ends at the end of
  the range, and so does the iteration.
* The WORDER values of a layer are not a permutation of 0 to d-1. The layer is
  written back in read order.
* A column appears more than once in a layer. Its reads do not stall on each
  other.
* The number of layers differs from LAYERS.

These replacements guarantee that decoding finishes and that the job reaches
its status beat. Such a job can take longer to decode than a job without
errors on a range of the same size. The result of a job with PROFILE_ERR has
the normal number of beats, and TAG, LENGTH_ERR and PROFILE_ERR are exact. The
decided bits, ITERATIONS, CONVERGED and BITS_CHANGED are unspecified. Other
jobs, including the next job, are not affected.

10. Reset
=========

Reset clears the job queue, every frame in flight, the counters, IRQ_STATUS,
IRQ_ENABLE and every profile descriptor register, VALID included. The contents
of the edge table and the weight memory are undefined after any reset, because
a reset asserted during a memory write can damage a word. They must be reloaded
before a profile is set valid again. While ``rst_ni`` is low, every ready and
valid output, ``m_axis_tlast`` and ``irq_o`` are 0, so no transfer is
accepted in reset.
``rst_ni`` must be held low for at least one rising edge of ``clk_i``.

The first rising edge of ``clk_i`` with ``rst_ni`` high is edge 1. The
following table gives the first transfer that each port can make after the
release of reset.

==================  ========================================================
Port                First transfer after release
==================  ========================================================
AW, W and AR        ``s_axil_awready``, ``s_axil_wready`` and
                    ``s_axil_arready`` rise after edge 1, so a request
                    presented from the release is accepted at edge 2.
                    A write and a read presented together are served in
                    the order of section 11.
B and R             After the request, as in normal operation
Input stream        ``s_axis_tready`` stays 0 until a job has been accepted
Output stream       ``m_axis_tvalid`` stays 0 until a result is ready
``irq_o``           0 until an enabled interrupt event
==================  ========================================================

A transaction or transfer in progress when reset is asserted is lost. After
release the input stream must start with the first beat of a new frame.

11. Concurrent requests
=======================

The following table gives the outcome wherever two requests meet on one address
or resource. An access is served in the cycle before its response is valid,
and an EDGE or WEIGHT access is served in its memory two or three cycles
before. A read returns the state of that cycle, and a write changes the state
from the next cycle on. Whether a submission or a write is refused is decided
in the cycle before it is served, or earlier for EDGE and WEIGHT. Where the
order is free, either outcome can be seen and a testbench must accept both.

===============  ============================  ==============================
Resource         Requests                      Outcome
===============  ============================  ==============================
AXI4-Lite slave  Read and write presented in   The write is served first, and
                 the same cycle                the read returns the state
                                               after it
Descriptor       Field write and setting of    Serialized in arrival order,
                 VALID                         because one transaction is
                                               handled at a time
Profile          Descriptor, edge or weight    Serialized in arrival order.
                 write and a submission        The write is refused when the
                 naming the profile            submission came first.
Profile          Write and the retirement of   Refused when decided while the
                 the last job using the        job is in the queue, its
                 profile                       retirement cycle included.
                                               Refused when its response
                                               arrives before the status beat
                                               is accepted. Not refused on
                                               that job's account when issued
                                               after JOBS_DONE or
                                               QUEUE_STATUS has shown the
                                               retirement. Order free in
                                               between.
Job queue        Submission and a retirement   Order free. A submission issued
                 with the queue full           after QUEUE_STATUS has shown a
                                               COUNT below 8 is not refused
                                               for a full queue.
Weight memory    Host write and the fetch of   Order free. The other entries
                 a word that holds in-use      of the word keep their values
                 entries                       and in-use entries are never
                                               written, so decoding is
                                               unaffected.
Edge table       Host access and the edge      Order free. Each access delays
                 fetch of a decoding frame     decoding by at most one cycle
                                               and has no other effect.
Edge, weight     Host read of an in-use entry  Returns the stored value
IRQ_STATUS       Event and write of 1 to the   The set wins and the bit stays
                 same bit in one cycle         1
Counter          Read during an increment      Order free, the read returns
                                               the value before or after
Counter          CNT_CLEAR and an increment    The clear wins and the event
                 in one cycle                  is not counted
===============  ============================  ==============================

12. Performance targets
=======================

The following table gives the targets of the design. They are requirements, not
measured results.

============================  ===============================================
Target                        Value and condition
============================  ===============================================
Clock                         320 MHz
Cycles per frame              At most 1,800 for back-to-back frames of a
                              profile of 8 layers, 40 columns, 140 edges,
                              Z = 128 and ten iterations without early
                              termination, in the edge order of section 7.3
Information throughput        About 0.73 Gbit/s under the same condition
Error rate                    BPSK over AWGN at the Eb/N0 where floating-point
                              weighted min-sum fails 5% of 4,000 fixed-seed
                              frames, at most 7.5% of the same frames fail
============================  ===============================================

A frame takes roughly ITERATIONS times EDGE_COUNT cycles of reads, plus read
stalls, the write-back of the last layer and about one cycle per column for the
final pass. At the target, the input stream of the profile above is busy in
about 36% of the cycles, with 640 input beats and 65 output beats per frame.

The error rate is taken on a fixed-seed code of the shape of the cycle target
(8 layers, 40 columns of which 32 carry information, 140 circulants,
Z = 128) in the edge order of section 7.3, with ten iterations and early
termination. Its weights are a fixed-seed set that rises from about 0.70 in
the first iteration towards 0.92, with a spread per edge and iteration, and
its offsets are drawn from 0, 1 and 2 with probabilities 1/2, 1/3 and 1/6.
The input byte of a bit is floor(3L + 0.5) clipped to -128 to 127, where
L = 2y/σ² is the channel LLR of the received value y. The floating-point
decoder runs the same schedule, weights and offsets on the unrounded 3L.