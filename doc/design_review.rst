.. ----------------------------------------------------------------------------
.. design_review.rst : review findings on the Kinvara-LDPC architecture
.. ----------------------------------------------------------------------------

===========================
Kinvara-LDPC Design Review
===========================

1. Findings
===========

The architecture was reviewed before design work, with only the requirements
and the architecture as input. Concrete cases were worked through it and its
budgets were recomputed. A second review of the revised architecture covered
the record memories, reset and the input stream. Findings DR-1 to DR-10 come
from the first review and SR-1 to SR-4 from the second. Every fix is part of
the Kinvara-LDPC Architecture and the Kinvara-LDPC Interface Specification.

The following table gives each finding with its failing case, the fix and the
test or run that checks it.

=====  ========  ================================  ================================  ================
ID     Severity  Failing case                      Fix or reason for none            Test or run
=====  ========  ================================  ================================  ================
DR-1   high      The edge-order rule ignored       The rule also orders the columns  ``perf``,
                 columns shared by layers two      shared with the layer after       ``test_edge_order``
                 apart, which layer L writes late  next, in write order after those
                 while layer L+2 reads them        shared with the successor and
                 early. On 300 random 8 x 40       last in the reading layer's read
                 codes this gave 2.8 stalls per    order.
                 layer and a worst frame of 1,816
                 cycles.
DR-2   high      Λ was ambiguous. Counted to W0    Λ is counted from R0 of the last  ``sched`` unit
                 with the pending clear in W3,     read to the first APP write in    test,
                 the real read-after-write         W3 and is at most 9 cycles. A     ``test_raw_distance``
                 distance was three cycles longer  waiting read passes in the cycle
                 than the edge-order rule          after the write and sees the new
                 assumed, which gave 1,782 to      value.
                 1,828 cycles per frame.
DR-3   high      The area estimate left out hold   Four area rules: free-running     ``make synth``,
                 multiplexers (ASAP7 has no        lane pipelines, weight recoding   cells per lane
                 enable flop), a second finalized  shared by all lanes, one
                 record per lane, the APP          write-side record per lane
                 write-data select and part of     loaded back from memory, and
                 the shared control. The recount   clock-gated record loads.
                 gave about 800 cells per lane
                 against 700.
DR-4   high      Each write step needed two        The write-order list is read in   ``test_worder``,
                 dependent reads of the slot       step order, and every V2C buffer  ``perf``
                 context, first the write-order    entry carries its column and
                 index and then the column and     shift, so no array is read twice
                 shift at that position, so        in one cycle.
                 write-back ran at half rate and
                 a frame took about 2,800 cycles.
DR-5   high      The weight prefetch for layer     Weights are streamed in issue     ``test_weights_per_edge``
                 n+1 overwrote the iteration t     order into the bank of the
                 bank of the slot that layer n-2   issuing slot, and a slot is
                 was still writing back, so steps  handed to a new layer only after
                 8 to 16 of layer n-2 used the     the last write step of its old
                 weights of layer n+1.             layer.
DR-6   high      On a change from a profile of 20  The copy covers every column of   ``test_profile_switch``
                 columns to one of 48, the copy    the new frame's profile and
                 followed the finishing frame's    waits for the final-pass read
                 20 columns. Columns 20 to 47      only for columns that the
                 kept stale APP values and         finishing frame also has.
                 rotations, and the next job
                 decoded wrongly without a flag.
DR-7   high      In a one-layer code with early    No layer of iteration t+2 starts  ``test_et_short_codes``,
                 termination, a layer of           before the verdict of iteration   with the
                 iteration t+2 could start before  t. On convergence every layer     watchdog
                 the verdict of iteration t. On    beyond iteration t is discarded,
                 convergence it was left running,  including one stalled at its
                 which hung the job or left        first read.
                 pending bits set for the next
                 one.
DR-8   medium    A field of a valid, idle profile  A write to any descriptor field   ``test_regs_descriptor``
                 could be rewritten to Z = 200 or  clears VALID, and setting VALID
                 to an edge range past entry 511   checks every field.
                 without a check. A job on it was
                 accepted and decoded garbage or
                 hung.
DR-9   medium    An internal reset synchronizer    No internal synchronizer, since   ``test_reset``
                 held the block in reset for two   ``rst_ni`` is released
                 cycles after ``rst_ni`` rose. A   synchronously. Every ready is a
                 transfer in the first cycle       register that is 0 in reset, and
                 after release was lost or hung,   the acceptance cycle after
                 depending on how ready was        release is specified.
                 derived.
DR-10  medium    A layer of degree 1 had no        Both minima start every layer at  ``test_degree_one``
                 defined min2, so the RTL and the  2^(A-1)-1 and idx at 0.
                 model could legally differ, for
                 example 4 against 31 with w =
                 1/32.
SR-1   high      A single-port record memory       Two 1R1W record memories, one     ``cnu`` unit
                 could not serve the finalize      per layer for the old record and  test, ``perf``,
                 write, the old-record read of     one per slot for the write-back,  ``test_weights_per_edge``
                 the next layer and the read-back  both written in R5 of the last
                 for write-back in the cycles the  edge, and the slot record read
                 pipeline fixes, and the           at every write step.
                 read-back arrived one cycle too
                 late for Λ = 9.
SR-2   high      The sign product of a layer was   The slot record stores the sign   ``cnu`` unit
                 not stored, so a write-back that  product.                          test, ``perf``,
                 has to wait for an earlier layer                                    ``test_weights_per_edge``
                 could not form its signs.
SR-3   medium    The edge table and weight memory  Edge table and weight memory      ``test_reset``
                 were said to survive reset, but   contents are undefined after any
                 an asynchronous reset asserted    reset and must be reloaded. The
                 during a RAM write can damage     reset tests reload them.
                 the word being written.
SR-4   medium    The tail of an overlong frame     ``s_axis_tready`` is held high    ``test_length_errors``
                 could block the input until       while the tail is dropped,
                 another job was submitted,        whether or not a job or slot is
                 because ``s_axis_tready``         free.
                 depended on a waiting job.
=====  ========  ================================  ================================  ================
