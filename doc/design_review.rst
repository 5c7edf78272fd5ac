=============
Design Review
=============

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in
it, working concrete cases through it. A second reading of the plan against
the requirements added the R2 rows. The following table keeps each finding
with its fix and the test or run that covers it. A row whose test does not
exist yet says so.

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
     - ``ldec_packed`` (every layout and new class pair); ``refmodel``
   * - DR-2
     - A write to a page under a move waits in locate behind a full queue,
       the move commits, and the late write lands in freed storage.
     - High
     - Dirty bit set in the modify slot; the commit is a descriptor-cache
       operation that fails on a dirty bit; deferred free behind the read
       fence and a write marker.
     - ``make model`` (message model; the copy without the fix must fail).
       No RTL test: the page-move units are not built.
   * - DR-3
     - A descriptor write-back fails and a later miss refetches the stale
       copy.
     - High
     - Write-back buffer held until OKAY; on error the descriptor returns
       pinned and is never refetched.
     - ``mdc_wb_err``, ``mdc_wb_err_remiss``, ``mdc_wb_order``
   * - DR-4
     - An incompressible compressed page cannot be repacked, and the sweep
       re-picks it forever.
     - High
     - A compressed layout must fit seven chunks with two slots, otherwise
       repack becomes promotion and demotion is skipped.
     - Not built yet (tiered mode).
   * - DR-5
     - One partition's repack requests fill a shared queue and starve others.
     - High
     - One pending page per partition, round-robin; a move starts only with
       its full cost in tokens; parked trackers wake on commit, abort or
       1,024 cycles.
     - Not built yet (repack and regulator). The 1,024-cycle wake is in
       ``hif_timer``.
   * - DR-6
     - A read waits for a queued partial write that never drains under
       continuous reads.
     - High
     - A read that meets a queued partial write makes it urgent.
     - ``msch_dr6``
   * - DR-7
     - Writes during a demotion make recopied lines too large for their
       destination.
     - High
     - The move aborts; the next attempt holds the page from the start.
     - ``make model``; RTL not built yet.
   * - DR-8
     - A fresh tiered page with no storage costs a repack every few lines.
     - Medium
     - The first non-zero write takes a frame and makes the page
       uncompressed.
     - Not built yet (tiered mode).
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
     - ``ldec_packed`` (two-beat lines); tiered mode is not reachable at
       the top level in this release
   * - DR-11
     - A partition at its tracker quota holds the one AW channel for all.
     - High
     - Per-partition reserved minimum and maximum trackers; the host keeps
       each partition within its maximum.
     - ``hif_trackers``
   * - R2-1
     - A fresh tiered page takes a reused frame, and reads of its unwritten
       lines return the previous owner's data.
     - High
     - Class 0 in the uncompressed tier is a zero line, read without a
       data access (interface 12.1).
     - Not built yet (tiered mode); in the test plan.
   * - R2-2
     - A first write finds no free frame and either retries forever or is
       answered SLVERR although a demotion would free a frame.
     - High
     - The write parks and the sweep demotes the partition's compressible
       pages; SLVERR only after a lap frees nothing (interface 12.1).
     - ``make model`` message model; RTL not built yet.
   * - R2-3
     - A destination write fails after the last copy, and the commit
       replaces the poisoned descriptor with an unpoisoned one.
     - High
     - The commit also fails on poison; the move aborts and the page stays
       poisoned in its old layout (interface 12.1).
     - ``make model`` message model; RTL not built yet.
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
     - Not built yet (tiering).
