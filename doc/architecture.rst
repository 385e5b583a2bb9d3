.. ----------------------------------------------------------------------------
.. architecture.rst : Kinvara-LDPC microarchitecture
.. ----------------------------------------------------------------------------

==========================
Kinvara-LDPC Architecture
==========================

.. The sections ahead of section 5 are written around this one.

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
                                                    ``kvr_cnu`` sign memory and
                                                    old record read,
                                                    ``kvr_wram`` read stream,
                                                    ``kvr_egress`` (final pass)
R1     APP memory read data, ``kvr_wram`` drives    ``kvr_rot`` request
       ``rd_wt`` (iteration t-1 weight of the edge) (data, ``delta``, ``z``),
                                                    ``kvr_cnu``
R4     ``kvr_rot`` output (three cycles after R1)   ``kvr_cnu`` V2C subtraction
R5     ``kvr_cnu`` two-minimum update               accumulator
F      cycle after R5 of the last edge, finalize    record memories
=====  ===========================================  ===========================

``kvr_cnu`` reads the old record of a layer (min1, min2 and idx of iteration
t-1) from its own record memory in R0 of the layer's first edge when
``iter0`` is clear, and the C2V sign of the edge from the sign memory at
address ``layer * 32 + pos`` in R0 of every edge. With ``iter0`` set the old
C2V is zero. The old hard decision that goes into the V2C buffer is the sign
of the rotated APP value in R4.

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
W3     ``kvr_cnu`` drives ``wb`` (column, shift,    APP write, sign memory
       new APP column)                              write, ``kvr_sched``
                                                    pending clear and rotation
                                                    update
=====  ===========================================  ===========================

The first write step of a layer enters W0 no earlier than its finalize cycle
F, which is six cycles after the layer's last R0. The read-to-write latency Λ
is therefore nine cycles when the write side is free. A read of a column
written in W3 of cycle c passes the scoreboard in R0 of cycle c+1 at the
earliest and reads the new value.

The write side of a layer needs the finalized record (min1, min2, idx and the
sign product of the layer). ``kvr_cnu`` writes it at F into a three-entry slot
record memory as well as into the per-layer old record memory. In W0 of the
first step it takes the record straight from the accumulator when F is the
same cycle, and otherwise reads it from the slot record memory, so the two
record memories are 1R1W and no access ever waits for another.

5.3 Reports and weights
-----------------------

``kvr_cnu`` reports on ``rpt`` once per layer whether every check of lanes
below Z held (``chk_valid``, ``chk_slot``, ``chk_ok``), and once per write
step whether any hard decision of lanes below Z changed (``flip_valid``,
``flip_slot``, ``flip_last``, ``flip_any``). Each report arrives a fixed number
of cycles after F or W3, at most four, and in issue order.

``kvr_wram`` streams the weights of the running frame in issue order. A
``wt_start`` pulse with the profile's edge base and count resets both streams
to the first edge of iteration 0. Every decode read in R0 consumes one edge of
the iteration t-1 stream, whose weight is returned in R1, and writes the
iteration t weight of the same edge into the write bank of its layer slot at
its read position. ``wt_rdy`` is high while the weights of the next edge to be
issued are available, and ``kvr_sched`` issues no decode read without it. A
layer slot is only handed to a new layer after the last write step of its old
layer has passed W0, so no bank entry is overwritten while it can still be
read.
