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
                                            choices joined by ``|``.
``wrrd WA WD WRESP RA RD RMASK RRESP``      Write and read presented in the
                                            same cycle
``poll ADDR DATA MASK``                     Read until the data matches
``in START LAST DATA``                      Queue one input beat
``out LAST USER DATA``                      Queue one expected output beat
``outwait COUNT``                           Wait for COUNT output beats since
                                            reset
``outcount LOW HIGH``                       Check the output beats since reset
``inwait``                                  Wait until every queued input beat
                                            was accepted
``drain``                                   Wait for the input queue and every
                                            expected output beat
``wait CYCLES``                             Idle cycles
``reset CYCLES``                            Reset in the middle of traffic
``irq LEVEL``                               Check ``irq_o``
``irqwait LEVEL CYCLES``                    Check ``irq_o`` reaches the level
                                            within CYCLES
``traffic GAP STALL``                       Change the gap and stall
                                            percentages
``sinkhold CYCLES``                         Hold ``m_axis_tready`` low
``mark NAME``                               Print the cycle
==========================================  ===================================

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
never races the first beat of a burst.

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
===============================  ==============================================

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
                          boundary, each Q in X and Y. The generator
                          requires, per burst, 12 products exactly on a
                          boundary and 40 beats on which a slicer of the
                          rounded point decides otherwise.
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
``reset_traffic``         Reset with beats in flight and with the output      Section 9
                          held, register and counter values after reset,
                          a stream beat, a write and a read from the release
``random_traffic``        Random bursts, missing marks and registers with     Sections 5, 8
                          sink holds of 1,000 to 4,000 cycles
========================  ==================================================  =================

4.2 Parameter builds
--------------------

``make -C dv/bps params`` builds the configurations below and runs the cases
``worked_example``, ``short_bursts``, ``half_window_limits``,
``full_scale_noise``, ``quarter_slips``, ``start_after_gap`` and
``access_rules`` on each, bit-exact against the model of that configuration.
``decision_boundaries`` runs on every build except ``b64_g16_w8_d7_n3``. A
window of 7 symbols at B = 64 cannot hold the phase index against the pull of
the boundary points, so the generator cannot place them there.
The following table lists the builds, named b<B>_g<G>_w<W>_d<D>_n<N_max>.

======================  =====  ==============================================
Build                   C      Purpose
======================  =====  ==============================================
``b16_g8_w8_d6_n31``    2      N = 1 at C = 2 (BR-5, BR-6)
``b16_g4_w10_d5_n31``   4      B 16 with W 10 and D 5
``b32_g16_w10_d7_n31``  2      D 7 with full-scale noise at N = 31 (BR-4)
``b64_g16_w8_d7_n3``    4      B 64 and N_max 3
``b64_g4_w10_d6_n31``   16     Longest slot
``b32_g4_w8_d5_n3``     8      D 5 and N_max 3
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
target adds them over the whole case set and fails when one is never hit.

=====================  ========================================================
Cover point            Event
=====================  ========================================================
``in_back_to_back``    Input beats accepted exactly C cycles apart
``in_stalled``         Input beat waiting with ``s_axis_tready`` low
``in_both_marks``      Input beat with both the start mark and tlast
``out_stalled``        Output beat waiting with ``m_axis_tready`` low
``out_back_to_back``   Output beats in consecutive cycles
``out_start``          Output beat with START
``out_pilot``          Output beat with PILOT
``out_slip_x``         Output beat with SLIP_X
``out_slip_y``         Output beat with SLIP_Y
``out_slip_both``      SLIP_X and SLIP_Y on one beat
``out_jump_x``         Output beat with JUMP_X
``out_jump_y``         Output beat with JUMP_Y
``out_last``           Output beat with tlast
``read_error``         Read response SLVERR
``write_error``        Write response SLVERR
``write_with_read``    AW accepted with AR valid in the same cycle
``irq_rise``           ``irq_o`` rising
``reset_out_valid``    Reset asserted with an output beat valid
``in_from_release``    Input beat accepted at edge 2
``aw_from_release``    Write address accepted at edge 2
``ar_from_release``    Read address accepted at edge 2
=====================  ========================================================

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

10. Not tested
==============

The following table lists what the cases leave out and why.

==========================================  =====================================
Item                                        Reason
==========================================  =====================================
Same-cycle EVENT read and new event, full   The scripts cannot place a register
FIFO with a read, STATUS set with W1C,      access in a given cycle of the
CNT_CLEAR with an increment, counter read   datapath, so these orders are not
during an increment                         forced
A write whose response is valid exactly     Same reason. The cases keep writes
in the cycle of a first beat                and burst starts apart.
Counter wrap at 2^32                        Needs 2^32 events
N_max of 7 and 15                           Legal but outside the builds the
                                            project keeps
Reset in mid-run in the unit testbenches    Reset under traffic is covered at the
                                            top level (``reset_traffic``)
Coverage, formal proofs and layout of the   Not yet run for the block
block
==========================================  =====================================
