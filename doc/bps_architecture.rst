.. ----------------------------------------------------------------------------
.. bps_architecture.rst : Kinvara-BPS units, pipeline and memories
.. ----------------------------------------------------------------------------

=========================
Kinvara-BPS Architecture
=========================

1. Design
=========

Kinvara-BPS evaluates G of its B test phases per cycle for both polarizations,
so one DP symbol occupies a slot of C = B / G cycles. The default build
(B = 32, G = 8) has C = 4 and takes 80 MSym/s at 320 MHz. The decoder of the
same test chip needs 75.85 MSym/s of DP 64-QAM data symbols at its throughput
target (5,120 coded bits per 1,800 cycles at 12 bits per DP symbol). With one
pilot in K = 32 or more symbols, a long burst delivers at least 77.5 MSym/s of
data symbols, so the block keeps pace with one decoder at a quarter of the
test-phase hardware of a design that takes a symbol per cycle.

Each polarization is estimated on its own, because the equalizer leaves an
arbitrary phase between X and Y. A joint metric over both polarizations would
put its minimum between the two phases and decide corner points wrongly even
without noise.

Every unit after the input runs at a fixed rate and never stalls. Output
backpressure reaches the input only through a credit count, so a symbol that
has entered the block always leaves it.

2. Units
========

The following table lists the units, their function and the state that each
owns. Units exchange the request and response structs of
``kvr_bps_typedef.svh``, which are type parameters of the receiving unit, and
one configuration struct ``kvr_bps_cfg_t`` sizes all of them.

==================  ===========================================  ======================
Unit                Function                                     State
==================  ===========================================  ======================
``kvr_bps_top``     Instances and wiring                         None
``kvr_bps_csr``     AXI4-Lite slave, registers and their burst   Registers, shadow,
                    shadow, counters, event FIFO, interrupt      counters, event FIFO
``kvr_bps_ingest``  Input stream, saturation, credits, burst     Burst state, LFSRs,
                    framing, flush slots, pilot positions and    credit count
                    expected quadrants
``kvr_bps_metric``  Coarse and fine rotation, slicing and        Pipeline registers
                    distances of G test phases per cycle
``kvr_bps_window``  Distance history, running sums, argmin       History memory,
                    over the C cycles of a slot                  running sums
``kvr_bps_track``   Unwrapping and jump flags                    Phase indices
``kvr_bps_derot``   Symbol store, derotation, pilot check,       Symbol store,
                    quadrant offset and slips, decisions         quadrant offsets
``kvr_bps_egress``  Output FIFO, output stream, credit return    Output FIFO
==================  ===========================================  ======================

3. Slots and flow
=================

3.1 Slot control
----------------

The ingest unit starts a slot for every accepted symbol and for every flush
slot. It issues one slot request per slot, valid for one cycle, and two slot
requests are at least C cycles apart. The request carries the symbol and the
control that the later units need, so none of them keeps a copy of the
registers. With t the slot index within the burst, L the burst length and N
the burst's half-window, the fields are as follows.

==============  ==========================================================
Field           Value
==============  ==========================================================
``sym_valid``   1 for a symbol slot, 0 for a flush slot
``first``       t = 0, so the window clears its sums
``retire``      t >= 2N + 1, so the window subtracts the symbol of slot
                t - 2N - 1
``emit``        t >= N, so the slot completes the estimate of centre t - N
``start``       t = N, the centre is the burst's first symbol
``last``        t = L + N - 1, the centre is the burst's last symbol
``pilot``       The centre is a pilot, from a modulo-K counter of centres
``quad_x/y``    Expected pilot quadrants, from the two LFSRs
``index``       Centre index t - N, saturated at 65,535
``jump``        The burst's jump threshold J
==============  ==========================================================

The slot count of a burst stops once it passes 2N + 1, and the centre index
saturates at 65,535, so bursts of any length keep correct flags. The window
never spans two bursts, because the sums are cleared in the first
slot of a burst and no slot retires a symbol of an earlier burst. Flush slots
add nothing, so the windows of the last N symbols are truncated in the same way
as those of the first N.

3.2 Pipeline
------------

The metric unit holds the symbol of a slot for C cycles and produces in cycle
c the distances of test phases cG to cG + G - 1 for both polarizations. It
forwards the slot control with every beat. The window unit reads the G running
sums of those test phases, adds the new distances, subtracts the retired ones
and writes the sums back, and it tracks the smallest updated sum over the C
beats of the slot. The lowest index wins a tie because the beats arrive in
increasing b. The track unit unwraps the estimate and sets the jump flags. The
derotator pops the centre's symbol from the symbol store, derotates it, checks
it if it is a pilot and writes the finished beat into the output FIFO in the
egress unit.

The latency budget of the units, counted in cycles, is given below. The sum is
C + 15 cycles from a slot request to the output FIFO write of the centre that
the slot completes, within the ``PipeBudget`` of C + 16 that sizes the FIFO.

==================  ====================================================
Unit                Budget
==================  ====================================================
``kvr_bps_metric``  First distance beat at most 6 cycles after the slot
                    request, then C contiguous beats
``kvr_bps_window``  Estimate at most 4 cycles after the slot's last beat
``kvr_bps_track``   At most 2 cycles
``kvr_bps_derot``   At most 4 cycles from the phase to the FIFO write
==================  ====================================================

The quadrant offset is applied after the derotation as a swap and negation of
the components. A pilot's check therefore updates the offset within its own
slot, before the next centre reaches that stage.

3.3 Credits and the output FIFO
-------------------------------

The ingest unit holds a count of credits, which starts at the FIFO depth. It
takes one per accepted symbol and gets one back when a beat leaves the FIFO.
Flush slots take none. Because a symbol waits N slots for its estimate before
it reaches the FIFO, the FIFO must hold more than N_max plus the pipeline
depth in slots. Otherwise every credit could be held by symbols that await an
estimate, the input would be held back and the window would wait for input
forever. The depth is

.. code-block:: text

   out_depth = N_max + (1 + ceil((PipeBudget - C) / C)) + 4

which is 40 entries in the default build and also gives full rate with no
output stall. The FIFO can never overflow, because the symbols inside the
block never outnumber the credits.

3.4 Bursts and framing
----------------------

A burst is one contiguous capture, from a beat with the start mark to a beat
with ``tlast``. The flush is paid once per burst, not per frame of the data
that the burst carries, so a burst of L symbols takes L + N slots. The data
rate of section 1 therefore holds for long bursts only. At N = 31 and K = 32
a burst delivers 77.5 L / (L + 31) MSym/s of data symbols, which reaches the
decoder's 75.85 MSym/s from about 1,430 symbols. N is 1 to N_max, because the
register limits every written value to that range. At N = 1
and above, the last symbol of a burst is still waiting for its estimate when
the next start mark closes the burst early, so it can still be given ``tlast``.
``s_axis_tready`` is driven from a register. It is computed one cycle ahead
from the slot spacing, the credit count, the burst state and the hold register
described below, so it cannot depend on the mark of the beat that it will
accept. A beat with the start mark that arrives while a burst is open is
therefore accepted into a one-beat hold register, which keeps the four
saturated samples and ``tlast``. The slot of that cycle becomes the first flush
slot of the open burst, which is closed as if its previous beat had carried
``tlast``. The remaining N - 1 flush slots follow, and the held beat is issued
as the first symbol of the next burst in the first slot after the last flush
slot. It takes its credit when it is issued. The ready stays low from the cycle
after the hold is filled until C - 1 cycles after the held beat has been
issued. The flush and the held beat therefore use the same slots as a start
beat that waits at the port for a combinational ready would, and the beat
after it is accepted in the same cycle. The exception is an empty credit
count, which holds the ready low, so the hold is filled and the flush started
only when a credit has returned.

3.5 Register shadow
-------------------

The ingest unit takes the run-time registers of a burst in the slot of its
first symbol. It keeps HALF_WINDOW, PILOT_PERIOD and JUMP_THRESHOLD for the
later slots of the burst and loads the pilot registers from the seeds, so a
write during a burst changes nothing before the next burst.

A start beat that is taken into the hold register of section 3.4 is
transferred at the port N slots before it is issued. The CSR presents the live
registers to the ingest unit, except while the hold is full, when it presents
a shadow copy. The shadow follows the live registers in every other cycle, so
it holds the values of the cycle in which the held beat was transferred. The
rule at the port is therefore the same for every burst: its values are those of
the registers in the cycle in which its first beat is transferred. The kept
fields cost 28 flops in the ingest unit. A second set of all run-time registers
beside the shadow would give the same rule for 58 flops and a wider
multiplexer.

4. Arithmetic
=============

Coefficients are signed 10-bit values with 8 fraction bits from one generated
cosine table per legal B (``kvr_bps_trig_pkg``, written by
``kvr_bps_trig_gen.py``). The coarse step is one general complex multiply per
polarization with the table entry of the cycle. The fine steps use constant
indices 0 to G - 1, so they synthesize as constant multiplies. Rotated values
carry W + 1 bits and never saturate. The slicer needs no comparator chain,
because the grid spacing is a power of two and the level index is a shift and
a limit. The clamped squared errors of the two components are summed, shifted
and saturated to D bits.

A running sum is D + ceil(log2(2 N_max + 1)) bits wide, 12 bits in the default
build, so it cannot overflow.

The squared error of a clamped component is read from a constant table,
because the clamped error has only W - 3 bits. The running sums of a
polarization form a ring of C groups of G sums that turns by one group per
distance beat, so the group of the current beat always sits in the same flops.
It is read, updated and written back in one cycle, and no forwarding is needed
at any C. The ring is clocked through one clock gate that opens on a beat,
which takes the place of a hold multiplexer on each of its 768 flops.

The derotator decides each output component from its full-precision product,
before the rounding to W bits. The first design decided the rounded point. A
rounded value that lands exactly on a decision boundary is decided toward zero,
so every boundary moved by half a unit, which at W = 8 is a sixteenth of the
grid spacing. In the accuracy run (``make bps-accuracy``) that design gave a
symbol error ratio of 1.139e-2 where the floating-point BPS gives 1.000e-2, a
miss of the 1.1 limit, and the same run bit-exact on the fixed-point model put
almost all of the loss in the decisions. The full-precision value is at hand
in the derotator, so the change costs only a wider level slicer there. The
output symbol itself keeps its rounding and saturation to W bits.

The quarter turn is applied to the full-precision pair before the decision,
and the level index of the interface specification (a value exactly on a
boundary is decided toward zero, 0 as the level above it) is then taken on the
turned value. The rounded point is saturated symmetrically to
+-(2^(W-1) - 1), so its own quarter turn never wraps. The output symbol and
the decision can therefore differ within half a unit of a boundary. The LEVEL
fields are the decisions, and the accuracy run counts errors on them. The
pilot check takes the quadrant from the signs of the rounded point, which
differ from those of the full-precision value only within half a unit of 0,
far from any corner point.

5. Memories
===========

The following table lists the memories of the default build. Arrays above
4,096 bits are mapped to the platform's register-file macros by the project's
RAM wrapper, which has one read and one write port.

================  ============================  =======================  ============
Memory            Organization                  Access per cycle         Kind
================  ============================  =======================  ============
Distance history  2GD = 96 bits wide, C times   One read, one write      Register
                  64 slots = 256 rows                                    files
Symbol store      4W = 32 bits, 64 rows         One write and one read   Wrapper
                                                per slot
Output FIFO       One output beat, 40 entries   One write, one read      Wrapper
Running sums      B sums of 12 bits per         G read and written       Flops
                  polarization
Coefficients      Constant tables               Combinational            Logic
================  ============================  =======================  ============

The history row of slot j is read back for retirement 2N + 1 slots after its
write, at least 3C cycles later (6 at the smallest C of 2), which is longer than
the read latency of one cycle. The history has a power-of-two number of slots
above 2 N_max + 1, so its slot pointer wraps without a compare.

6. Reset
========

Control state is reset by ``rst_ni``. The running sums, the history and the
pipeline data registers have no reset, because the first slot of every burst
clears the sums and nothing reads a history row of an earlier burst. An
event that finds the event FIFO full is dropped, counted and flagged in a
sticky status bit, so nothing after the input ever waits for the host. The
readies of both slave ports are registered and rise after the first clock edge
out of reset.
