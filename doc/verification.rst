==============================
Svir-IMC Verification Plan
==============================

1 Verification Environment
==========================

Svir-IMC is verified in simulation against one transaction-level reference
model in C (``dv/model``), which owns the host-visible memory image, the
compression format, the descriptor layout and the allocator accounting. The
model and the tests are written from the interface specification. The
top-level testbench (``dv/tb``) drives the host port with per-partition
traffic generators, the register port with an APB4 driver and the memory
port with a DDR5 model of programmable latency, bank-conflict delay and
back-pressure. Its scoreboard checks every R beat and B response, holds
every burst to the completion bound, and at quiescence walks the
descriptors in the DRAM model and decodes every page.

The hardest units have testbenches of their own: the host port, the
descriptor cache, the compressor, the decompressor, the scheduler, the
allocator, the copy engines, the tiering unit, the regulator and the
register block. Expected values come from the model or from a behavioural
twin in the testbench, never from the design.

Every unit carries a bound checker (``rtl/<unit>/*_chk.sv``) with concurrent
assertions on its handshakes, FIFOs and invariants, and with the cover
points of section 4. Checkers are bound into every build, unit and top
level, and an assertion failure ends the test. Every test runs from random
initial state (``+verilator+rand+reset+2``) on a fixed seed.

The top-level testbench takes the following options for tracing a run.

===================  ==========================================================
Option               Effect
===================  ==========================================================
``+trace``           prints every handshake of the host, memory and register
                     ports
``+trace_frames``    also prints frame waiters entering, leaving, heading their
                     list and failing, sweep forces, laps and look-ups, growth
                     frame offers, the moves of every copy engine, the tier
                     engine's states and copy reads, and the descriptor cache's
                     issue slots per 1,024 cycles
``+no_bound``        leaves the completion bound unchecked, so a run goes on to
                     its end
``+done_longest``    prints the longest read and write of the run at its end
===================  ==========================================================

The following table lists the other sign-off runs.

=================  ===============================================================
Target             Run
=================  ===============================================================
``make test``      every unit and top-level test, with assertions on, without
                   coverage
``make formal``    SymbiYosys proofs of hazard ordering, allocator ownership and
                   conservation, the regulator's minimum grant, the descriptor
                   cache's host-first issue and the rest of the undisturbed sweep
``make model``     Murphi models of page moves and of the descriptor pipeline
``make mutants``   the drawn one-line faults of ``dv/mutants/mutants.tsv``
``make coverage``  every test with line, branch and cover-point coverage, the
                   test stage of ``make ci`` (section 2)
=================  ===============================================================

2 Coverage Stage
================

2.1 Operation
-------------

``make coverage`` builds every unit testbench and the top-level testbench
again with Verilator line coverage (statement blocks and the arms of every
``if``, ``case`` and conditional operator) and user coverage (the cover
properties of section 4), into ``$(BUILD)/coverage``. Toggle coverage is not
collected. ``make coverage-unit`` does the same without the top-level
testbench, whose coverage build is the longest, and ``COV_TESTS`` names a
subset of the tests. In ``make ci`` this run is the test stage (section 5).
Its verdicts are those of ``make test``, because the coverage build keeps
assertions on and random initial state and the tests run on the same seeds.

Every test runs on its fixed seed through the test runner
(``scripts/run_tests.sh``) and writes its own data file. The top-level
testbench builds with ``JOBS`` cores while the unit testbenches build on one
core each, ``JOBS``/2 + 1 groups of tests (at least two) run side by side,
and the top-level tests run ``JOBS`` less one at a time. A test that stops
on an error still writes its data,
because the coverage build links a fatal handler
(``dv/coverage/svr_cov_fatal.cpp``) that writes it before the exit. The data
files are merged with ``verilator_coverage``, which also writes an lcov file
and annotated sources.

The following table lists the outputs under ``$(BUILD)/coverage``.

======================  =============================================================
File                    Contents
======================  =============================================================
``report/summary.txt``  the unit table, the cover point table and the list of holes
``report/units.txt``    lines and branches hit and total per unit, with percentages
``report/covers.txt``   every cover point with its hit count, the number of tests
                        that hit it and the first three of them
``report/holes.txt``    every cover point never hit
``report/missed.txt``   every line and branch not hit, by file and line
``merged.dat``          merged coverage data
``merged.info``         the same in lcov format
``annotate/``           sources annotated with their counts
``tests.txt``           test results of the coverage run
======================  =============================================================

2.2 Measures
------------

A unit is a folder of ``rtl/`` (``top`` is ``rtl/svr_imc.sv`` with
``rtl/svr_host_path.sv`` and ``rtl/svr_tiering.sv``). A line is
every source line that a line or branch point spans, and it is hit when any
point spanning it was hit. Points are counted per source location, so a
location is hit when any instance or parameter set of its module hit it in
any test. A cover point counts the cycles in which its property held, summed
over the instances of its checker. The cover points are found in the sources
of the bound checkers, so a point that no test build contains is still listed,
as a hole in no test build.

2.3 Result
----------

The target fails when any of the following holds:

- A tool is missing, a build fails or a data file cannot be parsed.
- A test fails that is not listed in ``dv/known_failures.txt``.
- A test that runs a Verilated model leaves no data file. A missing data
  file is a failure, never a zero.
- A user point matches no cover property of the checkers.
- An exclusion or a listed hole has no reason.
- A unit is below 90% of its lines or of its branches.
- A cover point is never hit and is not listed in ``dv/coverage/holes.txt``.

A listed test that fails is reported as a known issue, as in ``make test``,
and its data is counted. Every line and branch not hit is written to
``report/missed.txt``. A run of part of the tests (``COV_TESTS`` given, or
``make coverage-unit``) reports the 90% target and the holes as notes and
does not fail on them, because a subset cannot meet them.

2.4 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, as a
file pattern, the lines (``all``, a line number, a range or a regular
expression on the source line) and the reason. The following table gives the
rules.

============================  ===================================================
Excluded                      Reason
============================  ===================================================
bound checkers                assertions and cover points, measured by the cover
                              points of section 4 instead
ASAP7 macro models            simulation models of the PDK's macros, which the
                              layout replaces
``$fatal`` and ``$error``     failure actions of assertions, which run only when
                              a check fails
============================  ===================================================

Cover points that may stay unhit are listed in ``dv/coverage/holes.txt``,
one a line, as the label and the reason. The list is empty in this release.
A listed label that names no cover property fails the stage, and a listed
point that was hit is reported, so that its line can be removed.

2.5 Results
-----------

``make ci`` ran the coverage stage on every test of ``make test``, on
their fixed seeds, on a clean clone of the design as released. 423 passed
and two failed, both listed in ``dv/known_failures.txt``
(``tb_qos_isolation`` and ``tb_qos_isolation_bg``), and the data of those
two is counted. The
following table gives the figures. Verilator places no point on a
continuous assignment, so the line and branch figures cover procedural code
only. The top modules ``svr_imc``, ``svr_host_path`` and ``svr_tiering``
have no procedural code and so no point.

=======  ==================  =====  =====================  =====  ========
Unit     Lines hit / total   %      Branches hit / total   %      Excluded
=======  ==================  =====  =====================  =====  ========
alloc    867 / 882           98.3   264 / 274              96.4   169
common   58 / 58             100.0  38 / 38                100.0  53
csr      445 / 447           99.6   113 / 118              95.8   0
hif      1,004 / 1,006       99.8   351 / 352              99.7   226
lcmp     115 / 115           100.0  24 / 24                100.0  9
ldec     388 / 388           100.0  121 / 122              99.2   21
mdc      1,519 / 1,524       99.7   464 / 466              99.6   213
move     697 / 702           99.3   240 / 242              99.2   29
msch     1,222 / 1,223       99.9   354 / 356              99.4   50
qos      64 / 64             100.0  29 / 30                96.7   31
rpk      202 / 203           99.5   95 / 96                99.0   55
tier     563 / 565           99.6   217 / 218              99.5   48
all      7,144 / 7,177       99.5   2,310 / 2,336          98.9   904
=======  ==================  =====  =====================  =====  ========

Every unit is above 90% of its lines and branches, and all 149 cover
points were hit in that run.

3 Features and Tests
====================

3.1 Host port and ordering
--------------------------

The following table maps the host-side features of the interface
specification to their tests. Unit tests are named by their make target
without the ``test-`` prefix.

=============================  ============  ==========================================  ==========================================
Feature                        Section       Unit tests                                  Top-level tests
=============================  ============  ==========================================  ==========================================
Reset, access in the first     3             ``hif_reset``, ``mdc_reset``,               ``tb_reset``
cycle after it                               ``msch_reset``, ``lcmp_reset``,
                                             ``ldec_reset``, ``alloc_reset``,
                                             ``qos_reset``, ``common_cells``
Region lookup, DECERR          4.1, 5.4      ``hif_errors``                              ``tb_slverr``, ``tb_errlog``
Region changes under traffic   4.2, 12.8     ``tier_region_hold``, ``tier_hold_drain``,  ``tb_region_switch``,
                                             ``tier_engine_hold_drain``, ``move_fence``  ``tb_tier_mode_change``,
                                                                                         ``tb_tier_commit_move``
Bursts, narrow sizes, WRAP,    5.1           ``hif_bursts``                              ``tb_bursts``
FIXED
Reads, per-ID order            5.2           ``hif_basic``, ``hif_random``,              ``tb_random``, ``tb_backpressure``
                                             ``hif_backpressure``
Writes, strobes, partial       5.3           ``hif_basic``, ``lcmp_directed``            ``tb_partial``,
writes with merge read                                                                   ``tb_partial_read_stream``
Malformed bursts, exclusive    5.4           ``hif_errors``                              ``tb_slverr``
access
Same-line ordering             6.1, 6.2      ``hif_hazard``, ``hif_random``,             ``tb_race``, ``tb_random``
                                             ``hif_fence``
Meetings on a descriptor       6.3           ``mdc_hit_miss``, ``mdc_evict``,            ``tb_evict``
                                             ``mdc_wb_order``,
                                             ``mdc_stall_same_page``
Tracker minimum and maximum    6.3           ``hif_trackers``, ``hif_share``             ``tb_qos_isolation``
per partition
Completion bound, MSHR retry   6.4           ``hif_nack``, ``hif_timer``,                every top-level test (scoreboard
and replay order                             ``mdc_nack``, ``mdc_replay_order``,         bound), ``tb_throttled_aw``,
                                             ``mdc_fill_order``, ``mdc_nack_order``,     ``tb_cov_host_wait_max``,
                                             ``mdc_resv_limit_change``                   ``tb_mshr_rewrite``
=============================  ============  ==========================================  ==========================================

3.2 Data path and memory port
-----------------------------

The following table maps the data path and the memory port to their tests.

=============================  ============  ==========================================  ==========================================
Feature                        Section       Unit tests                                  Top-level tests
=============================  ============  ==========================================  ==========================================
Compression forms and classes  8             ``lcmp_directed``, ``lcmp_random``,         ``tb_random``,
                                             ``lcmp_backpressure``, ``refmodel``,        ``tb_tier_inplace_forms``
                                             ``refmodel_dpi``
Compressor backpressure,       10            ``lcmp_backpressure``, ``lcmp_stall``,      ``tb_throughput``
throughput and latency                       ``lcmp_toggle``, ``lcmp_directed``
Home-slot layout, narrow       7, 8.1        ``ldec_home``, ``ldec_home_classes``,       ``tb_random``, ``tb_throughput``
transfers                                    ``ldec_stream``
Packed layout, lines across    12.1          ``ldec_packed``, ``ldec_flat``,             ``tb_tier_inplace_cross``
chunks                                       ``ldec_copy``, ``ldec_mark``
Decode errors                  9             ``ldec_errors``, ``ldec_random``            ``tb_slverr``
Store-buffer forwarding        6.2           ``ldec_store_fwd``                          ``tb_race``
Scheduler queues, rows,        7             ``msch_random``, ``msch_runs``,             ``tb_throughput``, ``tb_backpressure``
watermarks, drain                            ``msch_watermark``, ``msch_drain``,
                                             ``msch_dr6``, ``msch_stream``,
                                             ``msch_lanes``, ``msch_lanes_slow``,
                                             ``msch_two_beat``, ``msch_aw_w``,
                                             ``msch_ready_flops``
Read-after-write forwarding,   6.3, 7        ``msch_fwd``, ``msch_fwd_launch``,          ``tb_race``
merges                                       ``msch_fwd_fair``, ``msch_merge``,
                                             ``msch_merge_stream``
Priorities and age limit       12.5          ``msch_prio``, ``msch_age``                 ``tb_qos_isolation``
Write-queue share              12.9          ``msch_reserve``, ``msch_credit``,          ``tb_wq_share``
                                             ``hif_share``, ``hif_tier_credit``
Posted destination writes      7, 12.4       ``msch_post_order``, ``msch_post_merge``,   ``tb_tier_repack_rr``
                                             ``msch_post_hold``, ``msch_post_slverr``,
                                             ``msch_post_full``, ``msch_post_ring``,
                                             ``msch_copy_lanes``
Downstream errors              9             ``msch_slverr``, ``msch_fwd_slverr``,       ``tb_slverr``, ``tb_errlog``
                                             ``mdc_fill_err``, ``mdc_wb_err``,
                                             ``mdc_wb_err_remiss``,
                                             ``mdc_wb_err_turns``, ``mdc_poison``,
                                             ``mdc_poison_fill_err``,
                                             ``mdc_poison_fetch_fail``
Flush and page clear           11, 12.1      ``mdc_walk_clear``, ``mdc_walk_traffic``,   ``tb_regs``, ``tb_tier_r31``,
                                             ``mdc_clear_traffic``,                      ``tb_tier_r31_clear``,
                                             ``mdc_clear_pinned``,                       ``tb_tier_r31_midclear``
                                             ``mdc_tier_clear_locked``
Registers, error log,          11, 9         ``csr``                                     ``tb_regs``, ``tb_errlog``
interrupt
RAM wrappers on ASAP7 macro    \-            ``common_cells_asap7``,                     \-
models                                       ``alloc_random_asap7``,
                                             ``mdc_random_asap7``,
                                             ``tier_random_asap7``
=============================  ============  ==========================================  ==========================================

3.3 Tiered mode
---------------

The following table maps tiered mode to its tests.

=============================  ============  ==========================================  ==========================================
Feature                        Section       Unit tests                                  Top-level tests
=============================  ============  ==========================================  ==========================================
Tiered pages, first write,     12.1          ``mdc_tier_place``, ``mdc_tier_hot``,       ``tb_tier_first_write``,
slots, hotness                               ``mdc_tier_age``, ``mdc_tier_zero_free``,   ``tb_tier_grow_read``,
                                             ``mdc_tier_promote_edge``                   ``tb_tier_grow_inflight``
Allocation, quotas,            12.2          ``alloc_random``, ``alloc_reserve``,        ``tb_tier_frame_reuse``,
reservations, headroom                       ``alloc_raise``, ``alloc_headroom``,        ``tb_tier_rsv_refuse``,
                                             ``alloc_offer``, ``alloc_random_err``,      ``tb_tier_rsv_quota_change``,
                                             ``alloc_rsv_limit``                         ``tb_r4_2_handoff``
Chunk halves, free-range push  12.1, 12.2    ``alloc_halves``, ``alloc_push``            ``tb_tier_chunk_halves``,
                                                                                         ``tb_tier_free_push``
Frame shortage, parked write,  12.3          ``tier_force_lap``, ``tier_lap_count``,     ``tb_tier_quota_park``,
forced lap, SLVERR                           ``tier_lapfail_fresh``, ``tier_lap_park``,  ``tb_tier_quota_lap``,
                                             ``tier_force_promote``,                     ``tb_tier_random``
                                             ``mdc_tier_frame_claim``, ``hif_hold``,
                                             ``alloc_handoff``
Promotion and demotion         12.4          ``move_demote_mixed``, ``move_promote``,    ``tb_tier_promote_demote``,
                                             ``move_skip``, ``move_random``,             ``tb_tier_promote_pending``,
                                             ``tier_age_demote``, ``tier_promo_dup``     ``tb_tier_incompressible``
Dirty recopy, failed commits,  12.4          ``move_dirty_recopy``, ``move_hold``,       ``tb_tier_move_writes``,
hold                                         ``move_recopy_noslot``,                     ``tb_tier_move_hold``,
                                             ``mdc_tier_engine``                         ``tb_tier_cx_late_write``,
                                                                                         ``tb_tier_late_write``
Repack, repack becoming a      12.4          ``move_repack_slots``,                      ``tb_tier_slots_repack``,
promotion, capacity abort                    ``move_repack_promote``,                    ``tb_tier_repack_at_quota``,
                                             ``move_rpk_slots``, ``move_rpk_hold``,      ``tb_tier_repack_rr``,
                                             ``move_rpk_issue_slot``,                    ``tb_tier_r34``,
                                             ``move_alloc_fail``,                        ``tb_capfail_random``
                                             ``mdc_tier_capfail_page``,
                                             ``mdc_tier_capfail_edge``
Copy errors and poison         12.4, 12.7    ``move_copy_err``, ``move_write_err``,      ``tb_tier_copy_slverr``,
                                             ``mdc_tier_commit_poison``                  ``tb_tier_dest_slverr``
Lock refusal, fence            12.4          ``move_lock_refused``, ``move_fence``       ``tb_tier_cx_stalled_slot``
Regulation, buckets, hard      12.5          ``qos_bucket``, ``qos_hard_cap``,           ``tb_qos_change``, ``tb_qos_bg``,
and work-conserving modes,                   ``qos_borrow``, ``qos_change``,             ``tb_qos_isolation``,
background metering                          ``qos_bg_charge``, ``qos_bg_settle``,       ``tb_gap_bg_cost``,
                                             ``qos_bg_refund``, ``qos_bg_debt``,         ``tb_r4_4_shallow``,
                                             ``qos_random``,                             ``tb_bg_count``
                                             ``move_bucket``, ``tier_dem_tokens``
Free-list stacks, spill,       12.6          ``alloc_spill_fill``, ``alloc_sync``,       ``tb_tier_free_push``
fill, sync
Sweep rings and laps           12.6          ``tier_ring_basic``, ``tier_ring_onchip``,  ``tb_tier_r33``,
                                             ``tier_ring_full``, ``tier_ring_wrap``,     ``tb_tier_r33_sweep``
                                             ``tier_fill_answers``,
                                             ``tier_sweep_watermark``, ``tier_stale``,
                                             ``tier_zero_free``, ``tier_random``,
                                             ``tier_engine_*``
Sweep rest, failed descriptor  12.6, 9       ``tier_sweep_rest``,                        ``tb_quiesce_incompressible``,
fetch in a look-up, low                      ``tier_sweep_rest_fetch_err``,              ``tb_quiesce_class2``,
watermark above the high one                 ``mdc_tier_age_fetch_err``,                 ``tb_quiesce_ring_err``,
                                             ``tier_sweep_low_above_high``,              ``tb_quiesce_rearm``,
                                             ``sweep_rest_sva``                          ``tb_quiesce_fetch_fail``,
                                                                                         ``tb_sweep_low_above_high``,
                                                                                         ``tb_sweep_low_above_high_wake``
Stack and ring errors          12.7          ``alloc_spill_err``, ``alloc_fill_err``,    ``tb_tier_stack_err``,
                                             ``tier_ring_err``                           ``tb_tier_fill_err``
Descriptor write-back error    9, 12.4       ``mdc_wb_err``                              ``tb_tier_wb_err``
under a move
=============================  ============  ==========================================  ==========================================

3.4 Corner cases of the requirements
------------------------------------

The following table maps the corner cases that the requirements name to
their top-level tests and cover points.

=============================================  ===============================  ======================================
Corner case                                    Top-level tests                  Cover points
=============================================  ===============================  ======================================
A line grows past its last inflation slot      ``tb_tier_grow_read``,           ``c_nack_repack``, ``c_read_locked``
while a read to its page is in flight          ``tb_tier_grow_inflight``
A page is promoted while its demotion is       ``tb_tier_promote_demote``,      ``c_force_and_promote``,
still writing back                             ``tb_tier_promote_pending``      ``c_promote_committed``
A partition's quota runs out mid-repack        ``tb_tier_quota_mid_repack``,    ``c_move_no_space``,
                                               ``tb_tier_quota_drop_repack``    ``c_capacity_failed``
Downstream SLVERR during a page copy poisons   ``tb_tier_copy_slverr``,         ``c_copy_error``,
only that page                                 ``tb_tier_dest_slverr``          ``c_commit_poisoned``
A quota or region mode changes under traffic   ``tb_tier_mode_change``,         ``c_move_withheld``,
                                               ``tb_tier_commit_move``,         ``c_commit_waits``
                                               ``tb_region_switch``
=============================================  ===============================  ======================================

3.5 Completion bound, review findings R4 and reset
--------------------------------------------------

The tests below hold every burst to the completion bound when it completes,
not only at the periodic check of the scoreboard. A burst of up to 16 beats
whose last R beat or B comes more than 20,000 cycles after its address
handshake fails the test at once, and the test prints the longest read and
write it saw as a ``MEASURE`` line. Tests that wait for quiescence before
the final walk also wait until every field of ``IDLE`` (ALLOC, TIER and the
RPK bit of each repack engine) and of ``TIER_IDLE`` reads idle, with the
memory port still quiet after both reads (section 11 of the interface
specification). The fields are read through the masks of
``include/svr_regs.h``, so reserved bits are ignored.

Every top-level test also watches the memory port for the write order of
section 7 of the interface specification. Each write is followed from its
AW handshake to its B, in AW order per ID. A write to a line that already
has a write outstanding fails the test, and so does a read of a line that
has a destination write (write ID 64 or 65) outstanding.

The following table lists the tests.

=============================  ============  ==================================================================
Test                           Section       Checks
=============================  ============  ==================================================================
``tb_tier_random_slow``        6.4, 12       the traffic of ``tb_tier_random`` at 200 cycles of downstream
                                             latency (bank conflicts included) and every memory-port READY
                                             high half of the time, every burst within the bound, the data
                                             and the final walk; CI runs it as ``tb_tier_random_slow_s1`` to
                                             ``_s4`` with ``+seed`` 1 to 4
``tb_tier_repack_backlog``     6.4, 12.4     partitions 1 to 4 each keep six compressed pages waiting for a
                                             repack at once (at least five required), every write within the
                                             bound and OKAY, the data and the final walk
``tb_bound_repack_all``        6.4, 12.4     all 16 partitions keep a compressed page waiting for a repack at
                                             once and partitions 0 to 3 keep six each, under the downstream
                                             of ``tb_tier_random_slow`` with reads of the pages going on:
                                             every burst within the bound, every write OKAY, every page on
                                             fresh chunks, then ``IDLE`` and ``TIER_IDLE`` idle within
                                             200,000 cycles and nothing moving for 20,000 more
``tb_mix_random_slow``         6.4, 12       six partitions send bursts of every type, size and strobe
                                             pattern to a bypass, a compress-in-place and a tiered region
                                             under the same downstream, with sweeps, promotions, repacks
                                             and the frame waits of partition 5 (frame quota 6): every read
                                             checked against the model, every burst within the bound, the
                                             background drained as above, and the final walk
``tb_move_posted``             7, 12.4       two demotions under a downstream of 200 cycles with AWREADY and
                                             WREADY high half the time while the pages are read without
                                             pause: no read of a line whose destination write is
                                             unanswered, reads of the new layout after the commit, the data
``tb_r4_1_merge``              12.4          recopied lines of one destination beat under a slow write
                                             channel, then a frame freed by a demotion with host writes to it
                                             queued and taken by a promotion: the moves commit, every engine
                                             write gets one B on its engine ID, the data and the final walk
``tb_r4_2_handoff``            12.2, 12.3    a partition whose reservation equals its quota at its growth
                                             limit, first writes arriving as fast as its four write trackers
                                             allow: every write within the bound and OKAY
``tb_r4_3_region``             4.2, 12.4     a repack request held by an empty bucket, then the region
                                             committed as compress in place: no copy runs, no descriptor of
                                             the new region gains chunk pointers, chunks unchanged
``tb_r4_4_shallow``            12.4, 12.5    a background bucket of depth 64: demotions, repacks and a
                                             forced sweep run, no write refused, every write within the bound
``tb_r4_5_idle``               11, 12.5      ``IDLE`` and ``TIER_IDLE`` idle before any work; a promotion waiting
                                             for tokens shows the tier unit busy; once both registers read
                                             idle, the memory port stays quiet and the partition's storage
                                             does not change for 40,000 cycles (20,000 after a sweep)
``tb_bg_count``                12.5          the growth of ``CNT_1_BG_LINES`` over the demotions of eight
                                             pages with no host traffic, against the model's charge for the
                                             lines seen on the memory port (section 3.7)
``tb_tier_force_promote``      12.1, 12.3    hot compressed pages read without pause while first writes park
                                             for a frame, aimed at the cover point ``c_force_and_promote``;
                                             every write within the bound and OKAY
``tb_tier_reset``              3             a reset in the first cycle in which a destination write of the
                                             tier engine and a stack write are both unanswered while the
                                             sweep of partition 1 runs; a host read and a register read
                                             presented in the first cycle after it; the reset values of
                                             ``IDLE``, ``TIER_IDLE``, the counters and the region table; the
                                             restart of section 3 of the interface specification, traffic
                                             and the final walk
``tb_mshr_rewrite``            6.4, 11.6     compress in place over 2,048 zeroed pages, partitions 0 and 1 with
                                             up to 64 lines open on IDs 0 to 63, nine in ten requests of one
                                             line, ``PART_MSHR`` of one of them set to 1 to 4 after every two
                                             requests, reads answered after 60 to 200 cycles and writes after
                                             20 to 100: every read against the scoreboard, every response OKAY
                                             and within the bound, ``CNT_p_RD_LINES`` and ``CNT_p_WR_LINES``
                                             equal to the lines taken, ``ERR_STATUS`` clear and the final walk;
                                             the MSHRs held are left to ``svr_mdc_cache_chk``
``tb_capfail_random``          6.4, 9,       partition 0 writes 48 tiered pages against a frame quota of 32 and
                               11.4, 12.4,   a chunk pool of 192 chunks, class-3 lines of which three in ten
                               12.6, 12.7    grow, while one access to the shared frame stack or to a half of
                                             the shared chunk stack is answered SLVERR (chosen by the seed):
                                             every read against the model, every burst within the bound, at
                                             least one write to a page with storage refused after a repack
                                             aborted for capacity, ``ERR_STATUS`` codes 10 and 13 as seen,
                                             ``ERR_COUNT`` one per refused line plus one for the stack,
                                             ``ERR_LOG`` and ``ERR_ADDR`` of the first, lost entries on the
                                             failed stack alone, rest held for 4,000 cycles, and the final walk
=============================  ============  ==================================================================

``tb_gap_watermarks`` checks the watermark rule of section 12.6 of the
interface specification with pages that can all be demoted and no other
frees. The sweep must leave six frames alone, start at the seventh, end
with exactly ``PART_FRAME_LOW`` frames in use and its ``TIER_IDLE`` bit
set, and then leave the frames unchanged for 40,000 cycles.

3.6 Seeds
---------

Two seeds vary a run. ``+seed`` sets the data and address streams of the
testbench, and ``+verilator+seed`` the random initial state of the design
(every run passes ``+verilator+rand+reset+2``). The simulator's seed is 1
when none is given. The following table lists the seeded runs in CI.

===================================================  ====================  ==========================
Tests                                                Seeds                 Run as
===================================================  ====================  ==========================
``tb_random``, ``tb_bursts``, ``tb_partial``,        ``+verilator+seed``   ``<test>_vs2``,
``tb_reset``, ``tb_tier_random``,                    1, 2 and 3            ``<test>_vs3``
``tb_tier_promote_demote``, ``tb_tier_move_writes``
``tb_tier_random``, ``tb_gap_tier_mix``              ``+seed`` default,    ``<test>_s2`` to ``_s4``
                                                     2, 3 and 4
``tb_tier_random_slow``                              ``+seed`` 1 to 4      ``<test>_s1`` to ``_s4``
``tb_mix_random_slow``                               ``+seed`` 1 to 3      ``<test>_s1`` to ``_s3``
``tb_mshr_rewrite``                                  ``+seed`` 1 to 4      ``<test>_s1`` to ``_s4``
``tb_capfail_random``                                ``+seed`` 1 to 8      ``<test>_s1`` to ``_s8``
===================================================  ====================  ==========================

Directed tests that generate data draw it from ``+seed``. Three tests keep
fixed streams whatever ``+seed`` says, so that their figures compare across
runs: ``tb_throughput``, ``tb_tier_latency`` (its load of partition 2) and
the isolation tests ``tb_qos_isolation`` and ``tb_qos_isolation_bg``.

3.7 Isolation stages and background lines
-----------------------------------------

The isolation tests run a second pair of idle and streaming phases in which
the victims offer exactly their minimum shares, judged against the same
targets. Each phase prints the victims' read latency by stage as
``MEASURE`` lines, with mean, 99th percentile and maximum. The stages are
timed at the ports alone. Dispatch, the descriptor cache, locate and the
scheduler queue all lie between the host AR handshake and the memory AR,
so they form one stage. A read answered without a memory access is counted
but not traced. The following table gives the end of each stage.

======================  ==================================================================
Stage                   Ends at
======================  ==================================================================
admission               the host AR handshake (from the first cycle AR is offered)
dispatch_mdc_queue      the first cycle the memory port offers an AR of the line's DRAM
                        address
memory_port             the memory AR handshake
downstream              the memory R beat of that AR's ID
return                  the host R beat
======================  ==================================================================

The following table gives the victims' 99th-percentile read latency in
cycles by stage, as measured by ``make test-tb_qos_isolation``. The
admission and memory-port stages were 0 in every phase. The rise under
streaming lies in the stage from the host AR to the memory AR.

=====================  ========  =========  ===========  ==============
Stage                  Idle      Streaming  Idle, 100%   Streaming,
                       (108%)    (108%)     offer        100% offer
=====================  ========  =========  ===========  ==============
dispatch_mdc_queue     27        69         25           38
downstream             104       104        104          104
return                 9         9          9            9
total                  139       178        138          147
=====================  ========  =========  ===========  ==============

``tb_bg_count`` derives the charge from the memory port, because partition
1 is the only partition with background work and no host request runs
during its demotions. Every memory-port line of that span is then its
background work: copy reads of the frame and chunk pools, destination
writes (all on engine write IDs), stack and ring lines, and descriptor
fetches and write-backs of the sweep and the engine. The model adds the
descriptor line of each commit (section 12.4 of the interface
specification, step 2), which the cache writes back later, often after the
span. ``CNT_1_BG_LINES`` must grow by exactly the model's charge, and an
idle partition must count none.

3.8 Rest, error log and host-port rules
---------------------------------------

The following table lists the top-level tests of the rest of the
background units, of the error log and of the host-port rules of sections
5 to 7 of the interface specification. A rest test passes when ``IDLE``
reads 0xF and ``TIER_IDLE`` 0xFFFFFFFF within 15,000 cycles of the last
host response, both hold for 5,000 more cycles of polling with no
memory-port request, every page reads back against the scoreboard and the
final walk passes.

=================================  ============  ==================================================================
Test                               Section       Checks
=================================  ============  ==================================================================
``tb_quiesce_incompressible``      11.3, 12.6    six pages of random data above ``PART_FRAME_HIGH`` 4 come to rest
                                                 with six frames
``tb_quiesce_class2``              11.3, 12.6    eight class-2 pages with a chunk quota of 20 rest with six frames;
                                                 a quota raise wakes the sweep, which demotes down to
                                                 ``PART_FRAME_LOW`` and rests again
``tb_quiesce_ring_err``            12.6, 12.7    ring writes answered SLVERR (code 11) leave frames that no ring
                                                 entry names; the block rests and the error is logged
``tb_quiesce_rearm``               12.6          a rewrite in place leaves the sweep at rest, and a watermark write
                                                 and a first write each wake it for one demotion
``tb_quiesce_fetch_fail``          9, 11.3,      a page whose descriptor fetch always fails (code 3) lets the block
                                   12.6          rest within 12,188 cycles of each watermark write, with no memory
                                                 request for 8,000 cycles after; the page is looked up again after
                                                 each change and once the error stops
``tb_sweep_low_above_high``        11.3, 11.6,   five class-2 pages with ``PART_FRAME_HIGH`` 1 and
                                   12.6          ``PART_FRAME_LOW`` 7: the block rests within 3,132 cycles of the
                                                 last B (two laps) and holds rest for 20,000 cycles with no memory
                                                 request; five frames and no chunk stay in use
``tb_sweep_low_above_high_wake``   11.6, 12.6    ten such pages: the sweep rests at exactly ``PART_FRAME_LOW`` 7,
                                                 never below it; ``PART_FRAME_LOW`` 3 wakes it down to three
                                                 frames and it rests; ``PART_FRAME_LOW`` 7 again wakes it with
                                                 nothing to free and it rests at three frames
``tb_erraddr_host_write``          9, 11.4       code 2 at the region-relative line address in bypass, compress in
                                                 place and tiered regions
``tb_erraddr_codes``               9, 11.4,      code, ``ERR_ADDR``, status and interrupt of codes 1, 3, 4, 6, 10
                                   12.7          and 11 in each region mode where they arise
``tb_erraddr_count``               11.4          ``ERR_COUNT`` of one event of codes 1, 2, 3, 5, 6, 7 and 8
``tb_port_admission``              6.3           three more AR (or AW) handshakes past a partition's tracker
                                                 maximum, then the channel is held; the memory port never has more
                                                 than the maximum of its lines open; W only for admitted bursts
``tb_port_ready_reset``            3, 7          memory-port RREADY and BREADY low in reset and in the first cycle
                                                 after it, high from then on, also for a reset in mid-traffic
``tb_port_merge``                  7             a host write merged into a queued write of its line leaves as one
                                                 transfer, full size when either write was
``tb_port_fetch_fail``             9             SLVERR on every request queued on a failed fetch; a request refused
                                                 meanwhile starts a new fetch
``tb_port_split_burst``            4.2           lines of a burst sent before a hold are performed, and its held
                                                 lines and BRESP complete with DECERR
``tb_port_write_drain``            3             cycles from the last BRESP until the last queued write is issued on
                                                 the memory port, against the 1,500-cycle bound of section 3
=================================  ============  ==================================================================

3.9 Failing descriptor fetches
------------------------------

The tests of this section answer every fetch of one or more descriptor
lines with SLVERR from some point on, through the DRAM model, in each path
that fetches a tiered descriptor. A descriptor is pushed out of the cache
by reads of the 16 pages that share its set, or by a flush and a region
commit. Each test checks the host responses against the scoreboard, the
time to rest against a bound derived in the test from sections 6.4, 12.3,
12.5 and 12.6 of the interface specification, and the final walk once the
fetches are mended. The bounds take the look-up time *A* of section 12.6
as 256 cycles and a move as 4,000 cycles, both from the issue and latency
bounds of sections 3, 6.4 and 12.5. A rest is reached when ``IDLE`` reads
0xF and ``TIER_IDLE`` 0xFFFFFFFF, and it must hold for 4,000 cycles of
polling with no memory-port request. Each test prints its figures as
``MEASURE`` lines, and each also checks that a fetch of the failing line
was answered SLVERR, so that the case was reached.

The following table lists the tests.

=================================  ============  ==============================================================
Test                               Section       Checks
=================================  ============  ==============================================================
``tb_fetchfail_demote``            9, 12.4,      the descriptor of the page demoted first fails from its first
                                   12.6          copy read on, under host traffic to the page; the others are
                                                 demoted to ``PART_FRAME_LOW``, the block rests and the page
                                                 reads its data or SLVERR
``tb_fetchfail_mixed``             9, 11.4,      one of eight pages always fails; the sweep reaches
                                   12.6          ``PART_FRAME_LOW`` 2, then rests with that page alone at
                                                 watermarks 0; ``ERR_COUNT`` is one per failed fetch and one
                                                 per SLVERR line; after the mend a watermark write wakes the
                                                 sweep and the page is demoted
``tb_fetchfail_forced``            12.3, 12.6    a parked first write whose forced lap finds only failing
                                                 pages is answered SLVERR (code 13) within two laps and a
                                                 retry interval; after the mend it is answered OKAY and the
                                                 forced lap, which ends once the write has a frame, demotes
                                                 one or two of the four pages (three or four frames left),
                                                 as the control lap of a second partition does; the ring
                                                 still names every page
``tb_fetchfail_repack``            6.4, 12.4     a write parked for a repack is answered at its next retry
                                                 once its descriptor fails, and the repack, held by a slow
                                                 background bucket, ends so the block rests
``tb_fetchfail_promote``           6.4, 11.3,    a promotion held by a slow background bucket while its
                                   12.4, 12.5    descriptor fails; reads of the page complete within the
                                                 completion bound and the block rests; a control promotion of
                                                 another page (start charge 49 lines) takes its frame no
                                                 earlier than the bucket, from level 0, holds 129 lines, and
                                                 within one move after that
``tb_fetchfail_two_part``          12.6          a failing page of partition 1 keeps neither partition 0's
                                                 sweep (*W* = 2) nor ``IDLE`` busy; each partition rests
``tb_fetchfail_intermittent``      9, 12.6       a descriptor line failing on every second fetch under host
                                                 traffic; every response is checked, the block rests and the
                                                 final walk passes once the failing stops
=================================  ============  ==============================================================

4 Cover Points
==============

Cover points are concurrent ``cover property`` statements in the bound
checkers, each disabled in reset. They observe the design and add no logic to
it. ``make coverage`` counts each and lists one never hit as a hole. Each
table names at most two tests that hit the point in the run of section 2.5.

4.1 Page moves
--------------

The following table lists the cover points of the copy engines
(``svr_copy_chk``, both engines) and of the lock slots of the descriptor
cache (``svr_mdc_lock_chk``).

=========================  =============================================  ==========================
Cover point                Case                                           Hit by
=========================  =============================================  ==========================
``c_commit_dirty``         a commit fails on a dirty line                 ``move_dirty_recopy``
``c_commit_dirty_second``  the second commit of one move fails, so host   ``move_hold``,
                           writes to the page wait until the move ends    ``tb_tier_move_hold``
``c_commit_after_recopy``  a commit succeeds after a failed one           ``move_dirty_recopy``
``c_commit_after_hold``    a commit succeeds after two failed ones        ``move_hold``
``c_commit_poisoned``      a commit fails on a page poisoned by a host    ``move_lock_refused``
                           write error
``c_cmd_hold``             a move that holds host writes from its start   ``move_alloc_fail``,
                                                                          ``tb_qos_isolation``
``c_demote_committed``     a demotion commits                             ``move_demote_mixed``
``c_promote_committed``    a promotion commits                            ``move_promote``
``c_repack_committed``     a repack commits                               ``move_repack_slots``
``c_repack_promoted``      a repack becomes a promotion                   ``move_repack_promote``,
                                                                          ``tb_tier_incompressible``
``c_move_busy``            a lock is refused                              ``move_lock_refused``
``c_demote_skipped``       a demotion is skipped, over seven chunks       ``move_skip``
``c_move_no_space``        a destination allocation fails                 ``move_alloc_fail``
``c_move_aborted``         a move aborts (recopy without a slot, error)   ``move_recopy_noslot``
``c_copy_error``           a copy read or destination write fails         ``move_copy_err``,
                                                                          ``tb_tier_copy_slverr``
``c_read_locked``          a host read reaches a page under a move        ``tb_tier_grow_inflight``,
                                                                          ``tb_tier_move_writes``
``c_write_locked``         a host write is placed in a page under a move  ``tb_tier_move_writes``
``c_write_held``           a host write waits on a held page              ``tb_tier_move_hold``
``c_lock_busy``            a lock finds the page locked by the other      ``tb_tier_random``
                           engine
``c_lock_poisoned``        a lock finds the page poisoned                 ``tb_tier_copy_slverr``
``c_age_stale``            a sweep look-up finds a stale entry            ``mdc_tier_age``
``c_age_freed``            a sweep look-up frees an all-zero page         ``mdc_tier_age``,
                                                                          ``tb_tier_frame_reuse``
``c_age_demote``           a sweep look-up picks a page to demote         ``tb_tier_promote_demote``
``c_age_fetch_err``        a sweep look-up finds its descriptor fetch     ``mdc_tier_age_fetch_err``
                           failed
``c_age_keep``             a sweep look-up ages a page and keeps it       ``tb_tier_random``
=========================  =============================================  ==========================

4.2 Descriptor cache, tiering and repack
----------------------------------------

The following table lists the cover points of the descriptor cache
(``svr_mdc_chk``) and the tiering unit (``svr_tier_chk`` and
``svr_tier_sweep_chk``).

==========================  ===========================================  =============================
Cover point                 Case                                         Hit by
==========================  ===========================================  =============================
``c_nack_mshr``             a host operation is refused for an MSHR      ``mdc_nack``
``c_nack_frame``            a first write finds no frame and parks       ``tb_tier_quota_park``
``c_nack_move``             a write waits for the end of a move          ``tb_tier_move_hold``
``c_nack_repack``           a write waits for a repack                   ``tb_tier_slots_repack``
``c_nack_ring``             an append finds its sweep ring busy          ``mdc_tier_place``
``c_space_frame_wait``      a frame-wait write is answered SLVERR (code  ``tb_tier_quota_lap``
                            13)
``c_space_stored``          a write to a page with chunks is answered    ``tb_tier_quota_drop_repack``
                            SLVERR (code 13)
``c_force_sweep``           a partition's sweep is forced                ``tb_tier_quota_park``
``c_lap_failed``            a lap frees no frame (both checkers)         ``tb_tier_quota_lap``
``c_lap_frees_frame``       a frame is freed while the sweep is forced   ``tier_force_lap``
``c_force_released``        a forced sweep ends without a lap failure    ``tier_force_lap``
``c_capacity_failed``       a repack aborts for capacity                 ``tb_tier_quota_drop_repack``
``c_promote_request``       a page reaches the promotion threshold       ``mdc_tier_hot``
``c_repack_request``        a repack is requested                        ``tb_tier_slots_repack``
``c_clear_failed``          a page clear gives up                        ``mdc_clear_pinned``
``c_victim_blocked``        no way of a set can be replaced              ``mdc_clear_traffic``,
                                                                         ``tb_evict``
``c_mshr_all_busy``         every MSHR is in use                         ``mdc_random``
``c_resv_held``             a refused tracker holds the MSHR             ``mdc_nack_order``
                            reservation
``c_resv_moved``            the reserved tracker is refused in another   ``mdc_resv_move``
                            partition
``c_zero_free_now``         an all-zero page's free is taken in the      ``mdc_tier_zero_free``
                            cycle of its answer
``c_zero_free_queued``      an all-zero page's free queues behind        ``mdc_tier_zero_free``
                            another
``c_copy_pin_pending``      a copy read waits for its pinned way to      ``mdc_tier_copy_pend``
                            settle behind a replayed lock
``c_forced_look_up``        a sweep look-up is forced                    ``tier_force_lap``
``c_force_and_promote``     a forced sweep meets a promotion request     ``tier_force_promote``
``c_promote_of_forced``     a promotion of a forced partition is         ``tier_force_promote``
                            dropped
``c_park_after_lapfail``    a write parks while its partition's last     ``tier_lapfail_fresh``
                            lap failed
``c_offer_hidden``          an offer is hidden while another source      ``alloc_random``
                            waits for its stack
``c_demote_start``          the sweep starts a demotion                  ``tier_age_demote``
``c_promote_start``         the tiering unit starts a promotion          ``tier_promo_dup``
``c_move_withheld``         a move is withheld for a region commit       ``tier_engine_random``,
                                                                         ``tb_tier_commit_move``
``c_ring_write``            a ring spill to DRAM                         ``tier_ring_basic``
``c_ring_read``             a ring fill from DRAM                        ``tier_ring_basic``
``c_rest``                  an unforced sweep rests                      ``tier_sweep_rest``,
                                                                         ``tier_sweep_rest_fetch_err``
``c_rest_wake``             a change of the partition ends a rest        ``tier_sweep_rest``,
                                                                         ``tier_sweep_rest_fetch_err``
``c_rest_forced``           a forced lap runs while the sweep rests      ``tier_sweep_rest``,
                                                                         ``tier_sweep_rest_fetch_err``
``c_rest_after_fetch_err``  an unforced lap in which a look-up found     ``tier_sweep_rest_fetch_err``
                            its descriptor fetch failed ends in rest
==========================  ===========================================  =============================

The following table lists the cover points of the repack unit
(``svr_rpk_chk`` and ``svr_rpk_store_chk``).

==========================  ===========================================  =========================
Cover point                 Case                                         Hit by
==========================  ===========================================  =========================
``c_request_dropped_full``  a request for a new page finds the store     ``move_rpk_full``,
                            full and is dropped                          ``move_rpk_full_wake``
``c_request_joined``        a request joins the live entry of its page   ``move_rpk_dup``,
                                                                         ``move_rpk_deep``
``c_request_active``        a request for a page in an engine            ``move_rpk_dup``,
                                                                         ``move_rpk_dup_two``
``c_request_follows_push``  a request for the page pushed in its         ``move_rpk_dup``
                            compare cycle
``c_deep_list``             a partition holds more than four entries     ``move_rpk_deep``,
                                                                         ``move_rpk_full``
``c_dead_skipped``          a dead head leaves its list                  ``move_rpk_discard``
``c_held_discard``          dead entries wait with no move running       ``move_rpk_discard``
``c_pick_dropped``          a picked head dies before its command        ``move_rpk_discard``
``c_waits_for_tokens``      stored repacks wait for tokens with no       ``move_bucket``
                            move running
``c_engines_busy``          both repack engines hold a move              ``move_rpk_two``
``c_two_partitions``        two partitions can be picked at once         ``move_rpk_rr``
==========================  ===========================================  =========================

4.3 Allocator
-------------

The following table lists the cover points of the allocator
(``svr_alloc_chk``, ``svr_alloc_pool_chk``, ``svr_alloc_stack_chk``).

===============================  =============================================  =====================
Cover point                      Case                                           Hit by
===============================  =============================================  =====================
``c_stack_spill``                a stack spills a line of entries to DRAM       ``alloc_spill_fill``
``c_stack_fill``                 a stack fills its top from DRAM                ``alloc_spill_fill``
``c_stack_spill_and_fill``       one stack spills while another fills           ``alloc_random``
``c_stack_stopped``              a stack stops on a downstream error            ``alloc_spill_err``
``c_stack_error``                a stack error is reported (code 10)            ``alloc_fill_err``
``c_frame_wake``                 a new frame wakes parked first writes          ``alloc_random``
``c_frame_wake_two_partitions``  frames wake parked writes of two partitions    ``alloc_random``
                                 in one cycle
``c_list_stopped``               a pool holds a stopped list                    ``alloc_spill_err``
``c_refused``                    an engine allocation is refused                ``alloc_headroom``
``c_at_reservation``             a partition takes an entry at its reservation  ``alloc_random``,
                                                                                ``tb_tier_free_push``
``c_config_hold``                a quota or reservation write stalls the pool   ``alloc_raise``
``c_alloc_both_engines``         both engines request in one cycle              ``alloc_random``
``c_free_all_sources``           every free source offers in one cycle          ``alloc_random``
===============================  =============================================  =====================

4.4 Host port, data path, scheduler, regulator and registers
------------------------------------------------------------

The following table lists the other cover points.

=====================================  ==============================================  =========================
Cover point                            Case                                            Hit by
=====================================  ==============================================  =========================
``c_read_slverr``                      an R beat answers SLVERR                        ``hif_errors``,
                                                                                       ``tb_slverr``
``c_read_decerr``                      an R beat answers DECERR                        ``hif_bursts``,
                                                                                       ``tb_bursts``
``c_write_slverr``                     a B answers SLVERR                              ``hif_errors``,
                                                                                       ``tb_slverr``
``c_write_decerr``                     a B answers DECERR                              ``hif_errors``
``c_merge_read``                       a partial write sends its merge read            ``hif_basic``,
                                                                                       ``tb_partial``
``c_read_trackers_full``               every read tracker is held                      ``hif_backpressure``,
                                                                                       ``tb_qos_change``
``c_write_trackers_full``              every write tracker is held                     ``hif_backpressure``,
                                                                                       ``tb_bursts``
``c_read_behind_write``                a read waits behind a write to its line         ``hif_hazard``
``c_fence``                            a copy engine asks for a read fence             ``hif_fence``,
                                                                                       ``tb_qos_bg``
``c_fence_waits``                      a read fence waits for reads in flight          ``hif_fence``
``c_zero_line``                        a written line compresses to class 0            ``lcmp_directed``
``c_raw_line``                         a written line is incompressible (class 8)      ``lcmp_directed``
``c_held_by_cache``                    the compressor is held by the descriptor cache  ``lcmp_backpressure``
``c_skid_full``                        every slot of the compressor is full            ``lcmp_stall``
``c_skid_drain_refill``                the compressor's skid register is taken and     ``lcmp_stall``
                                       refilled in one cycle
``c_packed_read``                      a packed line is read                           ``ldec_packed``
``c_slot_write``                       a line is written to an inflation slot          ``ldec_copy``,
                                                                                       ``tb_qos_isolation``
``c_slot_read``                        a line is read from an inflation slot           ``ldec_flat``,
                                                                                       ``tb_tier_commit_move``
``c_frame_write``                      a line is written to an uncompressed frame      ``ldec_flat``
``c_copy_read``                        a copy read returns to an engine                ``ldec_copy``
``c_decode_error``                     the decompressor logs an error                  ``ldec_errors``
``c_read_two_beats``                   a packed line is read as two beats of one       ``ldec_packed``
                                       chunk
``c_read_across_chunks``               a packed line is read across a chunk boundary   ``ldec_packed``,
                                                                                       ``tb_tier_inplace_cross``
``c_write_two_beats``                  a packed line is written as two beats of one    ``ldec_packed``
                                       chunk
``c_write_across_chunks``              a packed line is written across a chunk         ``ldec_packed``,
                                       boundary                                        ``tb_tier_inplace_cross``
``c_read_queue_full``                  every read-queue entry is held                  ``msch_backpressure``
``c_write_queue_full``                 every write-queue entry is held                 ``msch_backpressure``
``c_forward``                          a read is answered from a queued write          ``msch_fwd``
``c_narrow_write``                     a 32-byte write on the memory port              ``msch_random``
``c_narrow_read``                      a 32-byte read on the memory port               ``msch_random``
``c_memory_stalls_aw``                 the memory port holds AWREADY low               ``msch_backpressure``
``c_post_wait``                        a write waits for an engine's answers           ``msch_post_hold``
``c_post_full``                        an engine has ``EngPostMax`` writes unanswered  ``msch_post_full``
``c_post_refused``                     a destination write is refused at the limit     ``msch_post_full``
``c_excess_grant``                     a grant at excess priority                      ``qos_borrow``
``c_held_without_tokens``              a hard partition is held without tokens         ``qos_hard_cap``
``c_host_bucket_below_zero``           a grant leaves the host bucket below zero       ``qos_borrow``,
                                                                                       ``tb_qos_change``
``c_bg_debt``                          a background level below zero                   ``qos_bg_charge``
``c_bg_refund``                        a refund on the first charge source             ``qos_bg_charge``
``c_bg_all_sources``                   every background source charges in one cycle    ``qos_bg_charge``
``c_commit_waits``                     a region commit waits on busy units             ``csr``,
                                                                                       ``tb_tier_commit_move``
``c_flush_walk``                       a flush walk starts                             ``csr``
``c_page_clear``                       a page clear is handed to the descriptor cache  ``csr``
``c_free_push``                        a free-range push is handed to the allocator    ``csr``
``c_pool_sync``                        a pool sync completes                           ``csr``
``c_apb_slverr``                       an APB access answers PSLVERR                   ``csr``
=====================================  ==============================================  =========================

5 Continuous Integration
========================

``make ci`` is the test command that ``.ci/run`` calls. The coverage stage
gives the test verdicts, so CI makes no plain test build. Elaboration and
then the proofs run beside the coverage stage, and the mutants run last,
because they select their rows by the verdicts that the coverage stage
records in ``build/logs``. Every stage runs to its end, so one failure does
not hide another, and ``make ci`` fails when any stage fails. Each stage's
log is printed when the stage ends, followed by a table of the stages with
their wall-clock and processor times and by the closing ``N passed, N
failed`` line of the tests. ``JOBS`` sets the cores of every stage.

The following table gives the one run of ``make ci JOBS=3`` on the 8-core
machine, which other builds loaded to an average of 22 to 28 runnable
processes throughout.

==========  ==================  ============  ===========  ======
Stage       Target              Runs beside   Time         Result
==========  ==================  ============  ===========  ======
lint        ``make lint``       \-            0 min 32 s   PASS
coverage    ``make coverage``   elab, formal  56 min 48 s  PASS
elab        ``make elab``       coverage      3 min 2 s    PASS
formal      ``make formal``     coverage      40 min 58 s  PASS
mutants     ``make mutants``    \-            12 min 34 s  PASS
all                                           69 min 54 s  PASS
==========  ==================  ============  ===========  ======

The run used 86 minutes of processor time in all. The top-level testbench's
coverage build took 31 minutes of the coverage stage, and the hazard-order
proof (``prove``) 39 minutes of the formal stage for 552 seconds of
processor time. The stage table of this run gave wall-clock times only. On
the idle machine with ``JOBS=8`` the run is estimated at about 20 minutes,
with the coverage stage on the critical path, and on two cores at about 45
to 60 minutes. Neither was measured.
