.. ----------------------------------------------------------------------------
.. bps_test_plan.rst : Kinvara-BPS cases, cover points and runs
.. ----------------------------------------------------------------------------

=======================
Kinvara-BPS Test Plan
=======================

1. Verification
===============

Kinvara-BPS is tested at the top level against a reference model written from
the Kinvara-BPS Interface Specification alone. The model in ``dv/bps/model``
is transaction level and bit-exact per output beat. The testbench
``kvr_bps_tb`` in ``dv/bps/tb`` runs case scripts against ``kvr_bps_top``.
Each script is written by the case generator ``kvr_bps_cases.py`` into the
build folder, so every expected output beat, register value, event and
interrupt level comes from the model and never from the design.

The model in turn is checked against the floating-point BPS
(``kvr_bps_float.py``), which rotates continuously, decides the nearest grid
point and sums unclamped squared distances, with the same window, unwrapping,
pilots and slip rule. The NumPy channel (``kvr_bps_channel.py``) sends random
64-QAM with pilots on corner points, Wiener phase noise common to X and Y, a
fixed phase between X and Y, AWGN at a given Es/N0 and phase steps at known
positions.

``make -C dv/bps test`` runs the model self-tests and every case at the
default build (B 32, G 8, W 8, D 6, N_max 31) with two model seeds, and
``MODEL_SEEDS=20`` widens that to seeds 1 to 20. The build is made once per
configuration with Verilator ``--binary --timing --assert`` and reused for
every case and seed.

2. Testbench
============

2.1 Structure
-------------

The testbench reuses the bus-functional models of the Kinvara-LDPC testbench
in ``dv/tb`` without change. The following table lists its parts.

==========================  ===================================================
Part                        Role
==========================  ===================================================
``kvr_axil_master``         AXI4-Lite master with random channel delays and
                            response readiness, no delay on the first access
                            after reset
``kvr_axis_source``         Input stream with random gaps. Its 65-bit word
                            carries ``s_axis_tuser`` above ``s_axis_tdata``.
``kvr_axis_sink``           Output stream with random stalls and long holds.
                            Its 105-bit word holds ``m_axis_tlast``,
                            ``m_axis_tuser`` and ``m_axis_tdata``, so a whole
                            beat is compared in order with the expected one.
``kvr_tb_watchdog``         Fails the run after 200,000 cycles without an
                            accepted beat or a finished command, paused while
                            the sink is held
``kvr_bps_tb_checks``       Protocol checks and cover points (section 2.3)
``kvr_bps_tb``              Clock, reset, script interpreter and end-of-case
                            checks
==========================  ===================================================

Traffic is random from a fixed seed. Each run takes its source gap and sink
stall percentages in turn from the set (0, 0), (20, 20), (50, 0), (0, 50),
(30, 70) and (10, 10). A case fails on any failed check, on input beats never
accepted, on expected output beats that never arrived, on any output beat in
the 200 quiet cycles at the end and when it checked nothing.

2.2 Script commands
-------------------

The following table lists the commands of a case script. Values are
hexadecimal and counts decimal.

==========================================  ===================================
Command                                     Action
==========================================  ===================================
``wr ADDR DATA RESP [STRB]``                Write with all strobes unless STRB
                                            is given, and check the response
``rd ADDR DATA MASK RESP``                  Read and check data under the mask
                                            and the response. DATA may list
                                            choices joined by ``|``, or three
                                            groups joined by ``/`` that the
                                            last timed access picks.
``wrrd WA WD WRESP RA RD RMASK RRESP``      Write and read presented in the
                                            same cycle
``poll ADDR DATA MASK``                     Read until the data matches
``in START LAST DATA``                      Queue one input beat
``out LAST USER DATA``                      Queue one expected output beat
``outif ORDERS LAST USER DATA``             Queue the beat only when the order
                                            of the last timed access is one of
                                            the digits in ORDERS
``outwait COUNT``                           Wait for COUNT output beats since
                                            reset
``outcount LOW HIGH``                       Check the output beats since reset
``inwait``                                  Wait until every queued input beat
                                            was accepted
``drain``                                   Wait for the input queue and every
                                            expected output beat
``wait CYCLES``                             Idle cycles
``reset CYCLES``                            Reset in the middle of traffic
``powerup EDGES``                           Power-up reset of EDGES rising
                                            edges in place of 4, legal only
                                            as the first command
``irq LEVEL``                               Check ``irq_o``, one level or three
                                            joined by ``/``
``irqwait LEVEL CYCLES``                    Check ``irq_o`` reaches the level
                                            within CYCLES
``traffic GAP STALL``                       Change the gap and stall
                                            percentages
``sinkhold CYCLES``                         Hold ``m_axis_tready`` low
``mark NAME``                               Print the cycle
``anchor``                                  Start counting events from here
``learn KIND COUNT``                        Wait for event COUNT of KIND and
                                            keep its cycle after the anchor
``timed KIND COUNT OFFSET ACCESS``          Start ACCESS (a ``wr`` or ``rd``
                                            command) in the background, aimed
                                            OFFSET cycles from the learned
                                            event
``timedwait``                               Wait for the timed access and its
                                            event, then check the response
==========================================  ===================================

The kinds of event are ``in`` (an input beat accepted at the port), ``held``
and ``start`` (the cycle after a start beat accepted in an open burst, and the
cycle after the start of a burst, which the specification gives as the cycles
of their counts), and the strobes ``symbol``, ``burst``, ``framing``, ``slip``
and ``pilot`` on the ports of the ``u_csr`` instance, which the testbench reads
by hierarchical reference. ``held`` and ``start`` are taken at the ports.
A register access acts at the clock edge that raises its response, and a
strobe at the edge after its cycle, so the two meet when the response rises in
the cycle after the strobe. A first input beat uses the registers of its own
cycle, so a write meets it when the response rises in the cycle of the
transfer. ``timedwait`` names the order (0 access first, 1 same cycle, 2 event
first) from the cycles that it saw, and the order picks the expected group.
Where the specification leaves the order free, the group of the same cycle
holds two values, and the one that was read decides the later groups as
order 0 or 2.

An order case repeats one stimulus from reset with the input always valid and
the output always ready. The first pass learns the cycle of the event after
the anchor, and each later pass aims the access at one offset from -3 to +3.

Reset is asserted at a falling clock edge, and every ready and valid output,
``m_axis_tlast`` and ``irq_o`` must be 0 before the next rising edge. At the
assertion the source drops every queued input beat and the sink drops every
expected output beat, because the specification loses all traffic in flight.
From then on any output beat must match the expectations queued after the
reset, so a beat of the old burst that leaves after reset fails the case. The
generator starts a new model segment with the reset values of every register.

A burst uses the registers that the generator holds when its first beat is
queued. Before a write of a run-time register, the generator inserts
``inwait`` when a burst start may still wait in the queue, so the write
never races the first beat of a burst. Only ``first_beat_writes`` and
``held_writes`` place a write against a first beat, with ``timed``.

2.3 Protocol checks
-------------------

The following table lists the checks that run in every case.

===============================  ==============================================
Check                            Rule
===============================  ==============================================
Input rate                       Two accepted input beats are at least C cycles
                                 apart
Outputs in reset                 Every ready and valid output,
                                 ``m_axis_tlast`` and ``irq_o`` are 0 at every
                                 rising edge in reset
Release of reset                 No ready is high at edge 1. AW, W, AR and an
                                 input beat presented from the release are
                                 accepted at edge 2.
Held outputs                     An output beat, a write response and a read
                                 response stay valid and unchanged until
                                 accepted
Output order                     Every output beat equals the next expected
                                 beat
Input ready                      ``s_axis_tready`` keeps its value while
                                 ``s_axis_tvalid``, ``s_axis_tuser`` and
                                 ``s_axis_tlast`` are flipped and restored in
                                 turn between two edges in every cycle out of
                                 reset
Held start beat spacing          After a start beat accepted in an open burst,
                                 the next input beat is accepted no earlier than
                                 (N + 1) C cycles later, with N the half-window
                                 of the open burst. When the held beat also
                                 carries tlast, the bound is (N + N' + 1) C,
                                 with N' its own half-window.
Burst end spacing                After a beat with tlast, the next input beat is
                                 accepted no earlier than (N + 1) C cycles
                                 later, with N the half-window of the burst
Interrupt level                  ``irq_o`` equals the OR of every STATUS bit
                                 with its IRQ_ENABLE bit in every cycle out of
                                 reset, from the port writes and the ``u_csr``
                                 strobes, each change seen in the cycle after
                                 the edge at which it acts, a set winning over
                                 a write of 1. The netlist build has no
                                 strobes and skips it.
===============================  ==============================================

The spacing checks follow N from the HALF_WINDOW writes seen at the port. A
write whose response rises in the cycle of a first beat, held or not, gives
that burst its N.

3. Reference model
==================

``test_model.py`` checks the model before any case is written. The following
table lists its tests.

==================================  ===========================================
Test                                Checks
==================================  ===========================================
``worked_example``                  d of every test phase for (44, 66), COS[4]
                                    and SIN[4], R(44, 66, 4), the products
                                    (14,344, 14,366), and the beat
                                    (56, 56) with decisions 7 and phase index 4
                                    for +pi/16 and 124 for -pi/16
``coefficients``                    Table ends and signs for B 16, 32 and 64
``levels_and_errors``               Level boundaries, clamped error and input
                                    saturation for W 8 to 10
``full_precision_levels``           Level index of full-precision values below,
                                    on and above the boundaries for W 8 and 10
``full_precision_decisions``        Products a of 4,095, 4,096, 4,097 and 4,160
                                    and their negatives at P = 4 for each Q.
                                    The decisions follow the quarter-turned
                                    products, the beat keeps the rounded point,
                                    and the rounded point decides four of the
                                    eight the other way.
``rotation_range``                  x1, y1, x2 and y2 stay in W + 1 bits at
                                    full-scale inputs
``window_truncation``               Truncated windows at both burst ends, ties
                                    to the lowest b
``unwrapping``                      delta, P and jump flags, J of 0
``lfsr``                            First quadrants, seed 0, period 32,767
``constant_phase_against_float``    Noiseless constant phases of both signs:
                                    the model and the floating-point BPS both
                                    return the transmitted symbols
``float_phase_index``               Floating-point phase index at +pi/16
``quarter_step_slip``               Slip event, flags, counters and correction
                                    from the closing pilot on
``eighth_step_jump``                Jump flags at an eighth-turn step only
``no_pilots``                       K of 0 gives no pilots and Q of 0
``framing``                         Both framing errors, one-symbol bursts and
                                    an open burst holding its last N symbols
``registers``                       HALF_WINDOW limits, reset values, CAP,
                                    event FIFO view and EVENT word
==================================  ===========================================

4. Cases
========

4.1 Case list
-------------

The following table lists the cases of ``kvr_bps_cases.py``. Every case
compares every output beat with the model, and most also read the counters.

========================  ==================================================  =================
Case                      Content and checks                                  Covers
========================  ==================================================  =================
``worked_example``        Corner (56, 56) at +pi/16 and -pi/16, phase index   Section 5.7, BR-1
                          4 and 124, decisions 7
``constant_phase``        Noiseless constant phases of both signs from pi/16  BR-1
                          to 2.9 rad. The generator requires the model and
                          the floating-point BPS to return the transmitted
                          symbols.
``decision_boundaries``   Four bursts of corners at +pi/16 with points whose  Section 5.6
                          products land on and within 256 of every decision
                          boundary, each Q in X and Y. Every burst aims one
                          point exactly at each boundary of XI, XQ, YI and
                          YQ. The generator requires, per burst, 12
                          products exactly on a boundary and 40 beats on
                          which a slicer of the rounded point decides
                          otherwise, and over the case a product exactly on
                          each of the seven boundaries of XI, XQ, YI and YQ.
``xy_phase``              X-to-Y phases of 0.6, -1.1 and 2.4 rad at 30 dB     BR-3
``short_bursts``          Back-to-back bursts of 1, N, N + 1 and 2N + 2       BR-4, section 5.1
                          symbols at N of 2, 15 and 1
``half_window_limits``    Writes of 0, 40, 63, N_max and 1, then bursts at    Sections 6.2, 8
                          N = 1 and N = N_max
``full_scale_noise``      Random full-scale containers at N_max, every        BR-4, section 4.1
                          distance saturated
``start_after_gap``       N = 1, an open burst held for 600 cycles, then      BR-6
                          closed by a start mark. Its last symbol must not
                          leave before the mark and must carry tlast.
``framing_errors``        Start mark in an open burst, beats outside a        Section 8
                          burst, FRAMING_ERRORS, STATUS.FRAMING, irq_o
``one_symbol_bursts``     Twelve bursts with both marks on one beat, K = 1    Section 4.1
``window_bursts``         Back-to-back bursts of exactly 2N + 1 symbols at    Sections 5.1, 11
                          N of 1, 2 and N_max, then one burst of 4,096
                          symbols at N_max
``output_full``           64 one-symbol bursts at N = 1 and K = 1 while the   Section 4
                          output is held for 4,000 cycles, so every output
                          entry and input credit is taken
``restart_marks``         Start marks right after a start, after one beat,    Sections 5.1, 8
                          at random positions, back to back, after tlast
                          and on one-symbol bursts, at N of 1, 2, 4, 9 and
                          N_max under five gap and stall settings.
                          FRAMING_ERRORS, STATUS.FRAMING, events, irq_o.
``quarter_slips``         One quarter or half-turn step per pilot interval    BR-7, section 5.5
                          in X, Y and both. Detection at the closing pilot,
                          correction from there on, events in order,
                          SLIPS_X, SLIPS_Y, STATUS.SLIP, irq_o.
``eighth_steps``          Steps of close to an eighth of a turn set jump      BR-7, section 5.4
                          flags near the step and nowhere else, J of 2 and 0
``pilot_periods``         K of 0, 1, 2, 1,000 and 65,535, seed fields of 0    Sections 5.5, 8
``event_overflow``        Ten slips into the eight-entry FIFO,                Section 7
                          DROPPED_EVENTS, STATUS.OVERFLOW, irq_o, W1C,
                          CNT_CLEAR
``index_saturation``      Slip at the pilot of symbol 65,600, EVENT.INDEX     Section 8
                          of 65,535
``mid_burst_writes``      Writes of N, K, seeds and J inside an open burst    Section 5.1
                          apply from the next burst on
``access_rules``          Reset values of every register, unmapped reads and  Sections 6, 10
                          writes, RO writes, CTRL and empty EVENT reads,
                          ignored bits and strobes, address bits 1 and 0,
                          same-cycle
                          write and read, counters and CNT_CLEAR
``event_orders``          EVENT read of an empty FIFO, of a FIFO with one     Sections 7, 10
                          event and of a full FIFO, and a write of 1 to
                          STATUS.SLIP, each at offsets -3 to +3 from a slip.
                          EVENT_FILL, DROPPED_EVENTS, STATUS, irq_o and the
                          events read after.
``count_orders``          Write of 1 to STATUS.FRAMING at offsets -3 to +3    Sections 6.4, 10
                          from a framing error, and CNT_CLEAR at offsets -3
                          to +3 from the SYMBOLS and from the BURSTS
                          increment of a beat
``first_beat_writes``     HALF_WINDOW write with its response at offsets -3   Sections 5.1, 10
                          to +3 from the first beat of a burst. The burst
                          takes the new N when the response is valid in that
                          cycle or earlier, and the next burst always does.
``held_writes``           Writes of HALF_WINDOW, PILOT_PERIOD, PILOT_SEED     Sections 5.1, 10
                          and JUMP_THRESHOLD with the response at offsets
                          from -3 to N C + 3, at most 16, from the transfer
                          of a held start beat, with N the open burst's
                          half-window (1 to 3). The held burst takes the new
                          value when the response is valid in the transfer
                          cycle or earlier, and the burst after it always
                          does. BURSTS, SYMBOLS, FRAMING_ERRORS, PILOTS.
``restart_credit``        Open bursts one symbol shorter than the output      Sections 5.1, 8
                          FIFO depth (40 in the default build), as long,
                          one longer and N longer, each closed by start
                          marks, one with tlast, while the output is held
                          long enough to take every credit, at N of 1, 2
                          and N_max. Outputs, counters and STATUS after the
                          release.
``held_counts``           BURSTS, SYMBOLS and FRAMING_ERRORS read at offsets  Sections 6.4, 10,
                          -3 to +3 from the counts of a held start beat       VF-1
                          (N of 2, and with tlast at N C of at least 4), of
                          a start beat after tlast and of a beat without
                          start mark. A counter may change only in the
                          cycle after the event where the specification
                          counts it.
``clear_orders``          CNT_CLEAR at offsets -3 to +3 from a PILOTS         Sections 6.4, 10
                          increment, an X slip, a Y slip, a dropped event
                          and the framing error of a held start beat.
                          PILOTS, SLIPS_X, SLIPS_Y, DROPPED_EVENTS,
                          FRAMING_ERRORS and SYMBOLS after the clear,
                          EVENT_FILL, STATUS, BURSTS.
``status_orders``         Write of 1 to STATUS.OVERFLOW at offsets -3 to +3   Sections 7, 10
                          from a dropped event, and IRQ_ENABLE writes that
                          enable SLIP, OVERFLOW or FRAMING or disable SLIP
                          at offsets -3 to +3 from the set of that bit.
                          STATUS, IRQ_ENABLE, DROPPED_EVENTS, EVENT_FILL,
                          ``irq_o``.
``reset_traffic``         Reset with beats in flight and with the output      Section 9
                          held, register and counter values after reset,
                          a stream beat, a write and a read from the release
``reset_one_edge``        Power-up reset of one rising edge from random       Section 9
                          state, then a burst. Resets of one edge while a
                          burst is taken and sent, at 2C successive cycles
                          after its 40th output beat, each followed by a
                          burst. Outputs, counters and STATUS.
``reset_two_edges``       As ``reset_one_edge`` with resets of two edges      Section 9
``random_traffic``        Random bursts, missing marks and registers with     Sections 5, 8
                          sink holds of 1,000 to 4,000 cycles
========================  ==================================================  =================

4.2 Parameter builds
--------------------

``make -C dv/bps params`` builds the configurations below and runs the cases
``worked_example``, ``short_bursts``, ``half_window_limits``,
``full_scale_noise``, ``quarter_slips``, ``start_after_gap``, ``access_rules``,
``decision_boundaries``, ``restart_marks`` and ``held_writes`` on each,
bit-exact against the model of that configuration. Together the builds take every legal value of each build
parameter of the Kinvara-BPS Interface Specification, section 3 (B of 16, 32
and 64, G of 4, 8 and 16, W of 8, 9 and 10, D of 5, 6 and 7, N_max of 3, 7, 15
and 31), and every window sum width from 8 to 13 bits.

A window of 7 symbols at B = 64 cannot hold the phase index against many of
the boundary points of ``decision_boundaries``. Wherever a point that is not
exactly on a boundary moves the phase index, the generator gives it a new
target of the same kind (deciding otherwise on the rounded point, or not) near
another boundary, taking the one of six candidates whose distance drops least
within two test phases. A point exactly on a boundary keeps its boundary.
Instead, the corners of its window are turned to the nearest phase index
within B/16 of +pi/16 at which an exact point exists and the window holds the
estimate. At W = 8 each boundary has a single exact point per phase index, and
at ``b64_g16_w8_d7_n3`` most exact points are therefore derotated one phase
index off +pi/16.

The following table lists the builds, named b<B>_g<G>_w<W>_d<D>_n<N_max>.

======================  =====  ==============================================
Build                   C      Purpose
======================  =====  ==============================================
``b16_g8_w8_d6_n31``    2      N = 1 at C = 2 (BR-5, BR-6)
``b16_g4_w9_d5_n7``     4      W 9 and N_max 7
``b32_g16_w10_d7_n31``  2      D 7 with full-scale noise at N = 31 (BR-4),
                               widest window sum
``b64_g16_w8_d7_n3``    4      B 64 and N_max 3
``b64_g4_w10_d6_n15``   16     Longest slot and N_max 15
``b32_g4_w8_d5_n3``     8      D 5 and N_max 3, narrowest window sum
======================  =====  ==============================================

4.3 Performance and accuracy
----------------------------

``make -C dv/bps perf`` sends six back-to-back bursts of 4,096 symbols with
N = 15 and K = 32, the input always valid and the output always ready. The
cycles between the last beats of successive bursts must not exceed
(4,096 + N) x C + 16 (16,460 in the default build), and the run fails when
any span is over (BR-2).

``make -C dv/bps accuracy`` finds by bisection the Es/N0 at which the
floating-point BPS makes a symbol error ratio of 1e-2, with N = 15, K = 32,
a linewidth-symbol-time product of 2e-5, a fixed X-to-Y phase of 0.7 rad and
64 fixed-seed bursts of 4,096 symbols. The floating-point BPS works on the
block's own input samples. The run compares every beat of the RTL with the
model and fails when the RTL symbol error ratio is above 1.1 times the
floating-point one. A symbol error is a wrong level in either component of
one polarization, and pilots count as symbols. The ratio before the input
rounding is reported beside it.

5. Cover points
===============

``kvr_bps_tb_checks`` counts the port events below in every run. The ``test``
target adds them over the whole case set and fails when one is never hit. The
same-cycle points take the cycles of an access and of a CSR strobe as in
section 2.2.

=======================  ======================================================
Cover point              Event
=======================  ======================================================
``in_back_to_back``      Input beats accepted exactly C cycles apart
``in_stalled``           Input beat waiting with ``s_axis_tready`` low
``in_both_marks``        Input beat with both the start mark and tlast
``out_stalled``          Output beat waiting with ``m_axis_tready`` low
``out_back_to_back``     Output beats in consecutive cycles
``out_start``            Output beat with START
``out_pilot``            Output beat with PILOT
``out_slip_x``           Output beat with SLIP_X
``out_slip_y``           Output beat with SLIP_Y
``out_slip_both``        SLIP_X and SLIP_Y on one beat
``out_jump_x``           Output beat with JUMP_X
``out_jump_y``           Output beat with JUMP_Y
``out_last``             Output beat with tlast
``read_error``           Read response SLVERR
``write_error``          Write response SLVERR
``write_with_read``      AW accepted with AR valid in the same cycle
``irq_rise``             ``irq_o`` rising
``reset_out_valid``      Reset asserted with an output beat valid
``in_from_release``      Input beat accepted at edge 2
``aw_from_release``      Write address accepted at edge 2
``ar_from_release``      Read address accepted at edge 2
``in_restart``           Start mark accepted while a burst is open
``in_restart_twice``     The same, right after another start mark
``ready_probe_open``     Input ready probed while high in an open burst
``same_event_read``      EVENT read in the cycle of a slip event
``same_full_read``       The same with the event FIFO full
``same_status_clear``    Write of 1 to a STATUS bit in the cycle of its set
``same_count_clear``     CNT_CLEAR in the cycle of a SYMBOLS or BURSTS increment
``same_write_start``     Run-time write response valid in the cycle of a first
                         beat
``next_write_start``     The same one cycle after the first beat
``same_write_held``      Run-time write response valid in the transfer cycle of
                         a held start beat
``write_during_hold``    Run-time write response valid after the transfer of a
                         held start beat and no later than its start
``restart_no_credit``    Start mark waiting in an open burst while the accepted
                         symbols that have not left take every credit
``held_next_exact``      Input beat accepted exactly at the bound of the held
                         start beat spacing check
``same_held_read``       Read of SYMBOLS or FRAMING_ERRORS served in the cycle
                         in which a held start beat is counted
``same_start_read``      Read of BURSTS served in the cycle in which a held
                         burst is counted
``same_clear_pilot``     CNT_CLEAR in the cycle of a PILOTS increment
``same_clear_slip_x``    CNT_CLEAR in the cycle of an X slip
``same_clear_slip_y``    CNT_CLEAR in the cycle of a Y slip
``same_clear_framing``   CNT_CLEAR in the cycle of a framing error
``same_clear_dropped``   CNT_CLEAR in the cycle of a dropped event
``same_overflow_clear``  Write of 1 to STATUS.OVERFLOW in the cycle of a dropped
                         event
``same_enable_set``      IRQ_ENABLE write in the cycle in which a STATUS bit is
                         set
=======================  ======================================================

Coverage builds add cover points of their own. The files ``kvr_bps_*cover.sv``
in ``dv/coverage`` bind them into ``kvr_bps_top`` and into the units, where
they watch the ports of the unit and, for the event FIFO and the output FIFO,
its fill. The metric and window points are also bound into the unit
testbenches. The rows of ``dv/coverage/cover_points.txt`` name expression
points of the RTL. ``make -C dv/coverage bps-coverage`` fails when any point
below is never hit. The following table lists them, with N the half window of
the burst.

================================  ============================================
Cover point                       Event
================================  ============================================
``cov_bps_burst_one``             Burst of one symbol closed at the input
``cov_bps_burst_short``           Burst of 2 to 2N symbols closed
``cov_bps_burst_window``          Burst of exactly 2N + 1 symbols closed
``cov_bps_burst_4096``            Burst of 4,096 symbols closed
``cov_bps_framing_start_open``    Start mark accepted while a burst is open
``cov_bps_framing_no_start``      Beat without start mark accepted while no
                                  burst is open
``cov_bps_output_held_long``      Output beat held for more cycles than the
                                  output FIFO has entries
``cov_bps_reset_mid_burst``       Reset asserted in an open burst
``cov_bps_write_after_reset``     AW and W accepted at edge 2
``cov_bps_read_after_reset``      AR accepted at edge 2
``cov_bps_beat_after_reset``      Input beat accepted at edge 2
``cov_bps_pilot_off``             Output burst closed without a pilot (K = 0)
``cov_bps_pilot_every``           Output burst of two or more symbols, all
                                  pilots (K = 1)
``cov_bps_pilot_period``          Output burst closed with pilots and other
                                  symbols (K above 1)
``cov_bps_half_window_one``       First slot of a burst with N = 1 (ingest)
``cov_bps_half_window_max``       First slot of a burst with N = N_max
                                  (ingest)
``cov_bps_slip_x_plus_one``       Slip of +1 quarter turn in X (derotator)
``cov_bps_slip_x_plus_two``       Slip of +2 quarter turns in X
``cov_bps_slip_x_minus_one``      Slip of -1 quarter turn in X
``cov_bps_slip_y_plus_one``       Slip of +1 quarter turn in Y
``cov_bps_slip_y_plus_two``       Slip of +2 quarter turns in Y
``cov_bps_slip_y_minus_one``      Slip of -1 quarter turn in Y
``cov_bps_jump_x``                Jump flag in X (tracker)
``cov_bps_jump_y``                Jump flag in Y (tracker)
``cov_bps_event_full``            Event FIFO full (CSR)
``cov_bps_event_overflow``        Slip event dropped by a full FIFO
``cov_bps_event_push_both``       X and Y events written in one cycle
``cov_bps_event_drop_both``       X and Y events dropped in one cycle
``cov_bps_event_drop_y_only``     Y event dropped while the X event of the
                                  same pilot, if any, was written
``cov_bps_output_all_credits``    Every output FIFO entry and output register
                                  taken (egress)
``cov_bps_output_skid``           Read data caught by the skid register
``cov_bps_window_half_one``       First slot with N = 1 (window)
``cov_bps_window_half_max``       First slot with N = N_max (window)
``cov_bps_window_retire_max``     Retiring slot with N = N_max (window)
``cov_bps_window_flush_slot``     Flush slot without a symbol (window)
``cov_bps_metric_back_to_back``   Slots exactly C cycles apart (metric)
``cov_bps_metric_saturated``      Distance at its saturated value (metric)
``cov_bps_metric_zero``           Distance of zero (metric)
================================  ============================================

6. Review findings
==================

The following table names the case or run that covers each finding of the
Kinvara-BPS Design Review.

=====  ===========================================================================
ID     Case or run
=====  ===========================================================================
BR-1   ``worked_example`` and ``constant_phase``, with the model checked against
       the floating-point BPS in ``constant_phase_against_float`` and in the case
       generator
BR-2   ``perf``
BR-3   ``xy_phase`` and ``accuracy``
BR-4   ``short_bursts`` and ``full_scale_noise``, the latter also at
       ``b32_g16_w10_d7_n31``
BR-5   ``half_window_limits`` and ``short_bursts`` at ``b16_g8_w8_d6_n31``
       (N = 1, C = 2, back-to-back slots), and the window unit cases
       ``half_window_1`` and ``back_to_back`` at the same build
BR-6   ``start_after_gap``, also at ``b16_g8_w8_d6_n31``
BR-7   ``quarter_slips``, ``event_overflow`` and ``eighth_steps``
=====  ===========================================================================

7. Unit testbenches
===================

The metric and the window have testbenches of their own in ``dv/bps/unit``,
run by ``make bps-test``. A generator writes the stimulus and the values that
the reference model expects, and the testbench drives the unit at full rate
with slot requests every C cycles and compares every output. The following
table lists the cases and the builds.

==========  ================================================  ====================
Unit        Cases                                             Builds
==========  ================================================  ====================
metric      ``worked_example``, ``random``, ``full_scale``,   default,
            ``zero``, ``boundary``, ``gaps``                  ``b16_g8_w8_d6_n31``,
                                                              ``b32_g8_w10_d6_n31``
window      ``truncated``, ``back_to_back``, ``ties``,        default,
            ``half_window_1``, ``half_window_max``,           ``b16_g8_w8_d6_n31``,
            ``saturation``, ``random_bursts``                 ``b32_g8_w8_d7_n31``
==========  ================================================  ====================

``make -C dv/bps/unit faults`` applies four deliberate test faults to copies of
the units (distance shift, rotation width, sum width, history depth) and
checks that each one fails.

8. Mutants
==========

The block has its own table of 30 one-line faults, ``dv/mutants/bps_mutants.tsv``,
drawn by ``dv/mutants/draw.py --block bps`` with 15 rows in control units
(``kvr_bps_csr``, ``kvr_bps_ingest``, ``kvr_bps_egress``, ``kvr_bps_track``)
and 15 in datapath units (``kvr_bps_metric``, ``kvr_bps_window``,
``kvr_bps_derot``). Each row runs the top-level case set of ``make bps-test``
on a copy with its fault, and ``make bps-mutants`` runs the whole table. The
first draw had a row in the elaboration check of the cosine fold, which does
not build, so it left the table and one datapath row was drawn in its place.

In the last full run 24 of the first 30 rows were killed. Two survivors
(rows 6 and 13, the reset and the hold of the register shadow) showed that the
ingest unit kept its own copy of the burst's registers, so the shadow was never
read. The ingest unit now reads the shadow for the whole burst, and both rows
are killed. The three rows that no test can kill are listed in
``dv/mutants/bps_waivers.tsv`` with their reasons. Rows 16 and 29 are
equivalent, which ``make bps-equivalence`` proves with eqy. Row 24 changes the
reset value of a flag that every burst start rewrites before it is read, and
it is waived.

9. Results
==========

The following table gives the figures of the last runs of the performance and
accuracy targets, with the decisions of section 5.6 taken on the
full-precision products. Every beat of both accuracy runs matched the model.

=======================================  ======================  ===============
Run                                      Figure                  Target
=======================================  ======================  ===============
``make -C dv/bps perf``                  16,444 cycles per       16,460 cycles,
                                         burst                   met
``make -C dv/bps accuracy``              SER 1.020e-2 at         1.100e-2, met
                                         22.553 dB
``make -C dv/bps accuracy``              SER 1.006e-2 at         1.100e-2, met
``CONFIG=b32_g16_w10_d7_n31``            22.507 dB
=======================================  ======================  ===============

The limit is 1.1 times the symbol error ratio of the floating-point BPS on the
block's input samples, which is 9.998e-3 at W = 8 and 1.000e-2 at W = 10.
Before input rounding the floating-point BPS makes 9.542e-3 and 9.964e-3. The
fixed-point model gives the same ratio as the RTL in both builds. The design
that decided the rounded point made 1.139e-2 in the default build and missed
the limit.

``make -C dv/coverage bps-coverage`` runs the model self-tests, the
top-level cases at the default build and the unit cases, all in coverage
builds, and merges their data. Only the block's own files are measured, and
the shared RAM and clock-gate wrappers count in the decoder's report.
``kvr_bps_top.sv`` has no line or branch point. The exclusions and their
reasons are listed in ``dv/coverage/bps_exclusions.lcovrc``. They are
constant functions that run only at elaboration and functions whose branches
all end in return, where Verilator records no hit. The last run took 309 s
with two jobs, every run passed and every cover point of section 5 was hit.
The following table gives its figures after the exclusions, with the figures
before them in brackets.

=========================  ======================  ======================
File                       Lines                   Branches
=========================  ======================  ======================
``kvr_bps_csr.sv``         154 of 154 (154/154)    68 of 68 (68/68)
``kvr_bps_derot.sv``       94 of 94 (106/134)      26 of 26 (27/34)
``kvr_bps_egress.sv``      62 of 62 (62/62)        26 of 26 (26/26)
``kvr_bps_ingest.sv``      124 of 124 (126/129)    65 of 65 (66/67)
``kvr_bps_metric.sv``      33 of 33 (33/41)        76 of 76 (76/98)
``kvr_bps_metric_pol.sv``  22 of 22 (25/52)        58 of 58 (64/132)
``kvr_bps_track.sv``       25 of 25 (25/25)        14 of 14 (14/14)
``kvr_bps_window.sv``      85 of 85 (85/85)        228 of 228 (228/228)
Total                      599 of 599 (616/682)    561 of 561 (569/667)
=========================  ======================  ======================

The expression points ``(skid_valid_q==1 && rd_valid_q==1) => 1`` of the next
skid valid and ``(rd_valid_q==1 && skid_valid_q==1) => 1`` of the skid load in
``kvr_bps_egress.sv`` are never hit. Section 11.3 proves them unreachable.
``cov_bps_output_skid`` is hit. Expression points do not count in the figures.

10. Not tested
==============

The following table lists what the cases leave out and why.

==========================================  =====================================
Item                                        Reason
==========================================  =====================================
Counter wrap at 2^32                        Needs 2^32 events. Proved on
                                            ``kvr_bps_csr`` (section 11.1)
Reset in mid-run in the unit testbenches    Reset under traffic is run at the
                                            top level (``reset_traffic``)
Coverage of the parameter builds            Measured at the default build only
Gate-level cases beyond two                 The release asks for one case on
                                            the netlist, and every case runs on
                                            the RTL
==========================================  =====================================

The gate-level checks ran on the routed netlist of ``make bps-pnr`` for the
released RTL (``make bps-gate-smoke``: ``worked_example`` and
``quarter_slips`` bit-exact, ``make bps-gate-xcheck``: every control output
known for 400 cycles after reset) and passed. They also passed on the routed
netlist of the earlier run without the hold margin and on the synthesized
netlist.

11. Formal proofs
=================

11.1 Register rules of kvr_bps_csr
----------------------------------

``dv/formal/bps/kvr_bps_csr_fv.sby`` proves the same-cycle register rules of
the Kinvara-BPS Interface Specification, sections 5.1, 6.4, 7, 9 and 10, on
``kvr_bps_csr`` alone in the default build (E = 8). The cycle in which a slip
or a count reaches the CSR is not visible at the top ports, so these orders are
proved on the unit rather than forced at the top level. Every input is free
except for two assumptions: the master keeps the AXI4-Lite rule that a valid
stays with its payload until it is taken, and a slip comes only with its
pilot. ``in_stat_i`` is left entirely free, so ``busy`` may rise and fall in
any cycle. Reset is applied in the first cycle and is free in every later
cycle. It is asynchronous and active low as in the unit, and sby maps it with
``async2sync``, so a reset takes effect in the cycle in which it is asserted.

The harness contains a reference model of the registers written from the
specification. It keeps the run-time registers, IRQ_ENABLE, a sticky STATUS,
the seven counters and an event queue of E entries with the oldest event first,
and it predicts every read data word, every response code, ``irq_o`` and
``regs_o``. A reset returns the model to the reset values of section 6 and
drops every held request. A write or read is served in the cycle before its
response turns valid. In that cycle the model applies the write first and then
the read and the events. Section 10 frees the order only for a counter read
and an EVENT read, so a counter read may return the value before or after the
increments of its cycle, and every other read, STATUS and EVENT_FILL included,
returns the state after the write and before the events of its cycle. An EVENT
read of an empty queue in the cycle of a new event may return the event or
VALID 0, and the model follows the order that the unit chose. An event is kept
only while the queue holds fewer than E events at the start of the cycle, so a
read in the same cycle does not make room for it. While ``busy`` is low,
``regs_o`` must equal the registers of the model. While it is high, ``regs_o``
must hold the registers of the model in the last cycle before it rose, which
is the cycle in which the ingest unit transferred the first beat whose values
are held.

The following table lists the properties. All of them are proved together by
k-induction of depth 3 with nine helper invariants, which tie the model to the
registers, the event FIFO pointers and the held requests of the unit. The
counters are free in the induction step, which is where the wrap at 2^32 is
reached. The last column names the deliberate test bug that shows each
property failing.

===================  ==========================================  ======  ========================
Property             Rule                                        Result  Deliberate test bug
===================  ==========================================  ======  ========================
``a_read_data``      Read data equals the model, within the      Proved  ``read_data_empty``,
                     freedom of section 10                               ``read_data_duplicate``,
                                                                         ``status_read_after``,
                                                                         ``fill_read_after``
``a_read_resp``      SLVERR exactly for unmapped reads           Proved  ``read_resp``
``a_write_resp``     SLVERR exactly for unmapped writes          Proved  ``write_resp``
``a_write_request``  No write response without a write           Proved  ``write_request``
``a_read_request``   No read response without a read             Proved  ``read_request``
``a_write_first``    A write taken on both channels by the       Proved  ``write_first``
                     cycle of a read address is served first
``a_request_bound``  Held requests fit the two entries per       Proved  ``request_bound``
                     channel of the harness
``a_irq``            ``irq_o`` equals any STATUS bit with its    Proved  ``irq_late``
                     enable, one cycle after a change
``a_burst_regs``     ``regs_o`` holds the values of the cycle    Proved  ``burst_live``,
                     of the first beat while ``busy``                    ``burst_shadow``
``a_status``         STATUS and IRQ_ENABLE equal the model, a    Proved  ``status_clear_wins``,
                     set wins over a write of 1                          ``status_overflow_y``
``a_counters``       Counters equal the model, CNT_CLEAR wins    Proved  ``count_over_clear``,
                     over an increment                                   ``dropped_once``
``a_events``         Event FIFO equals the model, X before Y,    Proved  ``read_makes_room``,
                     a read does not make room                           ``y_before_x``
``a_reset_outputs``  While ``rst_ni`` is low, the readies,       Proved  ``ready_sync_reset``
                     ``bvalid``, ``rvalid`` and ``irq_o`` are 0
``a_reset_values``   While ``rst_ni`` is low, ``regs_o``,        Proved  ``live_sync_reset``
                     STATUS, IRQ_ENABLE, EVENT_FILL and the
                     counters hold their reset values
``a_reset_release``  The readies are 0 in the cycle of the       Proved  ``ready_stuck_low``
                     release and 1 after edge 1
``a_counter_wrap``   A counter that passes 2^32 - 1 wraps to     Proved  ``counter_saturates``
                     the low 32 bits of its sum
===================  ==========================================  ======  ========================

The cover task reaches each meeting of the rules: an EVENT read with a new
event into an empty, a partly filled and a full FIFO, both slips of a pilot
with room for one, a W1C of a STATUS bit in the cycle of its set, CNT_CLEAR in
the cycle of an increment, a write and a read of one register taken in one
cycle, a write response valid in the cycle of a first beat and one cycle
later, the rise and the fall of ``irq_o``, a counter read during an
increment, and a reset asserted while a request is held or a response is
valid. A run from reset cannot reach a counter wrap, so no cover point shows
one.

``make -C dv/formal/bps csr-bugs`` applies each deliberate test bug of
``kvr_bps_csr_fv_bugs.tsv`` with one sed script to a copy of the RTL and runs
a bounded check of 12 cycles with only the named property and without the
helper invariants. A row passes when exactly that property fails.
``a_counter_wrap`` is checked instead from a free start, which drops the first
reset, with a bound of 4 cycles, because no bounded run from reset reaches a
counter of 2^32 - 1. That check is first run on the product RTL and must pass.
The test bugs are never applied to the product.

The core also states the properties as concurrent assertions. The testbench
``kvr_bps_csr_fv_tb`` (``make -C dv/formal/bps csr-sim``) runs them in
Verilator for 200,000 cycles of random traffic with the served flags taken
from the unit. About once in 2,000 cycles it asserts reset between two clock
edges for one to three cycles and releases it after a falling edge. It fails
on any failed check and when a cover point of the cover task is never hit.

The following table gives the figures of the last runs on one core.

==========================================  ==================================
Run                                         Result
==========================================  ==================================
``kvr_bps_csr_fv:prove``                    Pass, 100 s
``kvr_bps_csr_fv:cover``                    Pass, every point by step 7,
                                            91 s
``kvr_bps_csr_fv_bugs.sh``                  23 of 23 test bugs caught by
                                            their property, 333 s in all
``kvr_bps_csr_fv_tb``                       Pass, every cover point hit,
                                            109 resets
==========================================  ==================================

The proof does not cover a unit that holds more than two requests per channel.
The counter wrap is reached only in the induction step and from the free start
of its test bug, never from reset. ``a_counter_wrap`` checks the arithmetic of
the wrap with the unit's own increment and clear, and ``a_counters`` checks
those.

11.2 Symbol flow of kvr_bps_top
-------------------------------

``dv/formal/bps/kvr_bps_flow_fv.sby`` proves four properties of the whole
``kvr_bps_top`` at two builds. Tasks ``p1`` to ``p4`` use B = 16, G = 8 and
N_max = 3 (C = 2, output FIFO and credit count of 16 entries), and tasks
``c4_p1`` to ``c4_p4`` use B = 32, G = 8 and N_max = 3 (C = 4, 12 entries).
The symbol store holds 16 entries in both builds. Every input
is free and no assumption is made, so the AXI4-Lite master may write any
register in any cycle and the stream source may change or drop a beat before
it is taken. Reset is applied in the first cycle only. The harness counts the
accepted symbols that have not yet been read from the symbol store, written
into the output FIFO or sent at the output port.

The following table lists the properties. Each is proved by k-induction of
depth 12 with the smtbmc engine and yices, together with all 18 helper
invariants. The last column names the deliberate test bug of
``kvr_bps_flow_bugs.tsv`` that shows the property failing.

====  ======================================  =====  ======  ==========================
ID    Property                                Depth  Result  Deliberate test bug
====  ======================================  =====  ======  ==========================
P1    A watched symbol is the first symbol    12     Proved  ``p1_store_read_address``,
      on the slot bus after its transfer,                    ``c4_p1_store_read_address``,
      its store read returns it, and it                      the store read at the
                                                             write pointer
      leaves once, as the output beat that
      follows exactly the symbols accepted
      before it, with the data, user bits
      and ``tlast`` that the FIFO received
      for it
P2    No output FIFO write while the FIFO     12     Proved  ``p2_fifo_shallow``, a
      holds its depth in entries                             FIFO of 4 entries,
                                                             ``c4_p2_fifo_shallow``,
                                                             a FIFO of 3 entries
P3    Credits + symbols in flight + held      12     Proved  ``p3_credit_while_held``,
      beats + a credit on its way back =                     ``c4_p3_credit_while_held``,
      the FIFO depth, plus 1 while a start                   a credit for every cycle
      beat waits in the hold register                        with a valid head
P4    A beat presented while the output is    12     Proved  ``p4_ready_all_credits``,
      ready and no flush runs is never kept                  ready only with every
      waiting for 2C - 1 cycles in a row                     credit back,
      (3 at C = 2, 7 at C = 4)                               ``c4_p4_ready_late``, the
                                                             ready one cycle late
====  ======================================  =====  ======  ==========================

The watched symbol of P1 is the first accepted beat at which a free input
``pick`` is high, so the proof covers every beat of every trace. From then on
the choice is fixed. A beat counts as held from its FIFO write until it leaves
the output register, and its credit counts as on its way back for the one
cycle after it leaves. A start beat in the hold register of the Kinvara-BPS
Architecture, section 3.4, has been transferred but takes its credit only when
it issues, which is why P3 adds it. For P4 a beat with ``tlast`` ends its
burst and a start beat transferred in an open burst ends that burst, and each
end starts a flush that runs until a slot with the last flag appears on the
slot bus. A held start beat with ``tlast`` is therefore followed by two
flushes. These ends are seen at the ports and on the slot bus only. The cover
tasks reach 2C - 2 waiting cycles, and the same proof with a bound of 2C - 2
fails from reset at both builds, so the bound of P4 is exact.

The helper invariants state the following:

- The symbols in flight are the held start beat, the symbol on the slot bus,
  the store fill and the three stages of the derotator. The unread symbols
  equal the held start beat, the emitting slots between the slot bus and the
  store read and the emitting slots still to be issued, which follow from the
  burst state, the burst's half window, the slot count and the flush count of
  the ingest unit.
- The emitting slots in flight are counted at the last distance beat of each
  slot in the metric, window and track pipelines.
- The half window lies between 1 and N_max in the live and shadow registers
  of the CSR and, during a burst, in the ingest unit's copy. The slot and
  flush counts of the ingest unit stay within their ranges for the burst
  state. A held start beat never coexists with an open burst and always has a
  credit, so it issues in the first slot after the flush.
- The port-side burst and flush counts of P4 match the burst state, the last
  flush slot and the held beat's ``tlast``.
- The FIFO count matches its pointers, which wrap at the FIFO depth, a full
  skid register has a full head
  and no read in flight, and the credit equation of P3 holds, which the other
  three proofs use.
- The watched symbol sits in the hold register, on the slot bus or at its
  place in the symbol store, and its beat at its place in the FIFO memory or
  one of the output registers, with as many beats ahead of it as the port
  counts say.

Two cut points remove the arithmetic that no property reads. The window's
estimate is cut where the track unit takes it (``u_track.test``), and the
derotator's products are cut after the multiply (``u_derot.sum_q``). A cut
point drives its net with a free value in every cycle, so it can only add
behaviours, and a property that holds with the cut also holds without it. No
property depends on these values, because P1 compares the beat with the one
that the FIFO received, whatever its content. The distance metric, the window
sums, the distance history and the argmin then have no reader and fall out of
the model. Every control path, the symbol store, the FIFO memory and the CSR
remain as written.

``make -C dv/formal/bps flow-bugs`` (also run at the end of ``formal``)
applies each deliberate test bug with one sed expression to a copy of the RTL
in the build folder and runs a bounded check of 48 cycles with the named
property alone. A row passes when the check fails. The test bugs are never
applied to the product.

``kvr_bps_flow_checks`` states P1 to P4 as concurrent assertions, and
``kvr_bps_flow_bind.sv`` binds it into ``kvr_bps_top``. In simulation P1 is
checked for every symbol, with queues of the accepted symbols and of the
written beats in place of the one watched symbol. With both files added to
the testbench build, every case of ``make -C dv/bps test`` passed at
``b16_g8_w8_d6_n3`` (37 runs). On the RTL before the hold register, with
``p3_credit_while_held`` applied, ``a_flow_credits`` stopped ``short_bursts``
and ``random_traffic``.

The following table gives the figures of the last runs on one core each,
on a machine that a layout run kept busy.

======================================  ==========================================
Run                                     Result
======================================  ==========================================
``kvr_bps_flow_fv:p1`` to ``p4``        Pass, 14, 20, 10 and 23 s
``kvr_bps_flow_fv:cover``               Pass, every point by cycle 34, 23 s
``kvr_bps_flow_fv:c4_p1`` to ``c4_p4``  Pass, 15, 21, 14 and 19 s
``kvr_bps_flow_fv:c4_cover``            Pass, every point by cycle 48, 63 s
``kvr_bps_flow_skid_fv``                Proof and cover pass, 1 s each
``kvr_bps_flow_bugs.sh``                9 of 9 test bugs caught, 75 s in all
======================================  ==========================================

The proofs hold for these two builds only. The concurrent assertion takes
2C - 1 for every build, which is proved and exact at C = 2 and C = 4 with
N_max = 3. Other values of C and N_max are checked in simulation only. Many
helper invariants name internal registers of the ingest unit, the pipelines
and the egress unit, so a change to those units may need new invariants even
where the properties still hold.

11.3 Output registers of kvr_bps_egress
---------------------------------------

``dv/formal/bps/kvr_bps_flow_skid_fv.sby`` proves by k-induction that
``kvr_bps_egress`` in the default build never has read data in flight while
its skid register is full. The output ready and the beat are free, and the
only assumption is that a beat is written only while the FIFO has room. A
read is issued only while at most one output register is taken, which the
proof confirms. The cover task reaches read data caught by the skid register
(``cov_bps_output_skid``) and a full skid register. The deliberate test bug
``skid_read_beside_full_skid`` issues a read while two registers are taken,
and it fails the check in cycle 6.
