=============
Design Review
=============

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in
it, working concrete cases through it. A second reading of the plan against
the requirements added the R2 rows, and a reading of the tiered-mode part
before its units were built added the R3 rows, and a reading of the
closure changes (posted destination writes, per-line background metering,
repack queues, host-first issue and the frame handoff) added the R4 rows.
The following table keeps
each finding with its fix and the test or run that covers it. Where a
top-level test named here fails, the README's known issues say so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A compressed-tier line laid out raw is rewritten in place with a
       small-integer line, and the reader decodes it as raw. A zero or
       repeated line written into a headed layout has no header.
     - High
     - The stored form follows the layout class, with header codes for the
       zero line and the repeated value (interface 8.5).
     - ``ldec_packed`` (every layout and new class pair); ``refmodel``;
       top level ``tb_tier_inplace_forms``, ``tb_tier_inplace_cross``
   * - DR-2
     - A write to a page under a move waits in locate behind a full queue,
       the move commits, and the late write lands in freed storage.
     - High
     - Dirty bit set in the modify slot; the commit is a descriptor-cache
       operation that fails on a dirty bit; deferred free behind the read
       fence and a write marker.
     - ``make model`` (message model; the copy without the fix must fail);
       ``mdc_tier_engine`` (dirty bits set in the modify slot, failed
       commits), ``ldec_mark`` (marker order), ``move_fence`` (free after
       fence and marker); top level ``tb_tier_cx_late_write``,
       ``tb_tier_late_write``
   * - DR-3
     - A descriptor write-back fails and a later miss refetches the stale
       copy.
     - High
     - Write-back buffer held until OKAY; on error the descriptor returns
       pinned and is never refetched.
     - ``mdc_wb_err``, ``mdc_wb_err_remiss``, ``mdc_wb_order``,
       ``mdc_wb_err_turns``; stacks: ``alloc_spill_err``, ``alloc_fill_err``,
       ``alloc_random_err``; top level ``tb_tier_wb_err`` (write-back),
       ``tb_tier_stack_err`` (spill), ``tb_tier_fill_err`` (fill)
   * - DR-4
     - An incompressible compressed page cannot be repacked, and the sweep
       re-picks it forever.
     - High
     - A compressed layout must fit seven chunks with two slots, otherwise
       repack becomes promotion and demotion is skipped. An unforced sweep
       rests after a lap that freed nothing until the partition's frames,
       watermarks, quotas or reservations change.
     - ``move_skip`` (demotion over seven chunks), ``move_repack_promote``,
       ``tier_age_demote``, ``tier_sweep_rest``, ``mdc_tier_age_fetch_err``
       and ``tier_sweep_rest_fetch_err`` (a failed descriptor fetch lets
       the sweep rest); top level ``tb_tier_incompressible``,
       ``tb_tier_repack_at_quota``, ``tb_quiesce_fetch_fail``;
       ``make formal-tier`` (rest bound at reduced size) and its full-size
       simulation form ``sweep_rest_sva``
   * - DR-5
     - One partition's repack requests fill a shared queue and starve others.
     - High
     - One pending page per partition, round-robin; a move starts only with
       its full cost in tokens; parked trackers wake on commit, abort or
       1,024 cycles.
     - ``move_rpk_slots`` (one slot per partition, round robin, duplicates
       dropped), ``move_bucket`` (start only with the full cost),
       ``qos_bg_settle``, ``hif_timer`` (1,024-cycle and allocator wakes); top
       level ``tb_tier_repack_rr``, ``tb_qos_bg``
   * - DR-6
     - A read waits for a queued partial write that never drains under
       continuous reads.
     - High
     - A read that meets a queued partial write makes it urgent.
     - ``msch_dr6``; top level ``tb_partial_read_stream``
   * - DR-7
     - Writes during a demotion make recopied lines too large for their
       destination.
     - High
     - The move aborts; the next attempt holds the page from the start.
     - ``make model``; ``move_recopy_noslot``, ``move_hold``,
       ``mdc_tier_engine`` (hold after two failed commits); top level
       ``tb_tier_move_writes``, ``tb_tier_move_hold``
   * - DR-8
     - A fresh tiered page with no storage costs a repack every few lines.
     - Medium
     - The first non-zero write takes a frame and makes the page
       uncompressed.
     - ``mdc_tier_place`` (frame taken in the modify slot); top level
       ``tb_tier_first_write``
   * - DR-9
     - Writes to one compress-in-place page update one descriptor at half
       rate on one-port banks.
     - Medium
     - An 8-descriptor update buffer merges updates and drains to idle
       banks.
     - ``mdc_update_rate`` (one page: 1.000 updates per cycle)
   * - DR-10
     - Two-beat compressed lines hold a small assembly buffer too long.
     - Medium
     - Assembly space indexed by read tracker and copy slot.
     - ``ldec_packed`` (two-beat lines), ``ldec_copy`` (copy slots)
   * - DR-11
     - A partition at its tracker quota holds the one AW channel for all.
     - High
     - Per-partition reserved minimum and maximum trackers; the host keeps
       each partition within its maximum.
     - ``hif_trackers``; top level ``tb_throttled_aw``
   * - R2-1
     - A fresh tiered page takes a reused frame, and reads of its unwritten
       lines return the previous owner's data.
     - High
     - Class 0 in the uncompressed tier is a zero line, read without a
       data access (interface 12.1).
     - ``mdc_tier_place``; top level ``tb_tier_frame_reuse``
   * - R2-2
     - A first write finds no free frame and either retries forever or is
       answered SLVERR although a demotion would free a frame.
     - High
     - The write parks and the sweep demotes the partition's compressible
       pages; SLVERR only after a lap frees nothing (interface 12.1).
     - ``make model`` message model; ``tier_force_lap``,
       ``tier_engine_force_lap`` (lap rule), ``mdc_tier_place`` (NACK,
       force, SLVERR only under lap failure); top level
       ``tb_tier_quota_park``, ``tb_tier_quota_lap``
   * - R2-3
     - A destination write fails after the last copy, and the commit
       replaces the poisoned descriptor with an unpoisoned one.
     - High
     - The commit also fails on poison; the move aborts and the page stays
       poisoned in its old layout (interface 12.1).
     - ``make model`` message model; ``mdc_tier_commit_poison``,
       ``move_write_err``; top level ``tb_tier_dest_slverr`` (destination
       write), ``tb_tier_copy_slverr`` (copy read)
   * - R2-4
     - One partition's slow writes fill the scheduler's write queue and
       stall every partition's reads at its input.
     - High
     - A host write is dispatched only with a write-queue credit of its
       partition, counted until the entry is freed (interface 12.3).
     - ``msch_credit``, ``msch_reserve``; ``tb_wq_share``
   * - R2-5
     - The per-partition sweep has to read every descriptor of the region to
       find a partition's pages.
     - Medium
     - A DRAM ring of uncompressed pages per partition (interface 12.2).
     - ``tier_ring_basic``, ``tier_ring_full``, ``tier_ring_wrap``,
       ``tier_sweep_watermark``, ``tier_random``; top level
       ``tb_tier_chunk_halves``, ``tb_tier_random``
   * - R3-1
     - A host write to a page under a move gets SLVERR downstream, which
       poisons the page, and the second commit succeeds with a stale line.
       A page clear before the commit makes the deferred free release the
       old frame twice.
     - Critical
     - A commit fails whenever poison is set; a page clear of a locked page
       waits for the commit or abort (interface 12.4).
     - ``mdc_tier_commit_poison``, ``mdc_tier_clear_locked``; top level
       ``tb_tier_r31``, ``tb_tier_r31_clear``, ``tb_tier_r31_midclear``
   * - R3-2
     - A reservation is raised while another partition drains the shared
       list, which lends the reserved frames away.
     - High
     - The deficit is owed at once and subtracted from the shared entries;
       a raise above the free shared entries is refused (interface 12.2).
     - ``alloc_raise``, ``csr`` (refusal); top level ``tb_tier_rsv_refuse``
   * - R3-3
     - A ringed page is cleared and rewritten over and over, each time
       appended again, until its ring overflows.
     - High
     - A clear keeps frame, owner and ring bit; the sweep frees all-zero
       pages; a frame quota above the ring size is refused (interface
       12.1, 12.6).
     - ``mdc_tier_place`` (clear of an uncompressed page),
       ``tier_zero_free``, ``csr`` (refusal); top level ``tb_tier_r33``,
       ``tb_tier_r33_sweep``
   * - R3-4
     - A partition at its chunk quota needs seven new chunks to repack a
       seven-chunk page, so the repack aborts and a legal write fails.
     - High
     - A move headroom inside each quota that only repacks use; a write
       parked on a capacity abort follows the frame-wait rule.
     - ``alloc_headroom``, ``mdc_tier_place`` (capacity refusal),
       ``mdc_tier_capfail_page`` (refusal of the aborted page alone); top
       level ``tb_tier_repack_at_quota``, ``tb_tier_r34``,
       ``tb_tier_quota_mid_repack``
   * - R3-5
     - The two beats of a line that crosses chunks land in one bank and
       different rows, adding a precharge and activate to the read.
     - Medium
     - Chunk lists in two halves by a bank bit; chunk k of a page from half
       k mod 2 (interface 12.1), with no fallback to the other half.
     - ``alloc_halves``, ``alloc_half_refuse``; top level
       ``tb_tier_chunk_halves``, ``tb_tier_rsv_quota_change``
   * - R4-1
     - Two recopied lines of one destination beat merge in the write queue
       on the engine's write ID, so one B answers two writes and the move
       never commits. A destination write to a frame handed on by a
       deferred free merges into a queued host write to it.
     - Critical
     - A destination write never merges, and is issued only after the B of
       every older write to its line.
     - ``msch_post_merge``, ``msch_post_hold``, ``msch_post_full`` and the
       assertions ``a_wr_line_in_order`` and ``a_post_not_target``; top
       level ``tb_r4_1_merge``, ``tb_move_posted``; the memory-port
       write-order monitor of every top-level test
   * - R4-2
     - A partition whose reservation equals its quota frees every frame to
       its own list, where no handoff applies, so younger first writes take
       the freed frames and a parked write never completes.
     - High
     - Every list hands a freed frame to its oldest eligible waiter before
       any new allocation.
     - ``hif_frame_shared``, ``hif_frame_own``, ``alloc_handoff``,
       ``tier_promo_waiter``; top level ``tb_r4_2_handoff``
   * - R4-3
     - A region turns from tiered to compress in place while a repack
       request of one of its pages waits for tokens; the move starts after
       the commit and writes a tiered descriptor into the new region.
     - High
     - A region commit discards the region's queued requests, and an
       engine checks at lock that the region is still tiered.
     - ``move_rpk_hold``; top level ``tb_r4_3_region``
   * - R4-4
     - A background bucket of depth 64 never holds a demotion's start
       charge of 128 lines, so no move starts and waiting writes hang.
     - Medium
     - A move starts when the bucket holds its charge or is full.
     - ``qos_bg_debt``; top level ``tb_r4_4_shallow``, ``tb_gap_bg_cost``
   * - R4-5
     - Idle status reads idle while a promotion waits for tokens or a
       deferred free is pending, and the final walk then fails the
       conservation check.
     - Medium
     - Idle also requires empty repack and promotion queues and no
       deferred free pending (``IDLE``, ``TIER_IDLE``).
     - top level ``tb_r4_5_idle``; the quiescence of every tiered test
       before its final walk
