.. ----------------------------------------------------------------------------
.. bps_interface.rst : Kinvara-BPS ports, registers and arithmetic
.. ----------------------------------------------------------------------------

====================================
Kinvara-BPS Interface Specification
====================================

1. Design
=========

Kinvara-BPS recovers the carrier phase of dual-polarization (DP) 64-QAM
symbols by blind phase search and detects and corrects cycle slips with pilot
symbols. It sits behind the equalizer and in front of the demapper and is
usable without Kinvara-LDPC.

Each polarization is estimated on its own. For every symbol the block rotates
the symbol by B test phases over one quadrant, decides the nearest 64-QAM point
for each rotated symbol and sums the squared distances over a window of 2N + 1
symbols centred on the symbol. The test phase with the smallest sum is the raw
estimate. The estimate is unwrapped against the previous one, pilots of known
value fix the absolute quadrant and reveal cycle slips, and the symbol leaves
derotated, with its decisions, its phase index and its flags.

The block takes one DP symbol every C = B / G cycles, where G test phases are
evaluated per cycle. The default build (B = 32, G = 8) takes one symbol every
4 cycles, which is 80 MSym/s at 320 MHz.

The block has one clock (``clk_i``) and one active-low reset (``rst_ni``).
``rst_ni`` can be asserted asynchronously and must be released synchronously to
``clk_i``. The block contains no reset synchronizer and no clock domain
crossing.

2. Ports
========

The following table lists the ports of ``kvr_bps_top``. All AXI signals follow
the AMBA AXI4-Lite and AXI4-Stream rules, and signals of those protocols that
are not listed are not present.

===================  =========  =====  ==========================================
Port                 Direction  Width  Description
===================  =========  =====  ==========================================
``clk_i``            in         1      Clock, 320 MHz target
``rst_ni``           in         1      Reset, active low
``s_axil_awaddr``    in         8      Write address, byte address
``s_axil_awvalid``   in         1      Write address valid
``s_axil_awready``   out        1      Write address ready
``s_axil_wdata``     in         32     Write data
``s_axil_wstrb``     in         4      Write strobes, ignored
``s_axil_wvalid``    in         1      Write data valid
``s_axil_wready``    out        1      Write data ready
``s_axil_bresp``     out        2      Write response, OKAY (0) or SLVERR (2)
``s_axil_bvalid``    out        1      Write response valid
``s_axil_bready``    in         1      Write response ready
``s_axil_araddr``    in         8      Read address, byte address
``s_axil_arvalid``   in         1      Read address valid
``s_axil_arready``   out        1      Read address ready
``s_axil_rdata``     out        32     Read data
``s_axil_rresp``     out        2      Read response, OKAY (0) or SLVERR (2)
``s_axil_rvalid``    out        1      Read data valid
``s_axil_rready``    in         1      Read data ready
``s_axis_tdata``     in         64     Input symbol, section 4.1
``s_axis_tuser``     in         1      Start mark, first symbol of a burst
``s_axis_tvalid``    in         1      Input valid
``s_axis_tready``    out        1      Input ready
``s_axis_tlast``     in         1      Last symbol of a burst
``m_axis_tdata``     out        64     Derotated symbol, section 4.2
``m_axis_tuser``     out        40     Decisions, phases and flags, section 4.2
``m_axis_tvalid``    out        1      Output valid
``m_axis_tready``    in         1      Output ready
``m_axis_tlast``     out        1      Last symbol of a burst
``irq_o``            out        1      Interrupt, active high level
===================  =========  =====  ==========================================

3. Configuration
================

The build parameters are fields of the configuration struct
``kvr_bps_cfg_t``. The following table lists them with their defaults and the
values that are tested.

==================  =======  ========  ==========================================
Field               Symbol   Default   Legal and tested values
==================  =======  ========  ==========================================
``TestPhases``      B        32        16, 32, 64
``PhasesPerCycle``  G        8         4, 8, 16, with G at most B / 2
``SampleWidth``     W        8         8 to 10
``DistWidth``       D        6         5 to 7
``MaxHalfWindow``   N_max    31        3, 7, 15, 31
``EventDepth``      E        8         8
==================  =======  ========  ==========================================

The cycles per symbol slot are C = B / G. The scale of the constellation is
S = 2^(W - 8). The phase index P counts steps of pi / (2B) and is taken
modulo 4B, so it has log2(4B) bits (7 at B = 32).

4. Streams
==========

4.1 Input beat
--------------

Every input beat carries one DP symbol. The four components are 16-bit two's
complement containers, and each is saturated to the W-bit range
[-2^(W-1), 2^(W-1) - 1] on entry. The 64-QAM grid has the levels
(2j - 7) * 8S for j = 0 to 7, which are -56 to +56 at W = 8.

===========  ======  =============================================
Bits         Field   Description
===========  ======  =============================================
[15:0]       XI      X polarization, in-phase
[31:16]      XQ      X polarization, quadrature
[47:32]      YI      Y polarization, in-phase
[63:48]      YQ      Y polarization, quadrature
===========  ======  =============================================

``s_axis_tuser`` marks the first symbol of a burst and ``s_axis_tlast`` the
last. A beat can carry both. At most one beat is accepted in any C
consecutive cycles. ``s_axis_tready`` is driven from a register and does not
depend on ``s_axis_tvalid``, ``s_axis_tuser`` or ``s_axis_tlast``.

4.2 Output beat
---------------

Every accepted symbol leaves exactly once, in order, as one output beat.
``m_axis_tdata`` holds the derotated symbol in the layout of section 4.1,
each component sign-extended from W bits. ``m_axis_tlast`` is 1 on the last
symbol of every burst. The following table gives ``m_axis_tuser``.

===========  ==========  ======================================================
Bits         Field       Description
===========  ==========  ======================================================
[0]          START       First symbol of a burst
[1]          PILOT       The symbol is a pilot (section 5.5)
[2]          JUMP_X      Jump flag of X (section 5.4)
[3]          JUMP_Y      Jump flag of Y
[4]          SLIP_X      A slip of X was detected at this pilot (section 5.5)
[5]          SLIP_Y      A slip of Y was detected at this pilot
[7:6]        0
[10:8]       LEVEL_XI    Decision of XI, level index j (section 5.6)
[13:11]      LEVEL_XQ    Decision of XQ
[16:14]      LEVEL_YI    Decision of YI
[19:17]      LEVEL_YQ    Decision of YQ
[23:20]      0
[31:24]      PHASE_X     Absolute phase index of X, P + B * Q modulo 4B,
                         zero-extended
[39:32]      PHASE_Y     Absolute phase index of Y
===========  ==========  ======================================================

5. Operation
============

5.1 Bursts and slots
--------------------

A burst is the symbols from a beat with the start mark to a beat with
``s_axis_tlast``, one contiguous capture. Symbol k of a burst is the k-th
accepted symbol after its start, from 0. Inside a burst the carrier phase is
taken as continuous, so windows and unwrapping run across any framing of the
data that the burst carries. Nothing is carried from one burst to the next.

The block works in slots of C cycles. An accepted symbol starts a slot. At the
end of a burst of L symbols the block runs N flush slots, which carry no
symbol, so that the last N symbols get their estimates. After a beat with
``s_axis_tlast`` the first beat of the next burst is accepted in the first slot
after the last flush slot. A start mark that arrives while a burst is open is
accepted at once and held. Its slot is the first flush slot of the open burst,
and it starts its own burst in the first slot after the last flush slot, so the
next beat is accepted (N + 1) C cycles after it at the earliest. A burst takes
L + N slots in both cases. The estimate of symbol k is complete in the slot of
symbol k + N, so a symbol waits for the N symbols after it. The last N symbols
of a burst leave the block only after its last beat or the start mark of the
next burst has been seen.

The values of HALF_WINDOW (N), PILOT_PERIOD (K), PILOT_SEED and
JUMP_THRESHOLD (J) that a burst uses are those of the registers in the cycle
in which its first beat is transferred. A register write whose response is
valid in that cycle or earlier applies to the burst. A later write applies
from the next burst on.

5.2 Test phases and rotation
----------------------------

Test phase b, for b = 0 to B - 1, is phi_b = (b - B/2) * pi / (2B), so the test
phases cover [-pi/4, pi/4). The metric of test phase b is that of the symbol
multiplied by exp(-j phi_b).

The coefficient table has 4B entries. Entry k is
COS[k] = floor(256 * cos(k * pi / (2B)) + 0.5), a signed 10-bit value with 8
fraction bits, and SIN[k] = COS[(k + 3B) mod 4B]. The rotation of a point
(x, y) by index k is

.. code-block:: text

   R(x, y, k) = ( (x * COS[k] + y * SIN[k] + 128) >> 8,
                  (y * COS[k] - x * SIN[k] + 128) >> 8 )

where ``>>`` is an arithmetic right shift, which rounds half up. R turns the
point by -k * pi / (2B).

Test phase b = cG + i is evaluated in two steps, once for each polarization.
The coarse step gives (x1, y1) = R(x, y, (cG - B/2) mod 4B) for cycle c of the
slot (0 to C - 1). The fine step gives (x2, y2) = R(x1, y1, i) for i = 0 to
G - 1. Every value x1, y1, x2 and y2 fits in W + 1 bits, so no step
saturates.

5.3 Distance and window
-----------------------

For a component value v the level index j(v) and the clamped error e(v) are

.. code-block:: text

   s    = W - 4                                  (grid spacing 16S = 2^s)
   j(v) = 4 + min(3, max(v - 1, 0) >> s)         for v >= 0
   j(v) = 3 - min(3, (-v - 1) >> s)              for v <  0
   e(v) = min(|v - (2 j(v) - 7) * 2^(s-1)|, 2^(s-1))

so a value on a decision boundary is decided toward zero and 0 is decided as
+8S. The distance of test phase b for one polarization is

.. code-block:: text

   d_b = min(2^D - 1, (e(x2)^2 + e(y2)^2) >> (2(W - 8) + 7 - D))

The window sum of symbol k is the sum of d_b over the symbols k - N to k + N
of the same burst. Symbols outside the burst count nothing, so windows near
the ends of a burst are truncated. A sum has D + ceil(log2(2 N_max + 1)) bits
(12 in the default build) and cannot overflow. The raw estimate b(k) of a
polarization is the b with the smallest window sum, and the lowest such b on a
tie.

5.4 Unwrapping and jump flags
-----------------------------

The phase index of symbol 0 of a burst is P(0) = (b(0) - B/2) mod 4B. For
k >= 1 the step and the index are

.. code-block:: text

   delta(k) = ((b(k) - b(k-1) + B/2) mod B) - B/2
   P(k)     = (P(k-1) + delta(k)) mod 4B

so the phase moves by at most an eighth of a turn per symbol. The jump flag of
symbol k is set when J is not 0, k >= 1 and ``|delta(k)| >= J``. It marks where
the unwrapping may have slipped.

5.5 Pilots, acquisition and slips
---------------------------------

When K is not 0, symbols 0, K, 2K and so on of a burst are pilots. A pilot is a
corner point of the grid in each polarization. Its expected quadrant e comes
from a 15-bit linear feedback shift register per polarization, which is
loaded from PILOT_SEED at the start of the burst. At each pilot, e is bits
[1:0] of the register, and the register then steps once to
{s[13:0], s[14] xor s[13]}. Quadrant q holds the corner
56S * sqrt(2) * exp(j (pi/4 + q pi/2)): 0 is (+, +), 1 is (-, +), 2 is (-, -)
and 3 is (+, -).

Each polarization keeps a quadrant offset Q, which is 0 at the start of a
burst. At a pilot the quadrant qo of the derotated point r (section 5.6) is
0 when r_x >= 0 and r_y >= 0, 1 when r_x < 0 and r_y >= 0, 2 when both are
negative and 3 when r_x >= 0 and r_y < 0. Then:

- At the first pilot of a burst, Q becomes (qo - e) mod 4. This is
  acquisition and is not a slip.
- At a later pilot, q = (qo - Q - e) mod 4. When q is not 0, a cycle slip of
  q quarter turns is detected. Q becomes (Q + q) mod 4, the slip flag of the
  beat is set, the slip counter of the polarization increments and an event
  (section 7) is recorded.

The new Q applies to the pilot itself and to every later symbol. Symbols
between the previous pilot and the slipped one are not corrected. A
quarter-turn step of the carrier does not change the metric, so only pilots
see it, and two opposite steps between two pilots cancel.

5.6 Derotation and decisions
----------------------------

Symbol k of a polarization is derotated by P(k). The products are first kept
at full precision, with 8 fraction bits:

.. code-block:: text

   a = x * COS[P(k)] + y * SIN[P(k)]
   b = y * COS[P(k)] - x * SIN[P(k)]

The derotated point r is ((a + 128) >> 8, (b + 128) >> 8), and each component
of r is saturated to [-(2^(W-1) - 1), 2^(W-1) - 1]. Both r and (a, b) are then
turned by -Q quarter turns, which gives the output u and its full-precision
form (u_a, u_b):

=====  ===============  ===============
Q      (u_x, u_y)       (u_a, u_b)
=====  ===============  ===============
0      (r_x, r_y)       (a, b)
1      (r_y, -r_x)      (b, -a)
2      (-r_x, -r_y)     (-a, -b)
3      (-r_y, r_x)      (-b, a)
=====  ===============  ===============

The beat carries u. The decision of each component is the level index of
section 5.3 taken on the full-precision value, that is j(v) with the shift
s + 8 in place of s applied to u_a and u_b. The phase index of the beat is (P(k) + B * Q) mod 4B.

5.7 Worked example
------------------

At B = 32, G = 8 and W = 8 the corner (56, 56) turned by a constant carrier
phase of +pi/16 arrives as (44, 66). For test phase b = 20 (phi = +pi/16) the
coarse step uses index 0 (COS 256, SIN 0) and leaves (44, 66). The fine step
uses i = 4 with COS[4] = 251 and SIN[4] = 50:

.. code-block:: text

   x2 = (44 * 251 + 66 * 50 + 128) >> 8 = 14472 >> 8 = 56
   y2 = (66 * 251 - 44 * 50 + 128) >> 8 = 14494 >> 8 = 56

Both errors are 0, so d_20 = 0, while b = 19 and b = 21 give 9 and every other
b gives 30 or more. With the same symbol throughout the window, b(k) = 20 and
P(k) = 4, and R(44, 66, 4) = (56, 56). At a first pilot with e = 0, qo is 0, so
Q stays 0. The beat carries (56, 56), decisions 7 and 7 and phase index 4. A
carrier phase of -pi/16 gives b = 12 and phase index 124.

6. Registers
============

6.1 Register map
----------------

The following table lists every register. Offsets are byte addresses on the
8-bit AXI4-Lite address. Every register is 32 bits wide, and bits that no
field occupies read 0 and are ignored on write.

======  ===============  ======  ==========  =================================
Offset  Register         Access  Reset       Description
======  ===============  ======  ==========  =================================
0x00    ID               RO      0x4B425053  Identification
0x04    CAP              RO      see 6.2     Build parameters
0x08    HALF_WINDOW      RW      see 6.3     Window half-length N
0x0C    PILOT_PERIOD     RW      0x00000020  Pilot period K, 0 for none
0x10    PILOT_SEED       RW      0x7FFF0001  Pilot register seeds
0x14    JUMP_THRESHOLD   RW      B / 4       Jump threshold J, 0 for none
0x18    STATUS           W1C     0x00000000  Sticky status
0x1C    IRQ_ENABLE       RW      0x00000000  Interrupt enable
0x20    EVENT            RO      0x00000000  Oldest slip event, read removes it
0x24    EVENT_FILL       RO      0x00000000  Events held
0x28    CTRL             WO      0x00000000  Control, reads 0
0x40    BURSTS           RO      0x00000000  Bursts started
0x44    SYMBOLS          RO      0x00000000  Symbols accepted
0x48    PILOTS           RO      0x00000000  Pilots checked
0x4C    SLIPS_X          RO      0x00000000  Slips detected in X
0x50    SLIPS_Y          RO      0x00000000  Slips detected in Y
0x54    FRAMING_ERRORS   RO      0x00000000  Framing errors
0x58    DROPPED_EVENTS   RO      0x00000000  Events lost to a full FIFO
======  ===============  ======  ==========  =================================

Every other address is unmapped. Address bits 1 and 0 are ignored.

6.2 Fields
----------

The following table gives the fields of the registers that have more than one
or that transform a written value.

================  =======  ===============  ===================================
Register          Bits     Field            Description
================  =======  ===============  ===================================
CAP               [7:0]    TEST_PHASES      B
CAP               [15:8]   PER_CYCLE        G
CAP               [19:16]  SAMPLE_WIDTH     W
CAP               [23:20]  DIST_WIDTH       D
CAP               [29:24]  MAX_HALF_WINDOW  N_max
HALF_WINDOW       [5:0]    N                Bits [5:0] of the written value,
                                            then limited to 1 to N_max
PILOT_PERIOD      [15:0]   K
PILOT_SEED        [14:0]   SEED_X           Seed of the X pilot register
PILOT_SEED        [30:16]  SEED_Y           Seed of the Y pilot register
JUMP_THRESHOLD    [5:0]    J
STATUS            [0]      SLIP             Set by every detected slip
STATUS            [1]      OVERFLOW         Set by every dropped event
STATUS            [2]      FRAMING          Set by every framing error, in
                                            the cycle in which FRAMING_ERRORS
                                            counts it
IRQ_ENABLE        [2:0]    ENABLE           One enable per STATUS bit
EVENT             [15:0]   INDEX            Symbol index of the pilot,
                                            saturated at 65,535
EVENT             [17:16]  QUARTERS         q of section 5.5
EVENT             [24]     POL              0 for X, 1 for Y
EVENT             [31]     VALID            1 when an event was returned
EVENT_FILL        [4:0]    FILL             Events held, 0 to E
CTRL              [0]      CNT_CLEAR        Writing 1 clears the seven
                                            counters
================  =======  ===============  ===================================

6.3 Reset values
----------------

HALF_WINDOW resets to min(15, N_max) and JUMP_THRESHOLD to B / 4 (8 in the
default build). CAP reads 0x1F680820 in the default build.

6.4 Counters
------------

The seven counters are 32 bits wide, wrap at 2^32 and are cleared by reset
and by CNT_CLEAR. The following table gives what each counts.

================  ============================================================
Counter           Increments by one for
================  ============================================================
BURSTS            every burst started, with or without a framing error
SYMBOLS           every accepted input beat
PILOTS            every pilot symbol, the first of a burst included
SLIPS_X, SLIPS_Y  every slip detected in that polarization
FRAMING_ERRORS    every framing error of section 8
DROPPED_EVENTS    every event that found the event FIFO full
================  ============================================================

A beat transferred in cycle n is counted at the end of cycle n + 1. A read
served in cycle n + 1 returns the count without it, one served in cycle n + 2
or later returns it, and a CNT_CLEAR served in cycle n + 1 wins over it. A
start beat that is held while a burst is open (section 5.1) is counted in
SYMBOLS and FRAMING_ERRORS in the same way, and in BURSTS N slots later.

6.5 Access rules
----------------

The following table gives the response to each access that is not a plain
read or write of a mapped register.

==================  ======  =================================================
Access              Resp    Effect
==================  ======  =================================================
Unmapped read       SLVERR  Read data 0
Unmapped write      SLVERR  None
RO register write   OKAY    Ignored
CTRL read           OKAY    Read data 0
EVENT read, empty   OKAY    Read data 0
==================  ======  =================================================

7. Events and interrupt
=======================

Every detected slip records an event (polarization, symbol index of the
pilot, q) in the event FIFO, which holds E events. A read of EVENT returns the
oldest event with VALID set and removes it. When both polarizations slip at
one pilot, the X event is recorded before the Y event. An event that finds the
FIFO holding E events is dropped, DROPPED_EVENTS increments and STATUS.OVERFLOW
is set. A read that removes an event in the same cycle does not make room for
it. What a pilot records in PILOTS, SLIPS_X, SLIPS_Y, DROPPED_EVENTS, STATUS
and the event FIFO is updated after the estimate of the pilot is complete,
and a read served two cycles before the output beat of the pilot is valid, or
later, returns it.

The STATUS bits are sticky and are cleared by writing 1. ``irq_o`` is 1 while
any STATUS bit and its IRQ_ENABLE bit are both 1. It changes in the first
cycle in which a read returns the changed STATUS or IRQ_ENABLE.

8. Errors
=========

The following table gives each error case and its outcome.

=============================  ===============================================
Case                           Outcome
=============================  ===============================================
Start mark while a burst is    The beat is accepted and the open burst is
open                           closed as if its previous beat had carried
                               ``s_axis_tlast``, so its last symbol leaves
                               with ``m_axis_tlast``. The beat starts a new
                               burst after the flush (section 5.1).
                               FRAMING_ERRORS increments and STATUS.FRAMING is
                               set.
Beat without start mark while  The beat starts a burst. FRAMING_ERRORS
no burst is open               increments and STATUS.FRAMING is set.
Event FIFO full                Section 7
Symbol index past 65,535       EVENT.INDEX saturates at 65,535. Pilot
                               positions keep counting.
HALF_WINDOW out of range       Limited to 1 to N_max when written
PILOT_PERIOD 0                 No pilots, Q stays 0 for the burst
PILOT_SEED field of 0          Every expected quadrant of that polarization
                               is 0
=============================  ===============================================

9. Reset
========

Reset clears every burst in flight, the event FIFO, the counters, STATUS and
IRQ_ENABLE, and sets every register to its reset value. While ``rst_ni`` is
low, every ready and valid output, ``m_axis_tlast`` and ``irq_o`` are 0, so
no transfer is accepted in reset. ``rst_ni`` must be held low for at least one
rising edge of ``clk_i``.

The first rising edge of ``clk_i`` with ``rst_ni`` high is edge 1. The
following table gives the first transfer that each port can make after the
release of reset.

==================  ========================================================
Port                First transfer after release
==================  ========================================================
AW, W and AR        The readies rise after edge 1, so a request presented
                    from the release is accepted at edge 2
B and R             After the request, as in normal operation
Input stream        ``s_axis_tready`` rises after edge 1, so a beat
                    presented from the release is accepted at edge 2
Output stream       ``m_axis_tvalid`` stays 0 until a beat is ready
``irq_o``           0 until an enabled STATUS bit is set
==================  ========================================================

A transaction or transfer in progress when reset is asserted is lost, and so
is a held start beat that has not started its burst. After
release the input stream should start with the first beat of a burst.

10. Concurrent requests
=======================

The following table gives the outcome wherever two requests meet on one
address or resource. An AXI4-Lite access is served in the cycle before its
response is valid. A read returns the state of that cycle, and a write
changes the state from the next cycle on. Where the order is free, either
outcome can be seen and a testbench must accept both.

===============  ============================  ==============================
Resource         Requests                      Outcome
===============  ============================  ==============================
AXI4-Lite slave  Read and write presented in   The write is served first, and
                 the same cycle                the read returns the state
                                               after it
Run-time         Write and the first beat of   Section 5.1
register         a burst
Event FIFO       Read of EVENT and a new       Order free. A read of an empty
                 event in one cycle            FIFO returns VALID 0.
Event FIFO       New event while full and a    The event is dropped
                 read in one cycle
STATUS           Event and write of 1 to the   The set wins and the bit stays
                 same bit in one cycle         1
Counter          Read during an increment      Order free, the read returns
                                               the value before or after
Counter          CNT_CLEAR and an increment    The clear wins and the event
                 in one cycle                  is not counted
===============  ============================  ==============================

11. Performance targets
=======================

The following table gives the targets of the design. They are requirements,
not measured results.

==================  ==========================================================
Target              Value and condition
==================  ==========================================================
Clock               320 MHz
Burst time          At most (4,096 + N) * C + 16 cycles per burst for
                    back-to-back bursts of 4,096 symbols with N = 15 and
                    K = 32, with the output always ready
Symbol error ratio  At most 1.1 times that of the floating-point BPS with the
                    same B, N, pilots and slip rule, at the SNR where the
                    latter is 1e-2, at a linewidth-symbol-time product of
                    2e-5 with an arbitrary fixed phase between X and Y, over
                    64 fixed-seed bursts of 4,096 symbols
Slips               Every pilot interval with one injected quarter-turn step
                    is detected at its closing pilot and corrected from there
                    on, and every phase step of close to an eighth of a turn
                    sets a jump flag
Cells               At most 30,000 standard cells in the default build,
                    memory macros counted apart
==================  ==========================================================

A symbol error is a wrong level in either component of one polarization, so
the symbol error ratio is taken over both polarizations of every symbol,
pilots included (524,288 in 64 bursts of 4,096 symbols). The floating-point
BPS takes the block's input samples and follows section 5 in exact
arithmetic. Its test phases and derotation are exact rotations without
rounding or saturation, its distance is the squared distance to the nearest
grid point without clamping, scaling or saturation, and it decides each
component to the nearest level.
