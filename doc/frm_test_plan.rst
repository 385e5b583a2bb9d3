==========================
Kinvara-FRM Test Plan
==========================

1. Approach
===========

Kinvara-FRM is verified at its top level against a transaction-level
reference model written in Python with NumPy from the Kinvara-FRM Interface
Specification. The model and the top-level cases were written without the
RTL bodies. The two hardest units, ``kvr_frm_lane`` and ``kvr_frm_deskew``,
also have testbenches of their own, each with an independent reference
written from the specification.

The testbench is module-based SystemVerilog. Each end has an AXI4-Lite host
model, a client source and sink with random gaps, and a line model. The line
model applies a bit offset, a skew and a gap pattern to every lane, permutes
the lanes, injects random bit errors at a chosen ratio or chosen masks at
chosen rows, replaces chosen words (to forge an overhead with a good CRC), and
can overwrite every FEC row with random data as an encoder would. Two ends
run back to back, or one end is looped back to itself.

Every run writes traces of the ports: host accesses with their serve cycle,
client beats in, line rows out, lane words in, delivered beats, the interrupt
level and the resets. After the simulation the reference model reads the
traces and checks:

- every transmitted row bit-exact: alignment words, markers with BIP-8,
  overheads with CRC-8 and every field, the payload rule, client beats in
  order and exactly once, idle rows and FEC rows;
- every delivered beat bit-exact with its marks, in order, from the model's
  receiver run on the received lane words;
- the client stream of each direction equal end to end where no loss is
  reported;
- the switching protocol rules of both ends;
- every register read against the model's counters, status and state, within
  the order-free margins of the specification.

The simulation itself checks the port rules with assertions (nothing offered
in reset, a presented beat or row held until taken, known control outputs),
the expectations that a case takes from the specification, and a cycle
watchdog. The RTL assertions are on in every run, and every run starts from
random initial state.

2. Builds
=========

The following table gives the builds, named l<L>_m<M>_d<DeskewDepth>.

=================  ==============================================
Build              Use
=================  ==============================================
``l4_m256_d64``    Most cases, because frames are short
``l4_m1024_d128``  The default build: the cases that need its longer frame
                   or deeper stores, and the perf runs
``l8_m512_d128``   ``skew_spread``, the largest lane count at the deepest
                   stores
``l2_m256_d64``    ``make frm-params``
``l8_m256_d64``    ``make frm-params``, with ``skew_spread``
``l4_m4096_d128``  ``make frm-params``
=================  ==============================================

3. Cases
========

The following table lists the top-level cases of ``make frm-test``.

=====================  ========================================================
Case                   Stimulus and checks
=====================  ========================================================
``link_basic``         Random offsets, order, skew and gaps both ways, 20
                       frames. No lock, alignment or frame lost.
``loopback``           The same with one end looped back to itself.
``offsets``            Eight runs, lane j at offset base + 8j, so every bit
                       offset is taken.
``lane_order``         24 runs, every lane order at L = 4.
``max_skew``           Skew of exactly ``DeskewDepth``/2 words. Aligned.
``skew_beyond``        One word more. Never aligned, SKEW_ERRORS counted.
``skew_spread``        Build ``l8_m512_d128``: far lane q late by qM/L words at
                       one bit offset. Never aligned, SKEW_ERRORS counted and
                       still counting, SKEW of lane 0 ``DeskewDepth``/2 + 1.
``gaps``               15% gaps per lane and an idling line.
``line_errors``        Bit error ratio of 1e-2 on every lane for 1,000 frames:
                       no lock, alignment or frame lost (FR-1).
``alignment_errors``   An alignment word with 6 and one with 7 bit errors, and
                       an overhead forged on one lane with a good CRC (FR-1).
``fec_overwrite``      Every FEC row overwritten with random data: no BIP
                       error (FR-5).
``far_reset``          The far end reset in mid-traffic (FR-2).
``far_toggle``         The far end's TX_EN cleared and set (FR-2).
``switch_basic``       One switch each way, then both at once.
``switch_many``        200 switches between random loaded modes, both ways at
                       once with random S: no beat lost, no lock lost, no idle
                       row.
``refuse_timeout``     A refuse on a P mismatch, then a timeout with a deaf far
                       end (FR-3).
``late_accept``        A request with T = 1, then a new request (FR-3).
``refused_writes``     Every kind of refused write and the access rules.
``rewrite_unaligned``  The far receiver unaligned during a countdown while its
                       host tries to rewrite the accepted entry (FR-3).
``all_rows``           Every-row delivery across switches (FR-4).
``underrun_overflow``  A slow source, then a long sink stall.
``reset_mid``          One end reset in mid-traffic, an access in the first
                       cycle after the reset.
``enables_mid``        Each enable cleared in mid-frame and set again.
``countdown_unread``   The countdown frames and the switch frame reach the far
                       end with a bad CRC on every lane: the switch frame is
                       dropped, never decided in the old mode (CE-1).
=====================  ========================================================

The following table lists the cases of ``make frm-test`` that restart the
receiver of one end while the far end counts down to a switch. The far end
counts down with S = 7, the restarted end reloads the new mode's entry as
empty, and the switch frame arrives with a bad CRC on every lane.

==========================  ===================================================
Case                        Stimulus and checks
==========================  ===================================================
``reset_in_countdown``      The end reset after it has scheduled the switch,
                            and aligned again within the countdown with no
                            schedule and no accept. The switch frame is
                            dropped and counted, no row of it is delivered,
                            and the first beat in the new mode carries the
                            loss mark, with no mismatch (CE-8).
``rx_enable_in_countdown``  The same with RX_EN cleared and set in place of
                            the reset (CE-8).
==========================  ===================================================

The following table lists the cases of ``make frm-test`` that run in the
default build.

=============================  ================================================
Case                           Stimulus and checks
=============================  ================================================
``link_basic``                 As above, at M = 1,024.
``line_error_rate``            Four runs (``+line_seed`` 1 to 4), one end
                               looped back at P = 900, lanes skewed by up to
                               30 words at random bit offsets, a bit error
                               ratio of 1e-2 on every lane for 1,000 frames:
                               no lock, alignment or frame lost and no mode
                               mismatch.
``startup_skew``               The far lanes skewed by 40 words with one lane
                               early. RX_EN is set at every phase from 4 words
                               before the early lane's row 0 to 6 words after
                               the others' row 0, with RX_EN cleared between
                               phases: no skew error, and the first beat
                               within 5 frame periods of the enable.
``reset_one_edge``             Resets of exactly one rising edge from
                               power-up and in mid-traffic, each edge 0 to 7
                               cycles after the far end's row 0 words, with
                               the receiver locked and with it still hunting.
                               An access is presented from every release.
``stale_accept_after_enable``  The far end keeps a late accept of a
                               timed-out request and reads nothing more.
                               After TX_EN is set again a new request waits
                               for the T-th frame of the enable, and a
                               request with the old REQ_ID and mode ignores
                               the kept accept: no frame with CD, no switch,
                               a timeout, and the far end delivers every beat
                               once it reads again (CE-6).
``stale_refuse_after_enable``  The same with a kept refuse: the request ends
                               by its timeout, not at once (CE-6).
``accept_before_timeout``      An accept read after the row 0 of the T-th
                               request frame and before the row 0 of the
                               next: the request is still running, and the
                               countdown starts and the switch follows.
``reset_stale_accept``         This end reset during the countdown of an
                               accepted request, then the same REQ_ID and
                               mode with a P that the far end does not hold:
                               SWITCH refused until the T-th frame of the
                               enable, no countdown, the request ends, and
                               the far end delivers every beat.
``reset_stale_refuse``         The same after a refused request that the far
                               end keeps refusing, with the far entry then
                               made equal: no end at once, and a hitless
                               switch.
=============================  ================================================

The following table lists the same-cycle order cases. Each sweeps a timed
access across the event, one access per frame, and accepts both outcomes
wherever the specification leaves the order free.

=========================  ====================================================
Case                       Stimulus and checks
=========================  ====================================================
``order_table_check``      Table writes to each kind of entry in use, and a
                           write swept across the far end's request check,
                           also before and after an unanswered request
                           (CE-2 to CE-5)
``order_switch_boundary``  A SWITCH write swept across a row 0 transfer and
                           against a running countdown
``order_status_clear``     A write-1-to-clear of STATUS swept across an event
                           that sets the same bit
``order_counter_clear``    CNT_CLEAR swept across a counter increment
``order_enable_transfer``  TX_EN cleared across a client transfer, RX_EN
                           cleared across an output transfer
``order_read_write``       A read and a write presented in the same cycle
``irq_level``              The interrupt level against STATUS and IRQ_ENABLE
                           after every read of STATUS
``access_after_reset``     An access presented from the release of each end's
                           reset in mid-traffic
=========================  ====================================================

4. Targets
==========

The following table gives the make target that measures each target of the
interface specification.

============  =================================================================
Target        Measured by
============  =================================================================
Rate          ``make frm-perf``: P = 1,020, 765 and 127 at L = 4, M = 1,024
Latency       ``make frm-perf``
Lock          ``offsets``, ``lane_order``, ``max_skew``, ``gaps`` and
              ``startup_skew``
Line errors   ``line_errors`` and the four runs of ``line_error_rate``
Switching     ``switch_many``
Cells         ``make frm-synth``
Timing        ``make frm-synth``
============  =================================================================
