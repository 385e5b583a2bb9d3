============================
Kinvara-FRM Design Review
============================

1. Plan review
==============

One reviewer who had no part in the plan received the requirements and the
plan, and worked concrete cases through it. The following table gives each
finding with its failing case, the fix now in the Kinvara-FRM Interface
Specification and the test or run that covers it. Cases are those of the
Kinvara-FRM Test Plan.

=====  ==================================  ========  ==============================  ==============================
ID     Failing case                        Severity  Fix                             Test or run
=====  ==================================  ========  ==============================  ==============================
FR-1   At a bit error ratio of 1e-2 an     High      The expected alignment word is  ``line_errors`` and
       exact alignment match fails on 28%            accepted with up to 3 bit       ``line_error_rate`` (1,000
       of lane frames, so lanes lose lock            errors. The row-0 flag comes    frames at 1e-2 each),
       every 44 frames. A row-0 flag set             from the word position. A new   ``alignment_errors`` (6 and 7
       by the match breaks alignment at              mode or countdown needs two     bit errors, an overhead forged
       every errored pattern, and an                 agreeing good overheads.        with a good CRC on one lane)
       overhead that passes its CRC with
       errors changes the layout.
FR-2   The far end restarts in             High      The alignment word is checked   ``far_reset``, ``far_toggle``,
       mid-traffic. The near lanes keep              on every lane at row 0 with a   deframe unit testbench
       the old position for four frames,             tolerance of 6 bits, and a
       and marker, overhead and FEC rows             frame in which any lane misses
       are delivered as client data with             it is dropped, marked and
       no mark or count.                             counted.
FR-3   A mode number was tied to its P     High      Every overhead carries P in     Protocol models,
       only by the request check. With               ``ROWS``, a mode is taken or    ``rewrite_unaligned``,
       the far receiver unaligned during             scheduled only when ``ROWS``    ``late_accept``,
       the countdown its protection                  equals the local entry, the     ``refuse_timeout``
       lapsed, its entry was rewritten,              request carries a toggling
       and frames were parsed with the               ``REQ_ID`` that the answer
       wrong P. A stale accept started a             echoes, and unread frames do
       countdown.                                    not count as missing the
                                                     request.
FR-4   The receiver had no place for an    High      ALL_ROWS delivers every data    ``all_rows``
       external decoder: parity rows                 row with its kind and the
       never left the block.                         frame's mode in ``tuser``.
FR-5   The BIP-8 covered the FEC rows,     Medium    The BIP-8 leaves out FEC rows   ``fec_overwrite``
       which an external encoder fills               at both ends and is checked
       after the BIP is computed.                    per logical lane.
FR-6   The throughput target named an      Low       The target names P = 1,020,     ``make frm-perf``, ``make
       illegal P, and one tested pair of             765 and 127, and M = 256 is     frm-params``
       M and ``DeskewDepth`` broke the               tested with ``DeskewDepth``
       rule that M is at least four times            64.
       ``DeskewDepth``.
=====  ==================================  ========  ==============================  ==============================

2. Protocol models
==================

``make model`` runs two Murphi models with rumur, each under a limit of five
minutes. The following table gives their sizes and results.

===============  ================================================  ==========  =======
Model            Sizes                                             States      Time
===============  ================================================  ==========  =======
``frm_switch``   Two ends, two modes, P of 1 or 2, S = 2, T = 3,   13,247,253  125 s
                 one frame in flight per direction
``frm_table``    One end, two modes, compare in cycle 0, receive   6,644,105   201 s
                 mode at the end of cycle 2, answer and schedule
                 at the end of cycle 3, T = 1
===============  ================================================  ==========  =======

The message model checks that every frame decided with a mode is decided in
the mode and with the P it was built with, that a countdown starts, or a
request ends on a refuse, only on an answer that the far receiver made for the
running request, that every request ends (a liveness property), and that
nothing deadlocks. A message that a state does not expect fails an
assertion. The pipeline model checks that an entry under comparison never
changes before its decision has taken effect, and that the P held with every
protected mode equals the table. It also runs this end's requests, TX_EN
cleared and set, row 0 transfers and the reads of answers cycle by cycle,
against a far end whose answer, once given, stays until it is replaced. The
far end answers the running request once a frame of it has been sent, or an
ended request whose frame is still on the line, and such a late answer is
read here before the next row 0 (T = 1). The model checks that a request
counts down or ends on a refuse only on an answer that the far end gave to
it. A reset of this end, between two cycles, clears the table, the pipeline
and the held modes, while the far end keeps its answer and the frames of the
old request. To finish within the limit it allows three requests and either
one clearing of TX_EN or one reset, which takes one of the three requests,
and overheads carry a far request only before both.

The message model was cut down to finish within the limit. It allows at most
one host table write after the start, three switch requests, and one loss of
alignment, one restart of a transmitter or one reset of an end in all, one
frame in flight per direction, and frames that arrive either read or with no
good overhead. A restart clears TX_EN, may leave it clear for any time and
sets it in any loaded mode. A reset stops the end's transmitter, ends its
request, clears its receiver and alignment, and takes one of the three
requests and the one table write, which loads entry 1 with any value. Frames
already on the line stay there, and the first frame after TX_EN is set again
costs the far receiver its alignment. A frame with one good
overhead that is not read is left out, because rules 1 and 4 cannot decide it
in a wrong mode. RX_EN, SWITCH_CFG, the frame counter, lanes, BIP and
delivery are not modelled. With two frames in flight and unbounded writes the
run did not end within five minutes, and with both a loss and a restart it
took seven minutes.

3. Findings of the models
=========================

The following table gives each finding of the models, its fix and the test
that covers it.

=====  ==================================  ========  ==============================  ==============================
ID     Failing case                        Severity  Fix                             Test or run
=====  ==================================  ========  ==============================  ==============================
CE-1   The countdown frames and the        High      Rule 3 does not apply while an  ``frm_switch`` with the rule,
       switch frame reach the far end                accepted mode is held without   ``countdown_unread``
       with a bad CRC on every lane. With            a schedule, so such a frame is
       no schedule, rule 3 decides the               dropped by rule 4.
       switch frame in the old mode.
CE-2   A refused request is followed by a  High      A SWITCH write is refused       ``frm_switch`` with the rule,
       table load at the far end and a               until the last request has      ``refuse_timeout``
       late accept of it. The one-bit                been answered. Setting TX_EN
       REQ_ID repeats two requests later,            answers it after a wait
                                                     (CE-6).
       and the accept of the old request
       starts a countdown that the far
       end never checked.
CE-3   A design whose checking mask is a   Medium    None in the specification,      ``order_table_check``
       register misses a write served in             which protects from the
       the compare cycle.                            compare cycle.
CE-4   The specification let a write land  High      A write served in the cycle of  ``frm_table``,
       in the compare cycle when the                 a comparison of the same entry  ``order_table_check``
       decision came first, so the                   is refused.
       accepted mode was held with a P
       that the table no longer had.
CE-5   Protection that ends in the cycle   Medium    Protection lasts up to and      ``frm_table``,
       in which the answer is computed               including the cycle in which    ``order_table_check``
       lets a write land with the accept.            the answer is registered.
CE-6   A request made after TX_EN is set,  High      Setting TX_EN answers the last  ``frm_switch`` and
       with the last request unanswered,             request only at the first read  ``frm_table`` with the rules,
       takes an answer that the far end              after T frames, and T must      ``stale_accept_after_enable``,
       gave to the request before the                cover the round trip. A         ``stale_refuse_after_enable``
       last: one the far end still sends             request that starts while the
       because it reads nothing, or one              answer last read names it
       it gives to a frame of that                   ignores that answer until the
       request still on the line. A stale            far end's answer changes.
       accept starts a countdown on a P
       the far end never checked, and a
       stale refuse ends the request at
       once.
CE-7   The first request after a reset     High      Reset leaves the last request   ``frm_switch`` and
       of this end takes REQ_ID 1 at                 unanswered in the wait of an    ``frm_table`` with the rules,
       once and counts down on, or ends              enable, and no ACK_ID answers   ``reset_stale_accept``,
       on, the far end's answer to a                 it before that wait ends. The   ``reset_stale_refuse``
       request from before the reset,                answer read when it ends is
       one that the far end still sends              kept, so the stale-answer rule
       or one it gives to a frame still              of CE-6 covers it.
       on the line.
CE-8   This end is reset, or RX_EN is      High      Rule 3 is also held off         ``frm_switch`` with the rule,
       cleared and set, while the far end            without a schedule from reset   ``reset_in_countdown``,
       counts down on its accept. The                or the setting of RX_EN until   ``rx_enable_in_countdown``
       accepted mode and schedule are                an overhead with REQ = 0 is
       gone, and a switch frame without a            read.
       good overhead is decided in the
       old mode by rule 3.
=====  ==================================  ========  ==============================  ==============================

Setting ``HoldRule3`` or ``AnsweredOnly`` to false in ``frm_switch.m``
reproduces CE-1 or CE-2, and the timing constants of ``frm_table.m``
reproduce CE-3 to CE-5. Setting ``EnableWait`` or ``StaleAnswer`` to false in
either model reproduces CE-6, the first with an answer given to a frame still
on the line and the second with an answer that the far end still sends.
Setting ``ResetWait`` to false in either model reproduces CE-7, and setting
``ResetHold`` to false in ``frm_switch.m`` reproduces CE-8. The model stands
for RX_EN by the reset, which clears the same receive state.
