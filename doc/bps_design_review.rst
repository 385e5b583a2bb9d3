.. ----------------------------------------------------------------------------
.. bps_design_review.rst : review findings on the Kinvara-BPS architecture
.. ----------------------------------------------------------------------------

==========================
Kinvara-BPS Design Review
==========================

1. Findings
===========

The plan of the block was reviewed before design work, with only the
requirements and the plan as input. Concrete cases were worked through it and
its budgets were recomputed. Findings BR-1 to BR-7 come from that review. The
decision from the full-precision derotation (the Kinvara-BPS Architecture,
section 4) was reviewed in the same way against the requirements and the
architecture alone, and findings DR-1 to DR-7 come from that second review.
The registered input ready with its hold register (the Kinvara-BPS
Architecture, sections 3.4 and 3.5) had a third review of the same kind, which
gave findings IR-1 to IR-3. Finding VF-1 comes from top-level cases written
from the Interface Specification alone against the released RTL.
Every fix is part of the Kinvara-BPS Architecture and the Kinvara-BPS Interface
Specification.

The following table gives each finding with its failing case, the fix and the
test or run that checks it. Case names are those of ``make bps-test``, and
unit cases are named with their unit.

=====  ========  ==================================  ==================================  =====================
ID     Severity  Failing case                        Fix or reason for none              Test or run
=====  ========  ==================================  ==================================  =====================
BR-1   high      A constant carrier phase of         The metric multiplies by            ``worked_example``,
                 +pi/16 at B = 32 with no noise.     exp(-j phi_b), the output is the    ``constant_phase``,
                 Test phases turned by +phi_b and    input times exp(-j theta), and      the model self-test
                 a derotation by minus the           the interface specification         against the
                 estimate turn the output by         carries a worked example.           floating-point BPS
                 +pi/8, so the corner (56, 56) is
                 decided as (24, 56). A model
                 written from the same text would
                 pass every bit-exact test.
BR-2   high      One codeword of 427 data symbols    A burst is one contiguous           ``make bps-perf``
                 per frame with K = 64 and N = 31.   capture, windows run across any
                 A flush at every frame end takes    framing inside it, and the flush
                 (434 + 31) * 4 = 1,860 cycles       is paid once per burst.
                 per frame, more than the
                 decoder's 1,800.
BR-3   high      Y leads X by 20 degrees. A joint    Each polarization is estimated      ``xy_phase``,
                 sum over X and Y puts its           on its own, and the channel         ``make bps-accuracy``
                 minimum half-way, so both are 10    model has a fixed phase between
                 degrees off and corners are         X and Y.
                 decided wrongly with no noise.
BR-4   high      N = 2, a 10-symbol burst followed   The sums are cleared in the first   ``short_bursts``,
                 at once by another. The flush       slot of every burst, no earlier     ``full_scale_noise``
                 retires only N entries, so the      burst's entry is ever retired,      at D = 7, window
                 next windows hold three old         and a sum has                       ``back_to_back`` and
                 distances, and the sums are         D + ceil(log2(2 N_max + 1))         ``saturation``
                 unknown after reset. D = 7 at       bits.
                 N = 31 overflows a 12-bit sum.
BR-5   medium    The history needs a read and a      The register files have one read    ``half_window_limits``
                 write per cycle on 24,576 bits,     and one write port. N starts at     and ``short_bursts``
                 and a row is read back 2N + 1       1, so the gap is at least 3C        at B = 16, G = 8,
                 slots after its write, only 2       cycles (6 at C = 2).                window
                 cycles at N = 0 and C = 2.                                              ``half_window_1``
BR-6   medium    At N = 0 a start mark after an      N starts at 1, so the last          ``start_after_gap``
                 input gap cannot put ``tlast`` on   symbol of a burst is still          at B = 16, G = 8
                 a beat that has already left the    inside when the next start mark
                 block.                              closes the burst.
BR-7   low       Two opposite quarter-turn steps     The slip target counts pilot        ``quarter_slips``,
                 between two pilots cancel, and a    intervals with one step, and the    ``eighth_steps``,
                 quarter-turn step never changes     jump flags are tested with steps    ``event_overflow``
                 the metric, so neither pilots nor   of close to an eighth of a turn.
                 jump flags see them.
DR-1   medium    The order of the quarter turn,      The architecture states the         ``decision_boundaries``,
                 the decision and the rounding       order (turn, then decide on the     the model self-test
                 was not stated, and exact ties      full-precision value) and the       of the decision rule
                 are common, so a model and the      interface specification gives
                 design could decide a value on a    the tie rule at every boundary,
                 boundary differently.               0 included.
DR-2   medium    A component saturated to -128       The rounded point is saturated      ``full_scale_noise``,
                 wraps when a quarter turn negates   symmetrically to +-127 at W = 8     ``decision_boundaries``
                 it, so a +7 leaves as -7.           before the turn.
DR-3   low       The decision and the output         Stated in the architecture. The     ``make bps-accuracy``
                 symbol can differ within half a     LEVEL fields are the decisions,
                 unit of a boundary, so a checker    and the accuracy run counts
                 that slices the symbol sees the     errors on them.
                 old loss.
DR-4   medium    N = 0 breaks the start-mark         The register limits every           ``half_window_limits``
                 close, the history read distance    written N to 1 to N_max.
                 and the register shadow.
DR-5   low       The data rate holds only for        The architecture gives the          ``make bps-perf``
                 long bursts. At N = 30 and          minimum, about 1,430 symbols at
                 K = 32 it reaches 75.85 MSym/s      N = 31. None in the design,
                 from 1,380 symbols.                 because captures are long bursts.
DR-6   low       The outcome of an event that        The event is dropped, counted       ``event_overflow``
                 finds the event FIFO full was       and flagged in a sticky status
                 not stated.                         bit (the interface
                                                     specification, section 7).
DR-7   low       A slot counter that wraps in a      The slot count stops past 2N + 1    ``index_saturation``
                 burst longer than 65,536 slots      and the centre index saturates.
                 would stop the emit and retire
                 flags.
IR-1   medium    C = 4, N = 2. A start beat is       The CSR presents a shadow that      ``held_writes``,
                 held at cycle 4 and a write of      is frozen in the transfer cycle     ``first_beat_writes``,
                 HALF_WINDOW = 5 has its response    while the hold is full, and the     ``a_burst_regs`` of
                 at cycle 6. If the shadow           ingest keeps N, K and J of each     ``make bps-formal``
                 follows the live registers again    burst itself, so the held burst
                 after the flush, the held burst     uses the values of its transfer
                 runs with N = 5, and every          cycle.
                 output beat of it differs from
                 the model.
IR-2   low       The interface still said that       Sections 4.1, 5.1, 6.4, 8 and 9     ``restart_marks``,
                 the first beat of the next burst    give the acceptance of a held       the ready probe and the
                 is accepted after the last flush    beat, its slots, the cycles in      timing checks of
                 slot, and gave no cycle for the     which it is counted and its loss    ``kvr_bps_tb_checks``
                 counters of a held beat.            in a reset.
IR-3   low       The FIFO depth formula gave 41      The formula counts the pipeline     P2 and P3 of
                 entries in the default build        budget beyond the slot's own C      ``make bps-formal``
                 against the 40 of the text.         cycles. The FIFO and the credit
                                                     count take their size from one
                                                     function.
VF-1   low       N = 2, default build. A start       The RTL was kept, because its       ``held_counts``,
                 beat is held at cycle 1736. A       ingest registers the counter        ``clear_orders``
                 SYMBOLS read served at cycle 1737   strobes and no port feeds a
                 returns 4, not 5, and BURSTS is     counter in its own cycle.
                 one cycle late in the same way.     Sections 6.4 and 10 now give the
                 The specification counted a held    cycle in which an access is served
                 beat "when it is transferred"       and count every input beat in the
                 and gave no cycle in which an       cycle after its transfer.
                 access is served.
=====  ========  ==================================  ==================================  =====================
