.. ----------------------------------------------------------------------------
.. test_plan.rst : Kinvara-LDPC features, tests and cover points
.. ----------------------------------------------------------------------------

=======================
Kinvara-LDPC Test Plan
=======================

1. Verification
===============

Kinvara-LDPC is tested at two levels. Every unit has its own testbench in
``dv/unit/<unit>``, which drives the unit's ports and compares its outputs with
a reference written from the Kinvara-LDPC Interface Specification and the
Kinvara-LDPC Architecture. The top-level testbench ``kvr_tb`` in ``dv/tb``
runs case scripts against ``kvr_top``. Each script is written by
``dv/model/make_case.py`` from the bit-exact Python model, so every expected
register value, output beat and status beat comes from the model and never
from the design. Protocol checks on the top-level ports run in every case.
Among them, ``irq_o`` must be high within four clock edges of a status beat
whose retirement sets an enabled JOB_DONE, LENGTH_ERR or PROFILE_ERR bit.

``make test`` runs the register header check, the model self-tests, the unit
tests and the top-level CI case set.
``make coverage`` runs the same tests on builds instrumented for coverage,
merges the data and checks it against section 5. These builds keep every
assertion of the plain builds, and a failed run fails the target, so the CI
runs the unit and top-level tests only there.

2. Tests
========

2.1 Unit tests
--------------

The following table lists the unit testbenches, their builds and what each one
checks. Builds are named by the configuration fields they set.

==========  ============================  ===============================================
Unit        Builds and runs               Checks
==========  ============================  ===============================================
``ram``     Behavioral and macro tiling,  RAM wrappers, macro tiling in depth and width,
            seeds 1 and 7                 clock gate glitch freedom
``rot``     z16_a8, z32_a8, z64_a8,       Every shift of every legal Z, lanes at and
            z128_a8, z256_a8, z128_a7,    above Z unchanged
            z128_a9
``wram``    w4, w6, w8                    Weight streams in issue order, write banks,
                                          host read-modify-write during decoding,
                                          reset in a frame
``cnu``     z128_a8_w6, z16_a7_w4,        V2C, two minima, weighting, APP update, layer
            z32_a9_w8, z16_a9_w6, seeds   checks and flip reports against a sequential
            1 to 3                        layered model, degrees 1 and 32, zero
                                          weights, reset with traffic in flight
``sched``   ZMax 128 and 32, 25 runs of   Edge fetch, scoreboard, layer slots, write
            the scenarios random,         order, profile errors, early termination,
            errors, et, share, storage,   copy and final pass against an expected read
            perf, perf_et and reset       sequence, layer starts on shared storage
                                          and after a repeated column
``csr``     z128_w6, z32_w4, z256_w8,     Register map, access types, VALID field
            seeds 1 to 3                  checks, submission and in-use refusals,
                                          interrupt, counters, same-cycle priorities,
                                          release of reset, random traffic
``ingest``  ZMax 128, 32 and 256, seeds   Unpacking, saturation, column assembly,
            1 to 3                        short and long frames, no job, reset in a
                                          frame
``egress``  z128_a8, z32_a7, z256_a9,     Decision packing, ``tkeep``, BITS_CHANGED,
            z64_a8, seeds 1 to 3          status beat, backpressure, reset while
                                          sending
==========  ============================  ===============================================

2.2 Top-level cases
-------------------

The CI runs every named case of ``make_case.py`` at ZMax 128, AppWidth 8 and
WeightWidth 6 with model seeds 1, 2 and 3. Each run takes its source gap and
sink stall percentages in turn from the set (0, 0), (20, 20), (50, 0), (0, 50),
(30, 70) and (10, 10), so a case meets several traffic patterns. The directed
cases in ``dv/tests/cases`` run once each. The following table lists the
cases.

==========================  ===================================================
Case                        Content
==========================  ===================================================
``smoke``                   One profile at Z = ZMax, four frames
``frames_snr``              40 frames over five SNRs, trained and plain weights
``test_edge_order``         Three generated 8 x 40 codes in recommended order
``perf``                    Eight back-to-back frames of the throughput profile
``test_raw_distance``       Two layers sharing a column, read last and written
                            first to force scoreboard waits
``test_worder``             Random read and write orders
``test_weights_per_edge``   Wild and trained weights per edge and iteration
``test_profile_switch``     Alternating Z and column count, 12 x 48 code
``test_et_short_codes``     Codes of one and two layers that converge in the
                            first iteration with early termination
``test_degree_one``         A layer of one edge with small weights
``test_share_all``          Consecutive layers sharing every column
``test_z16_shifts``         Z = 16 with shifts 0 and 15
``test_full_scale``         Channel LLRs at full scale
``test_zero_weights``       Zero weights and offset 7 on some edges
``test_caps``               Caps 1 and 32, refused caps 0 and 33
``test_eight_profiles``     Eight profiles of different Z
``test_eight_profiles_et``  Eight profiles back to back, early termination on,
                            off and mixed
``test_profile_errors``     One malformed profile of each kind, each followed
                            by a good job
``test_layers_past_limit``  13 layers of degree 3 in a range with LAYERS 12,
                            read back to back, then a good job
``test_layers_past_short``  15 layers of degree 2 in a range with LAYERS 12,
                            then a good job
``test_repeated_visits``    One-layer codes of degree 4 to 8 whose repeated
                            column is written first and last, then a good job
``test_length_errors``      Early and missing ``s_axis_tlast``, a drop with no
                            job waiting
``test_regs_descriptor``    VALID field checks, one bad field at a time
``test_regs``               Reset values, access types, unmapped addresses,
                            submission refusals, full queue, in-use refusals,
                            interrupt, counter clear
``test_reload_refused``     In-use refusals under a held output, reload of
                            another profile while decoding
``test_reset``              Reset during input, during decoding and during
                            output under a held sink
``test_strobes``            Write strobes and address bits 1 and 0 ignored
``test_same_cycle``         A write and a read presented together
``test_reset_cut``          Reset inside a bus transaction, an input frame and
                            an output frame
``test_races``              Retirement against counter clear, interrupt clear
                            and a submission to a full queue
``test_status``             STATUS bits through ingest, output and a dropped
                            tail
``test_shared_ranges``      Profiles naming overlapping edge ranges
``test_random``             Random profiles, orders, weights, caps and SNRs
``test_weight_sweep``       Every weight and offset against magnitudes at the
                            rounding, clamp and saturation points, read
                            through probe columns
``test_ingest_sweep``       Every container value in every byte position
``test_rotation_sweep``     Z of 16, 24, 40, 120, ZMax - 8 and ZMax, shifts 0,
                            1, Z - 1 and wrapping differences, degree 32
``test_partial_beats``      Every partial ``m_axis_tkeep`` value
``test_reload_decoding``    Refused writes while the profile decodes and while
                            its result is held, neighbour reload
``test_reset_idle``         Reset with nothing in flight, then each kind of
                            first-cycle access
``test_edge_access``        Edge table reads, writes read back at once and
                            same-cycle pairs during decoding, then a job on
                            the entries rewritten meanwhile
``test_both_errors``        Malformed profiles with short and long frames,
                            status flags, both counters and each interrupt
                            bit cleared alone
``test_status_range``       Tags over all 16 bits, BITS_CHANGED up to COLS x Z
``test_valid_clear``        VALID cleared by each field, checks at wide values
``test_irq_sources``        Each interrupt bit alone, enable and clear timing
``test_smallest_code``      One column, one layer, one entry, two-beat frames
``test_verdict_terms``      Verdict held off by flips, relapse before the cap
``test_queue_hold``         Eight jobs behind a long output hold, input
                            stalled with both channel slots taken, ninth job
                            and in-use writes refused, the frame sent for the
                            ninth job kept for the next accepted one
``test_access_timing``      Decode time with and without edge table
                            accesses, one, two, three and many accesses per
                            decode under stream traffic, weights read and
                            written during decoding in words shared with
                            in-use entries
``test_ignored_writes``     Writes to counters, read-only registers, CTRL
                            and unmapped neighbours of mapped addresses
``test_error_races``        Retirements with both error flags against
                            counter reads, counter clear and interrupt clear
``test_drop_full``          Tail of an overlong frame dropped with both
                            channel slots taken, the next frame held
``test_submit_order``       Entries and weights of a valid profile rewritten
                            between two jobs on one frame
``test_reset_one_edge``     Power-up reset of one rising edge from random
                            state, then resets of one edge at 18 cycles spread
                            over four jobs while frames are taken and results
                            sent, each followed by a reload, and jobs from the
                            last release
``regs_access``             Directed register access script
==========================  ===================================================

``make perf`` checks throughput outside CI. It runs the ``perf`` case once
with no source gap and no sink stall and takes the intervals between the
status beats of the eight back-to-back frames, leaving out the first interval.
The run fails when any of the other six intervals is above 1,800 cycles, the
target of the Kinvara-LDPC Interface Specification, section 12, and it prints
their mean and the worst of them.

``test_access_timing`` also checks decode time. It decodes one frame twice in
each round, once alone and once with host accesses to the edge table, and a
decode with N such accesses may take at most N cycles longer (the Kinvara-LDPC
Interface Specification, section 11). Each span runs from the cycle in which
the job's frame is queued to the acceptance of its status beat. The source
gaps and sink stalls are switched off while the spans are measured, so the
span of a frame decoded alone depends on the design only.

A second part of ``test_access_timing`` checks every access against the bound
on its own, with a source gap of 30% and a sink stall of 60%. Jobs on one frame
are queued in groups of five. The first job of a group decodes without host
accesses, and each of the other four meets exactly one edge table access (a
read of an entry in use, a write of a free entry, a refused write or a read
outside the profile) or one write and read presented together, which count as
two. The access of the second job starts with its decode, while the result
before it is still leaving, and the others start at a random point up to 90% of
the first job's decode time. The testbench takes the start and end of every
decode from ``kvr_sched``, because the span at the ports also holds stream
stalls. It checks that each access ends inside its decode and that the decode
takes at most one cycle per access longer than the first one of its group. At
least one access must meet a stalled output beat, and at least one decode must
receive input beats before its access ends.

A third part queues five jobs on the same frame under the same traffic. The
first and the last decode without host accesses, and the last only sends its
frame during the decode before it. The second decode meets two edge table
accesses and the third meets three. These are single accesses and same-cycle
pairs at random points up to 90% of the first decode's time, and the first
access of the second decode starts with that decode. The fourth decode meets
one access or pair at every 2% of the first decode's time, from its start to
90%, which gives 51 to 60 accesses. The specification sets no largest number
of accesses in one decode. Each decode is checked as in the second part, and
the third part must by itself meet an output stall and input beats.

``make params``, which the CI runs, builds the top-level testbench at ZMax 32,
64 and 256, AppWidth 7 and 9 and WeightWidth 4 and 8, each with the other
fields at their defaults. Every build runs ``test_eight_profiles_et``, whose 24
frames decode on trained weights per edge with early termination on, off and
mixed, and ``test_weights_per_edge``, whose eight frames decode on wild and
trained weights per edge and iteration. Every build also runs
``test_weight_sweep``, ``test_ingest_sweep`` and ``test_regs``, because the
weighting, the input saturation and the capability registers depend on the
build's widths. Every case compares every output bit with the model.

2.3 Formal proofs
-----------------

``make formal`` runs three SymbiYosys proofs at ZMax 16 with four columns,
three layer slots and degree 4. All three take this configuration from one
include file of ``dv/formal``. The scoreboard proof connects
``kvr_sched_issue``, ``kvr_sched_wback`` and ``kvr_sched_verdict`` to a free
edge stream and to a model of ``kvr_cnu``. The stream follows the rules of a
well-formed profile. A head entry stays until it is taken, no column repeats
inside a layer, a layer ends at the largest degree, and nothing follows the
final iteration or the end of the decode. The ``kvr_cnu`` model writes every
step back in W3 with the column of its buffered read and sends layer checks and
flip reports at fixed delays. A monitor numbers the layers and counts the open
reads of every column. The stream proof shows that the prefetch queue of
``kvr_sched_fetch`` presents such a stream for any table contents. It counts
the iteration one bit wider than the entry field, so it also covers a cap of
MaxIter. The column rule is a profile rule, and a profile that breaks it is
flagged as a profile error.

The stream proof assumes that ``kvr_sched`` pops only a valid entry and never
pops, starts or flushes the prefetch queue in the same cycle. The link proof
shows these four rules on the whole of ``kvr_sched``, with its four submodules
and every input left free. Each rule is also a concurrent assertion of
``kvr_sched`` (``assert_fetch_pop_valid``, ``assert_fetch_pop_not_start``,
``assert_fetch_pop_not_flush`` and ``assert_fetch_start_not_flush``), so every
simulation with ``--assert`` checks it as well. A planted fault in a copy of
``kvr_sched.sv`` breaks each rule in turn, and a bounded run of the link
harness finds a trace from reset for each within ten cycles.

The following table lists the proof tasks.

======================  ===================  ==========================================
Task                    Method               Checks
======================  ===================  ==========================================
Scoreboard ``prove``    Induction, length 2  No decode read of a column that is open
                                             for another layer and no write-back
                                             without an open read, in every state of
                                             a decode and after its end
Scoreboard ``cover``    22 cycles            Slot reuse, a read released by the
                                             write-back of its column, a discard with
                                             open reads and five more points
Stream ``prove``        Induction, length 2  Entries only between start and flush,
                                             position, layer and iteration fields,
                                             degree and iteration limits, nothing
                                             after the final iteration, head held
                                             until taken
Stream ``cover``        16 cycles            A full queue, a second iteration, a layer
                                             of the largest degree
Link ``prove``          Induction, length 2  A pop only of a valid entry, no two of
                                             pop, start and flush in one cycle, for
                                             any inputs of ``kvr_sched``
Link ``cover``          20 cycles            A pop, a pop that ends an iteration, a
                                             flush, a start while a result waits for
                                             its final pass
======================  ===================  ==========================================

The induction rests on helper invariants. Every pending column has exactly one
write in flight, which belongs to its owner slot. That write is counted over
the read positions of the open layer, the write steps of ready layers, the step
register and the write pipeline. The layer order, the read register, the step
register and the write-order check are tied to the slot states. The invariants
that stay inside one unit are also assertions of ``kvr_sched_issue`` and
``kvr_sched_wback``, so every simulation checks them.

A write-back after the end of a decode would have no open read, because the
monitor closes every read at the end. A second group of invariants excludes it
by showing that the write path is empty when the verdict that ends the decode
arrives. The harness carries the iteration of every write step
through its write pipeline and flip delay, and counts the iterations whose last
flip report has arrived. The invariants state the following:

- Iterations never fall from the oldest flip report through the write
  pipeline, the step register and the layer order to the stream, and rise only
  after the last layer of an iteration. None is older than the flip count or
  beyond the final iteration.
- The flip queue of ``kvr_sched_verdict`` holds the layers of the write path in
  order, with their slot, way and last-layer flag.
- A flip done bit is set only for an iteration whose last flip report has
  arrived, so no verdict is given before its iteration has been written back.
- With early termination no layer writes before the verdict of the iteration
  ahead of it.
- After the end of the decode the step register, the write pipeline and the
  layer order stay empty.

These invariants are kept in the proof harness, not in the units, because they
span all three units and the ``kvr_cnu`` model.

Apart from the four link rules, the proofs leave out the frame control of
``kvr_sched``, which is the frame accept, the copy into the APP memory, the
final pass, the wait for the layer checks of a discarded decode and
back-to-back decodes. The verdict value itself, which is formed from the layer
checks and the flip reports, is not checked by the proofs, and neither is the
timing of the real ``kvr_cnu`` against the fixed delays of its model. The
stream proof also assumes that the frame fields which ``kvr_sched`` holds for
the prefetch queue change only in the cycle after a start, and that the cap
lies between 1 and MaxIter. The first is checked in simulation only, by
``assert_fetch_frame_held``, and ``kvr_csr`` refuses a job with any other cap.
The ``sched`` unit testbench checks these parts against its expected read
sequence and flags any write step or write-back without an open layer. The
``perf``, ``test_et_short_codes`` and ``test_eight_profiles_et`` cases check
them at the top level.

3. Features
===========

The following table maps each feature of the Interface Specification to the
tests that exercise it and to the cover points of section 4 that show it was
reached. The section column refers to the Kinvara-LDPC Interface
Specification.

=============================  =======  ==========  ==========================  =====================================
Feature                        Section  Units       Top-level cases             Cover points
=============================  =======  ==========  ==========================  =====================================
Register map and access types  5.1 to   csr         ``test_regs``,              ``cov_unmapped_read``,
                               5.3,                 ``test_strobes``,           ``cov_unmapped_write``,
                               5.10                 ``test_status``,            ``cov_counter_clear``
                                                    ``regs_access``
AXI4-Lite handshakes           5.10     csr         All                         ``cov_aw_before_w``,
                                                                                ``cov_w_before_aw``,
                                                                                ``cov_aw_w_together``,
                                                                                ``cov_b_backpressure``,
                                                                                ``cov_r_backpressure``
Profile load and VALID checks  4.1,     csr         ``test_regs_descriptor``    ``cov_valid_refused_fields``
                               5.7
Job submission and refusals    5.4      csr         ``test_regs``,              ``cov_queue_full``,
                                                    ``test_caps``,              ``cov_submit_refused_full``,
                                                    ``test_queue_hold``         ``cov_submit_refused_invalid``,
                                                                                ``cov_submit_refused_cap_zero``,
                                                                                ``cov_submit_refused_cap_high``
In-use refusals and reload     4.1,     csr, wram   ``test_regs``,              ``cov_write_refused_descriptor``,
                               5.10,                ``test_reload_refused``     ``cov_write_refused_edge``,
                               11                                               ``cov_write_refused_weight``,
                                                                                ``cov_reload_while_decoding``,
                                                                                ``cov_edge_write_while_decoding``
Frame input and assignment     4.2,     ingest      All                         ``cov_input_backpressure``
                               6.1
Layer update arithmetic        8.1,     cnu, rot    ``frames_snr``,             ``cov_app_saturate_high``,
                               8.2                  ``test_full_scale``,        ``cov_app_saturate_low``
                                                    ``test_zero_weights``,
                                                    ``test_weights_per_edge``
Scoreboard and edge order      7.2,     sched       ``test_raw_distance``,      ``cov_sb_read_stall``,
                               7.3                  ``test_worder``,            ``cov_sb_pass_on_write``,
                                                    ``test_share_all``,         ``cov_slot_stall``,
                                                    ``test_edge_order``         ``cov_wback_finalize_wait``
Cap and early termination      8.3      sched, cnu  ``test_caps``,              ``cov_status_early_stop``,
                                                    ``test_et_short_codes``,    ``cov_early_stop_short_code``,
                                                    ``test_eight_profiles_et``  ``cov_et_decode_end``,
                                                                                ``cov_et_read_block``,
                                                                                ``cov_wback_verdict_wait``,
                                                                                ``cov_status_converged_without_et``,
                                                                                ``cov_status_cap_unconverged``,
                                                                                ``cov_status_one_iteration``,
                                                                                ``cov_status_max_iterations``
Results and status beat        6.2,     egress      All                         ``cov_partial_data_beat``,
                               6.3,                                             ``cov_copy_waits_final_pass``
                               8.4
Output backpressure            4.2,     egress      ``test_reload_refused``,    ``cov_output_backpressure``,
                               9.1                  ``test_queue_hold``,        ``cov_status_backpressure``,
                                                    all with a sink stall       ``cov_output_long_stall``
Length errors                  9.2      ingest      ``test_length_errors``,     ``cov_length_short``,
                                                    ``test_both_errors``        ``cov_length_short_first_beat``,
                                                                                ``cov_length_long``,
                                                                                ``cov_drop_without_job``,
                                                                                ``cov_status_length_error``
Profile errors of each kind    9.3      sched       ``test_profile_errors``,    ``cov_perr_column``,
                                                    ``test_both_errors``,       ``cov_perr_shift``,
                                                    ``test_repeated_visits``,   ``cov_perr_degree_limit``,
                                                    ``test_layers_past_limit``  ``cov_perr_missing_last``,
                                                                                ``cov_perr_write_order``,
                                                                                ``cov_sb_repeated_column``,
                                                                                ``cov_perr_layer_count``,
                                                                                ``cov_status_profile_error``
Interrupt and counters         4.3,     csr         ``test_regs``,              ``cov_irq_raised``,
                               5.5,                 ``test_reset``              ``cov_irq_cleared``
                               5.6
Reset in operation             10       all         ``test_reset``,             ``cov_reset_mid_frame``,
                                                    ``test_reset_cut``,         ``cov_reset_frame_held``,
                                                    ``test_reset_one_edge``     ``cov_reset_output_pending``,
                                                                                ``cov_reset_mid_write``
Concurrent requests            11       csr         ``test_same_cycle``,        ``cov_read_write_together``,
                                                    ``test_races``,             ``cov_reload_while_decoding``
                                                    ``test_shared_ranges``,
                                                    ``test_edge_access``,
                                                    ``test_access_timing``
Lifting sizes and profiles     1, 3     rot, cnu    ``test_z16_shifts``,        ``cov_job_z_min``,
                                                    ``test_eight_profiles``,    ``cov_job_z_max``,
                                                    ``test_profile_switch``     ``cov_job_largest_code``,
                                                                                ``cov_eight_profiles_used``
Build parameters               3        all         ``make params``, section    None, builds of section 2.1
                                                    2.2
=============================  =======  ==========  ==========================  =====================================

4. Cover points
===============

4.1 Port cover points
---------------------

The port cover points are ``cover property`` statements in
``dv/coverage/kvr_cover.sv``, which is bound to ``kvr_top`` in the coverage
build only. They look at the top-level ports and at a port-level shadow of the
profile descriptors, the job queue and the input frame, which the module
rebuilds from the transfers it sees. The following table gives the event that
each one counts.

====================================  ===========================================================
Cover point                           Event
====================================  ===========================================================
``cov_aw_before_w``                   A write address arrives before its data
``cov_w_before_aw``                   Write data arrive before their address
``cov_aw_w_together``                 Address and data of a write arrive in one cycle
``cov_read_write_together``           A read and a write presented in one cycle
``cov_b_backpressure``                BVALID held while BREADY is low
``cov_r_backpressure``                RVALID held while RREADY is low
``cov_unmapped_read``                 A read answered with SLVERR
``cov_unmapped_write``                A write to an unmapped address answered with SLVERR
``cov_counter_clear``                 An accepted write of 1 to CTRL.CNT_CLEAR
``cov_queue_full``                    Eight jobs queued
``cov_submit_refused_full``           A refused submission whose only fault is a full queue
``cov_submit_refused_invalid``        A refused submission whose only fault is a profile
                                      with VALID 0
``cov_submit_refused_cap_zero``       A refused submission whose only fault is CAP 0
``cov_submit_refused_cap_high``       A refused submission whose only fault is CAP above 32
``cov_eight_profiles_used``           Jobs accepted on all eight profiles since reset
``cov_job_z_min``                     A job accepted on a profile with Z = 16
``cov_job_z_max``                     A job accepted on a profile with Z = ZMax
``cov_job_largest_code``              A job accepted on a profile of 12 layers and 48 columns
``cov_valid_refused_fields``          A refused setting of VALID on a profile not in use
``cov_write_refused_descriptor``      A refused descriptor write to a profile in use
``cov_write_refused_edge``            A refused edge table write
``cov_write_refused_weight``          A refused weight write
``cov_reload_while_decoding``         An accepted descriptor write while jobs are queued
``cov_edge_write_while_decoding``     An accepted edge or weight write while jobs are queued
``cov_input_backpressure``            ``s_axis_tready`` low under a waiting beat while a job
                                      waits for its frame
``cov_length_short``                  ``s_axis_tlast`` before the frame length, after the
                                      first beat
``cov_length_short_first_beat``       ``s_axis_tlast`` on the first beat of a longer frame
``cov_length_long``                   No ``s_axis_tlast`` on the frame's last beat
``cov_drop_without_job``              A dropped tail beat accepted while no job waits
``cov_output_backpressure``           A data beat held while ``m_axis_tready`` is low
``cov_status_backpressure``           A status beat held while ``m_axis_tready`` is low
``cov_output_long_stall``             ``m_axis_tready`` low for 1,000 cycles under a valid beat
``cov_partial_data_beat``             A last data beat with ``tkeep`` below 0xFF
``cov_status_early_stop``             A status beat of an ET_EN job, converged, with
                                      ITERATIONS below CAP
``cov_early_stop_short_code``         The same on a profile of one or two layers
``cov_status_converged_without_et``   A converged status beat of a job without ET_EN
``cov_status_cap_unconverged``        A status beat with ITERATIONS = CAP and CONVERGED 0
``cov_status_one_iteration``          A status beat of a job with CAP 1
``cov_status_max_iterations``         A status beat with ITERATIONS 32
``cov_status_length_error``           A status beat with LENGTH_ERR set
``cov_status_profile_error``          A status beat with PROFILE_ERR set
``cov_irq_raised``                    ``irq_o`` rises
``cov_irq_cleared``                   ``irq_o`` falls outside reset
``cov_reset_mid_frame``               Reset asserted while an input frame is partly received
``cov_reset_frame_held``              Reset asserted while a received frame has not produced
                                      its result
``cov_reset_output_pending``          Reset asserted while ``m_axis_tvalid`` is high
``cov_reset_mid_write``               Reset asserted after the address or data of a write
                                      and before its response
====================================  ===========================================================

4.2 RTL coverage points
-----------------------

Events inside the scheduler and the lanes are not visible at the ports. They
are read from the expression coverage of the top-level build, where each point
counts the cycles in which a named combination of terms decides an
expression. Points on a continuous assignment count every cycle in which the
combination holds, including cycles without a valid entry, so they show that a
condition arose but not that it mattered. The unit tests check the timing of
these events exactly. ``dv/coverage/cover_points.txt`` gives the file and the
expression of each one. The following table gives the events.

==============================  ================================================================
Cover point                     Event
==============================  ================================================================
``cov_sb_read_stall``           The next read waits on a column pending for another layer slot
``cov_sb_pass_on_write``        A read of a column passes in the cycle of its write-back
``cov_slot_stall``              A first read of a layer waits for a free layer slot
``cov_sb_repeated_column``      A column read twice in one layer, which reads without stalling
``cov_wback_finalize_wait``     A write-back waits for the finalize of its layer
``cov_wback_verdict_wait``      A write-back of iteration t+1 waits for the verdict of t
``cov_et_read_block``           A layer of iteration t+2 waits for the verdict of t
``cov_et_decode_end``           Decoding ends on a converged verdict with early termination,
                                discarding the layers in flight
``cov_perr_column``             An edge entry with COL >= COLS
``cov_perr_shift``              An edge entry with SHIFT >= Z
``cov_perr_degree_limit``       A layer that reaches 32 entries
``cov_perr_missing_last``       A layer ended by the range or the degree limit, not by LAST
``cov_perr_layer_count``        A layer count that differs from LAYERS
``cov_perr_write_order``        A layer whose WORDER values are not a permutation
``cov_copy_waits_final_pass``   The copy of a new frame waits for the final pass of the
                                previous one
``cov_app_saturate_high``       An APP update saturates at the positive limit
``cov_app_saturate_low``        An APP update saturates at the negative limit
==============================  ================================================================

5. Coverage
===========

Every unit testbench and the top-level testbench are built and run by their
own Makefiles with ``COVERAGE=1``, which adds Verilator line and user coverage
(``--coverage-line``, ``--coverage-user``). The top-level build also adds
``--coverage-expr`` and binds the port cover points of section 4.1. Testbench
code is not instrumented. Each run writes its own data file, and
``make coverage`` merges them with ``verilator_coverage``.

The figures are taken with the standard tools. ``verilator_coverage
--write-info`` writes the line and branch points of the merged data as an lcov
trace file, lcov keeps the files in ``rtl/`` and applies the exclusions, and
``lcov --summary`` gives the percentages. A line is covered when a point on it
was hit in any build or instance. Every point on a line that holds more than
one point counts as a branch, so the arms of each ``if``, ``case`` and
conditional operator are branches, and a point that several instances or
builds hold counts once for each. Expression points are not counted in either
figure.

Cover points are read from the sources annotated by ``verilator_coverage
--annotate-points``. A port cover point is found by its label, and an RTL
point of section 4.2 by the file, the expression and, where given, the source
line listed in ``dv/coverage/cover_points.txt``. A name counts as hit when the
sum over its points and instances is above zero.

Code is left out of the figures only through ``dv/coverage/exclusions.lcovrc``,
an lcov configuration file in which each exclusion is a line pattern or a
range between a start and a stop pattern, with a written reason. lcov reports
the number of lines and points it suppressed. The coverage target is met when
all of the following hold:

* Every build and every run of the unit and top-level tests passes and writes
  its data file.
* At least 90% of the RTL's lines and at least 90% of its branches are
  covered.
* Every cover point of section 4 is present in the data and hit at least once.

A missing data file, a cover point that is not in the data, a summary line
that cannot be read, an exclusion pattern that matches no line, or a start or
stop pattern without its partner counts as a failure.

6. Mutation check
=================

``make mutants`` checks that the tests catch faults in the RTL. It applies 30
one-line faults, one at a time, each to its own copy of the tree, and runs the
test named for it. Half of the faults are drawn from control logic
(sequencer, register block, ingest, egress and weight memory) and half from
the datapath (check-node unit and rotator). Their lines were drawn once with
``shuf``, and ``dv/mutants/mutants.tsv`` holds each fault as id, unit, file,
line, old text, new text and test.

A fault is killed when its test fails, and a stop by the testbench's cycle
watchdog counts as a failure. A build error or a wall-clock time-out is not a
kill. Every test named in the table first runs on an unchanged copy and must
pass there, or its faults are not run and the check fails. The copies share
compiled objects through ccache, so an object whose generated C++ a fault
leaves unchanged is not compiled again. A fault that survives must get a new
test or be proved equivalent (``make equivalence``). At most two faults may
be waived, each with a written reason in ``dv/mutants/waivers.tsv``.

An equivalence proof compares the original RTL with a copy that carries the
fault, at ZMax 16, the smallest legal build. The rotator and lane proofs use
eqy. The proof of ``kvr_cnu`` is a Yosys script, because eqy splits that unit
into tens of thousands of partitions. It pairs the registers of both copies by
name and structure and assumes that paired registers start equal. The clock
gates are modelled as their enable latches with ``clk2fflogic``, and the
register file macros stay black boxes, which are paired only when their inputs
are proved equal. Every ``$equiv`` cell must be proved. ``make equivalence``
also runs this proof on the killed fault 16, where it must report a
difference, to show that the proof can fail.

A mutant copy of a unit testbench builds with ``-Wno-fatal``, because a fault
that changes a width only warns and its test must judge it. Rows 19 and 25
change widths in ``kvr_cnu``, and both are killed by failed checks of the
``cnu`` unit cases. A row leaves the table only when its mutant does not build
or its old text is gone from the file. When RTL changes move a line, the row keeps its id and
takes the new line number. Replacement rows are added by ``draw.py --add``
with new ids, so that the table keeps its size.

The following table gives the verdicts of ``make mutants`` and
``make equivalence`` on the current RTL.

============================  =====  ==========
Verdict                       Rows   Ids
============================  =====  ==========
Killed                        26     All others
Equivalent, proved by eqy     3      17, 21, 22
Equivalent, proved by Yosys   1      24
Waived                        0
============================  =====  ==========
