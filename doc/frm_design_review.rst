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

=====  ==================================  ========  ============================  ===========================
ID     Failing case                        Severity  Fix                           Test or run
=====  ==================================  ========  ============================  ===========================
FR-1   At a bit error ratio of 1e-2 an     High      The expected alignment word   ``line_errors`` (1,000
       exact alignment match fails on                is accepted with up to 3 bit  frames at 1e-2),
       28% of lane frames, so lanes lose             errors. The row-0 flag comes  ``alignment_errors``
       lock every 44 frames. A row-0 flag            from the word position. A     (3 and 4 bit errors, an
       set by the match breaks alignment             new mode or countdown needs   overhead forged with a
       at every errored pattern, and an              two agreeing good overheads.  good CRC on one lane)
       overhead that passes its CRC with
       errors changes the layout.
FR-2   The far end restarts in             High      The alignment word is         ``far_reset``,
       mid-traffic. The near lanes keep              checked on every lane at row  ``far_toggle``
       the old position for four frames,             0, and a frame in which any
       and marker, overhead and FEC rows             lane misses it is dropped,
       are delivered as client data with             marked and counted.
       no mark or count.
FR-3   A mode number was tied to its P     High      Every overhead carries P in   Protocol models,
       only by the request check. With the           ``ROWS``, a mode is taken or  ``rewrite_unaligned``,
       far receiver unaligned during the             scheduled only when ``ROWS``  ``late_accept``,
       countdown its protection lapsed,              equals the local entry, the   ``refuse_timeout``
       its entry was rewritten, and frames           request carries a toggling
       were parsed with the wrong P. A               ``REQ_ID`` that the answer
       stale accept started a countdown.             echoes, and unread frames do
                                                     not count as missing the
                                                     request.
FR-4   The receiver had no place for an    High      ALL_ROWS delivers every data  ``all_rows``
       external decoder: parity rows                 row with its kind and the
       never left the block.                         frame's mode in ``tuser``.
FR-5   The BIP-8 covered the FEC rows,     Medium    The BIP-8 leaves out FEC      ``fec_overwrite``
       which an external encoder fills               rows at both ends and is
       after the BIP is computed.                    checked per logical lane.
FR-6   The throughput target named an      Low       The target names P = 1,020,   ``make frm-perf``,
       illegal P, and one tested pair of             765 and 127, and M = 256 is   ``make frm-params``
       M and ``DeskewDepth`` broke the               tested with ``DeskewDepth``
       rule that M is at least four                  64.
       times ``DeskewDepth``.
=====  ==================================  ========  ============================  ===========================

2. Protocol models
==================

The protocol models run with ``make model``. Their findings are listed in
section 3 of this document.

3. Findings of the models and the tests
=======================================

No findings are recorded yet.
