=====================================
Svir-IMC Page-Copy Engine and Repack
=====================================

1 Copy Engine
=============

1.1 Operation
-------------

``svr_copy`` moves one page at a time from its locked descriptor to a new
layout. ``svr_tier`` instances it as engine 0 for promotions and demotions,
and ``svr_rpk`` instances it as engine 1 for repacks. A command names the
page, its owner partition, the kind of move and whether the page is locked
with the hold bit set. A repack command also carries the lines whose host
writes wait for it (``wait_lines``), which engine 0 leaves at zero.

A move runs through the following steps.

1. The engine waits until the owner's background bucket allows a move
   (``qos_eng_bg_ok_i``), pulses ``eng_qos_start_valid_o`` and sends
   LopLock. A lock refused with EngBusy or EngPoison ends the command with
   MvBusy.
2. The destination is sized from the locked descriptor and requested from
   ``svr_alloc``, one request per chunk or frame, without waiting for the
   answers in between.
3. Every line is read with LopCopyRd, recompressed by an instance of
   ``svr_lcmp`` and written to the destination.
4. Once every destination write has been answered OKAY, LopCommit carries
   the staged descriptor. A commit refused with EngDirty starts a recopy of
   exactly the returned lines, and the commit is sent again. EngBusy (the
   owner's ring could not take the append) repeats the commit.
5. After EngOk the engine pulses ``eng_hif_fence_req_o``, waits for
   ``hif_eng_fence_done_i`` and for its write marker on ``ldec_eng_mark_*``,
   in either order, then frees the old storage charged to the owner and
   reports the command done.

The done report comes after the deferred free has been accepted by
``svr_alloc``, and the engine takes a new command only after its done
report. A commit therefore never starts while a deferred free of the same
engine is outstanding.

1.2 Structure
-------------

The following table lists the modules of the engine.

=================  ==========================================================
Module             Job
=================  ==========================================================
``svr_copy``       command control, allocation, commit, fence and frees,
                   staged descriptor, error report
``svr_copy_size``  sizing classes, packed size, chunk count and usable slots,
                   four pipeline stages
``svr_copy_path``  datapath between the control and the scheduler lane
``svr_copy_rd``    copy-read issue, 32-entry line buffer that restores issue
                   order, line data in a RAM
``svr_lcmp``       three-stage compressor, shared design with the host path
``svr_copy_pack``  layout class and offset of each line, slot choice, stored
                   form (``svr_ldec_form``), whole-beat assembly
``svr_copy_wr``    four-entry beat queue with two pushes a cycle, scheduler
                   lane, answered-write count and error flag
=================  ==========================================================

The datapath is a stream. Copy reads are issued one per cycle while a
line-buffer entry is free and ``svr_mdc`` takes them. Lines leave the
buffer in issue order into the compressor, one per cycle, so reads,
compression and destination writes overlap.

1.3 Ports
---------

The following table gives the ports of ``svr_copy``. The parameter ``Eng``
selects the engine number, the write source (SrcTier or SrcRpk) and the
number of writes the lane may hold (WrqTierNum or WrqRpkNum).

==========================  ====  ================================  ==========================================
Port                        Dir   Type                              Meaning
==========================  ====  ================================  ==========================================
``cmd_valid_i``             in    ``logic``                         command
``cmd_ready_o``             out   ``logic``                         high when idle, low in reset
``cmd_i``                   in    ``svr_mvcmd_t``
``done_valid_o``            out   ``logic``                         valid only, one per command
``done_o``                  out   ``svr_mvdone_t``                  status, kind moved, page
``eng_mdc_valid_o``         out   ``logic``                         LopLock, LopCopyRd, LopCommit, LopAbort
``eng_mdc_ready_i``         in    ``logic``
``eng_mdc_op_o``            out   ``svr_eop_t``
``eng_mdc_stage_o``         out   ``svr_desc_t``                    staged descriptor, stable during a commit
``mdc_eng_rsp_valid_i``     in    ``logic``                         taken when ``eng`` matches, not LopAge
``mdc_eng_rsp_i``           in    ``svr_ersp_t``
``ldec_eng_rd_valid_i``     in    ``logic``                         copy-read data, taken when ``eng`` matches
``ldec_eng_rd_i``           in    ``svr_crd_t``
``ldec_eng_mark_valid_i``   in    ``logic``                         write marker
``ldec_eng_mark_i``         in    ``logic [EngW-1:0]``
``eng_alloc_req_valid_o``   out   ``logic``                         destination request
``eng_alloc_req_ready_i``   in    ``logic``
``eng_alloc_req_o``         out   ``svr_areq_t``
``alloc_eng_rsp_valid_i``   in    ``logic``                         answers in request order
``alloc_eng_rsp_i``         in    ``svr_arsp_t``
``eng_alloc_free_valid_o``  out   ``logic``                         destination on abort, old storage after
                                                                    the fence and the marker
``eng_alloc_free_ready_i``  in    ``logic``
``eng_alloc_free_o``        out   ``svr_free_t``
``eng_hif_fence_req_o``     out   ``logic``                         pulse after a successful commit
``hif_eng_fence_done_i``    in    ``logic``
``qos_eng_bg_ok_i``         in    ``logic [NumPart-1:0]``
``eng_qos_start_valid_o``   out   ``logic``                         pulse when a move starts
``eng_qos_start_part_o``    out   ``logic [PartW-1:0]``
``eng_msch_valid_o``        out   ``logic``                         destination beat write
``eng_msch_ready_i``        in    ``logic``
``eng_msch_req_o``          out   ``svr_dreq_t``
``eng_msch_wdata_o``        out   ``svr_wdata_t``
``msch_wr_valid_i``         in    ``logic``                         write answers, taken for the own source
``msch_wr_i``               in    ``svr_dwr_t``
``eng_err_valid_o``         out   ``logic``                         ErrCopy, once per move
``eng_err_o``               out   ``svr_err_t``
``eng_busy_region_o``       out   ``logic [NumRegion-1:0]``         region of the command, from accept to done
``csr_eng_region_i``        in    ``svr_region_t [NumRegion-1:0]``  region table
==========================  ====  ================================  ==========================================

1.4 Destination Size
--------------------

Sizes below are in 8-byte words, so a class is a number of words. The
sizing class of a line is its class in the locked descriptor, except that a
repack counts as raw (8) a line held in an inflation slot and a line of
``wait_lines``. A write that waited for the repack therefore fits in place
at the commit and needs none of the new slots, which other writes may take
first. With S the sum of the sizing classes, a compressed destination takes
n = ⌈(S + 16) / 64⌉ chunks, computed as (S + 79) >> 6. Slot k lies at word
64 n − 8 (k + 1) and is usable when S + 8 (k + 1) ≤ 64 n. The following
table gives the destination of each kind of move.

=========  ==================================  ========  ===================================
Move       Destination                         ``grow``  Over seven chunks
=========  ==================================  ========  ===================================
Promotion  one frame                           1         not sized
Demotion   n chunks, chunk k from half k mod 2 1         skipped, MvSkipped, nothing taken
Repack     n chunks, chunk k from half k mod 2 0         one frame (``grow`` 0), a promotion
=========  ==================================  ========  ===================================

A locked page that no longer has the form its command expects is unlocked
at once and reported MvSkipped: a demotion of a compressed page, and a
promotion or repack of an uncompressed page or of a page with no storage.
A region that is not enabled in tiered mode is skipped without a lock.

All requests of a destination are issued back to back. When one is refused,
no further request is issued, the answers still due are collected, the
storage already granted is freed in one free, LopAbort is sent and the
command ends with MvNoSpace. When the refused destination is the frame of a
repack that became a promotion, the LopAbort carries ``force_age`` set, so
that ``svr_mdc`` forces the owner's sweep and the waiting write is served
under the frame-shortage rule.

1.5 Copy and Packing
--------------------

Copy reads use slots 0 to 31 (``CopySlots``) in turn, and the slot of a
read is the entry of the line buffer that receives its data. Data may
return in any slot order, and the head entry leaves only when it is full,
so lines reach the compressor in issue order. The first pass reads lines 0
to 63 in order. A recopy reads the dirty lines in increasing order.

The line data is held in a 32 x 512 RAM (``svr_ram_1r1w``), written by
the return and read at the head. A full head entry is read into an output
register and freed in the same cycle, so the buffer delivers one line per
cycle with one cycle of latency. A slot can be written again only after a
new issue, so a read never meets a write to its own slot. In ``svr_ldec``
the copy reads of both engines take assembly entries 192 to 255, indexed
by engine and slot.

The packer looks up the layout class L of each line and its word offset.
On the first pass the offset is a running sum, and it is also written into a
64-entry offset table for recopies. The stored form at L is made by
``svr_ldec_form``, the module that builds in-place rewrites for host writes,
so both paths produce the same bytes. A line with natural class c is placed
as follows.

=============================  ===================================================
Case                           Writes
=============================  ===================================================
uncompressed destination       raw at frame + 64 i when c ≠ 0, class becomes c
c ≤ L, first pass              stored form merged into the beat being built
c ≤ L, recopy                  one or two beats with strobes on the line's bytes;
                               a destination slot held by the line is released
c > L                          raw line in the line's own destination slot, else
                               in the lowest free usable slot, slot entry set;
                               on the first pass the packed space holds the
                               stored zero line
c > L, no slot                 move aborted, MvAborted
=============================  ===================================================

On the first pass the packer collects the packed stream into whole beats.
A beat is written when a line completes it, with strobes on every byte
written so far. The last partial beat is written after line 63. The
destination beat index is the word offset divided by eight, and beat b is
at chunk b / 8, beat b mod 8 of that chunk.

1.6 Destination Writes
----------------------

Beats wait in a four-entry queue, and the packer advances only when the
queue can take two beats. The lane holds at most WrqTierNum (engine 0) or
WrqRpkNum (engine 1) unanswered writes, five each, which are the write
entries ``svr_msch`` keeps for the lane. A scheduler entry is held until
its write is answered, so at a write latency of W cycles a lane of N
entries writes at most N / W beats a cycle. A request carries tag index
{epoch, beat}, where the epoch bit toggles with every command. Answers of
an earlier aborted move are counted for the lane limit but cannot fail the
current move.

1.7 Aborts
----------

A copy-read error, a destination write answered with an error, a recopied
line with no slot, or a commit refused with EngPoison aborts the move. The
engine stops issuing copy reads, lets the reads in flight return and the
lines already in the pipeline reach the write queue, and waits until the
queue is empty, so every destination write has been accepted by
``svr_msch``. It then frees the destination in one free and sends LopAbort,
both at once. Answers of the destination writes are not awaited. A copy or
write error is reported once per move with ErrCopy. Its address is the
region-relative address of the failing line for a copy read, and of line 0
of the page for a destination write. The engine has no operation to poison
a page, so the page keeps whatever poison state ``svr_mdc`` gave it.

The following table gives the done statuses.

===========  ===============================================================
Status       Meaning
===========  ===============================================================
MvCommitted  new layout committed, old storage freed
MvPromoted   a repack committed as a promotion (``done_o.kind`` is
             MovePromote)
MvBusy       lock refused (other engine, poison)
MvSkipped    demotion over seven chunks, page in an unexpected form, or
             region not tiered; nothing taken
MvNoSpace    destination allocation refused; storage returned, lock released
MvAborted    recopy without a slot, copy or write error, poison; storage
             returned, lock released
===========  ===============================================================

``done_o.kind`` is the kind of destination that was attempted, so a repack
that turned into a promotion reports MovePromote also when it fails.

1.8 Staged Descriptor
---------------------

The staged descriptor has the destination tier, the owner from the locked
descriptor, the layout classes of the destination (for an uncompressed
destination, the natural class of every copied line), the granted chunk
pointers or frame, the destination slots (none for a frame), hotness 0 for
a demotion and the locked hotness otherwise, and ring, poison and the
reserved bit clear.

1.9 Throughput
--------------

A move is bound by whichever of its two loops is slower. Copy reads run
at up to ``CopySlots`` lines per read round trip, and destination writes at
up to WrqTierNum or WrqRpkNum beats per write round trip. Locking, sizing,
allocation, commit, fence and free take about 30 cycles of a move in the
unit testbench. At the 80-cycle latency of the top-level testbench, one
line per cycle would need about 90 copy reads and 90 write entries in
flight per engine.

The following table gives the cycles of single moves in the unit
testbench, with every ready high and the shipped sizes (32 copy reads, five
write entries per lane).

=========================================  ===================  ======  ==========================
Move                                       Latency, read/write  Cycles  Target
=========================================  ===================  ======  ==========================
demotion, 64 lines of class 2              20 / 2               132     ``make test-move_rate``
promotion, 64 lines of class 5             4 / 8                174     ``make test-move_rate``
repack, 64 lines of class 1                80 / 80              322     ``make test-move_rpk_rate``
repack, 64 lines of class 2                80 / 80              460     ``make test-move_rpk_rate``
repack, 64 lines of class 3                80 / 80              543     ``make test-move_rpk_rate``
repack, 64 lines of class 5                80 / 80              866     ``make test-move_rpk_rate``
demotion, 64 lines of class 1              80 / 80              321     ``make test-move_tier_rate``
demotion, 64 lines of class 2              80 / 80              455     ``make test-move_tier_rate``
demotion, 64 lines of class 5              80 / 80              787     ``make test-move_tier_rate``
promotion, 64 lines of class 1             80 / 80              1,185   ``make test-move_tier_rate``
=========================================  ===================  ======  ==========================

A repack of class 1 moves 9 beats and is bound by its two rounds of copy
reads. The repack of a class-5 page writes 41 beats and every promotion
writes 64, so these are bound by the write lane. Each repack also counts
its waiting line raw.

In the top-level testbench the engines report their mean cycles per
command at the end of every test. In ``make test-tb_gap_tier_mix`` the
repack engine spends about 545 cycles a command, 499 of them in its copy
and 16 waiting for the fence, and the tier engine about 460, 414 of them
in its copy.

The following table gives the same moves at 80-cycle latency for other
lane sizes, measured by editing WrqTierNum and WrqRpkNum in ``svr_pkg`` and
running ``make test-move_rpk_rate`` and ``make test-move_tier_rate``. The
cycle bounds of these tests hold for lanes of five entries or more.

=================================  =====  =====  =====  =====
Move                               3      5      8      16
=================================  =====  =====  =====  =====
repack, class 1                    387    322    322    322
repack, class 2                    619    460    375    323
repack, class 3                    862    543    454    325
repack, class 5                    1,275  866    617    386
demotion, class 2                  617    455    317    316
demotion, class 5                  1,275  787    549    382
promotion, class 1                 1,921  1,185  778    459
=================================  =====  =====  =====  =====

2 Repack Unit
=============

2.1 Operation
-------------

``svr_rpk`` holds one pending page per partition, with a 64-bit vector of
waiting lines. A request on ``mdc_rpk_req_*`` carries the page and the line
of the write that needs the repack. It fills the slot of its partition when
that slot is free, and the vector then holds its line alone. A request for
the pending page adds its line to the vector. A request for another page of
a partition whose slot is taken replaces the pending page, with its line
alone, when its page comes sooner after the page last issued for that
partition, in circular order of region and page index. Otherwise it is
dropped, and so is a request for the page under repack, together with its
line. The parked write that raised a dropped or replaced request asks again
when it is retried. The vector goes to the engine as ``wait_lines`` of the
command.

Every parked write is woken by each commit and abort and retries within a
few tens of cycles, so each page with a waiting write presents a request
while its partition's slot waits for the next issue. The page order then
repacks a waiting page before any other page of its partition is repacked
twice. With the slot kept first come, the write that retried first after an
issue took it, and one page could lose at every issue while other pages of
its partition were repacked twice.

A write whose line was sized raw is written in place after the commit,
whatever order the woken writes retry in. A repack sized from the
descriptor alone leaves two free slots, and with more writes waiting on the
page the writes retried first take them. One write could then lose at every
repack and stay open past the completion bound.

A round-robin arbiter picks, among partitions with a pending page and
background tokens (``qos_rpk_bg_ok_i``), the next one after the last served,
and issues a MoveRepack command to its engine when the engine is idle. The
slot is freed at issue, and a request that arrives in the cycle of the
issue takes it, unless it is for the page being issued. The descriptor line
of the command is ``desc_base`` × 64 + page index of the request's region.

A pending page whose region is held for a region commit
(``csr_rpk_region_hold_i``) takes no part in the round robin and keeps its
slot until the hold ends, so the commit does not wait for a repack that had
not begun. A repack that is running when the hold begins ends as usual, and
``rpk_csr_busy_o`` keeps the commit waiting until it has.

2.2 Hold and Capacity
---------------------

After a repack ends with MvAborted or MvNoSpace, the unit keeps the page per
partition, and the next command for that page locks with the hold bit.

``rpk_mdc_capfail_o[p]`` is set when a repack of p into a compressed layout
ends with MvNoSpace, or with MvAborted when no copy error was reported and
no commit was refused for poison, that is, a recopied line found no slot.
``rpk_mdc_capfail_pg_o[p]`` is loaded with the page of that repack at the
same time, so the descriptor cache refuses writes to that page alone. One
page is kept per partition, and a later capacity abort of another page of p
replaces it. A repack that became a promotion and found no frame does not
set the bit, because such writes wait for a frame under the sweep's rule.
The bit is cleared by any successful commit of p seen on ``mdc_eng_rsp_*``:
for engine 1 from the running command, for engine 0 from the partition of
the descriptor in the response. A commit of any page of p is taken because
it changes the chunks in use by p, so the refused page is given a new repack
on its next write. A page clear leaves the bit as it is, because a cleared
page holds no chunks and its next write takes a frame without reaching the
repack decision.

2.3 Ports
---------

The following table gives the ports of ``svr_rpk`` that are not the copy
engine's under another prefix (``rpk_mdc_*``, ``rpk_alloc_*``,
``rpk_hif_fence_req_o``, ``rpk_qos_start_*``, ``rpk_msch_*``,
``rpk_csr_err_*`` and ``rpk_csr_busy_o`` are the engine ports of 1.3).

========================  ====  ===================================  =======================================
Port                      Dir   Type                                 Meaning
========================  ====  ===================================  =======================================
``csr_rpk_region_i``      in    ``svr_region_t [NumRegion-1:0]``     region table
``csr_rpk_region_hold_i`` in    ``logic [NumRegion-1:0]``            region under a commit, no new repack
``csr_rpk_part_i``        in    ``svr_part_pool_t [NumPart-1:0]``    not used
``mdc_rpk_req_valid_i``   in    ``logic``                            valid only
``mdc_rpk_req_i``         in    ``svr_rpkreq_t``                     page, owner and line
``rpk_mdc_capfail_o``     out   ``logic [NumPart-1:0]``              level
``rpk_mdc_capfail_pg_o``  out   ``svr_pgref_t [NumPart-1:0]``        page of the last capacity abort of *p*
``qos_rpk_bg_ok_i``       in    ``logic [NumPart-1:0]``              also gates the round robin
========================  ====  ===================================  =======================================

3 Verification
==============

The unit testbench ``dv/move/tb_move.sv`` runs ``svr_copy`` as engine 0,
driven by commands, and ``svr_rpk`` with its engine 1, driven by repack
requests, against behavioural models: the engine-op side of ``svr_mdc``
(descriptor store, one lock per engine with dirty vector, fail count and
hold, copy reads returned with random latency in any order, host writes to
locked pages), a quota-limited allocator, the scheduler lanes with random
answer latency and error injection, the read fence and the write marker.
At every destination write the testbench checks the address against the
storage granted to the engine and every strobed byte against the stored
form of the line from ``svr_dpi_stored_form``, laid out by its own sizing
of the locked descriptor. At every commit it rebuilds the layout with the
reference model's ``svr_dpi_tier_build``, compares the staged descriptor and
each destination byte with it, and decodes every line from the written
bytes. Storage conservation is checked at the end of each test. The
following table lists the tests (make target ``test-<name>``).

=======================  =======================================================
Test                     Checks
=======================  =======================================================
``move_demote_mixed``    demotions of mixed-class pages, all-zero page, exactly
                         seven chunks
``move_promote``         promotions of compressed pages with slot lines, page
                         with no storage skipped
``move_repack_slots``    repacks of pages with one to four slot lines
``move_repack_promote``  repack over seven chunks committed as a promotion
``move_dirty_recopy``    host writes during moves, failed commits, recopy
``move_hold``            two failed commits, then the held page commits
``move_alloc_fail``      chunk, frame and mid-stream refusals, storage
                         returned, retry with hold
``move_recopy_noslot``   more overflowing lines than slots, abort, retry
``move_copy_err``        copy-read error on both engines, ErrCopy entry
``move_write_err``       destination write error, ErrCopy entry
``move_fence``           free after both the slow fence and the slow marker
``move_skip``            demotion over seven chunks skipped with no allocation
``move_bucket``          no lock and no start without tokens, repack round
                         robin skips a partition without tokens
``move_rpk_slots``       duplicate and taken-slot drops, round-robin order,
                         capacity flag set with its page, replaced by a
                         later page, cleared by a commit, hold on retry
``move_rpk_hold``        page of a held region kept pending and issued after
                         the hold, a repack running at the hold committed
``move_rpk_wait``        lines of requests for the pending page collected and
                         sized raw, requests for another page and for the
                         running page dropped with their lines
``move_rpk_order``       pages of one partition served in circular page
                         order after the last issued page, a sooner page
                         replacing the pending one
``move_rpk_issue_slot``  request in the issue cycle takes the freed slot, one
                         for the issued page dropped with its line
``move_random``          both engines, random pages, writes and latencies
``move_rate``            cycle bounds of 1.9 at short latencies, the write
                         lane filled
``move_rpk_rate``        repack cycle bounds of 1.9 at 80-cycle latency,
                         every copy slot and the repack lane filled
``move_tier_rate``       demotion and promotion cycle bounds of 1.9 at
                         80-cycle latency, every copy slot and the lane filled
``move_lock_refused``    lock refused, poison during a move, commit retried
                         after EngBusy
=======================  =======================================================

4 Limitations
=============

* The capacity flag is cleared by a commit of engine 0 only when
  ``svr_mdc`` returns the descriptor (old or new) in the commit response.
* The engine cannot poison a page after a copy-read error. The page stays
  as ``svr_mdc`` has it.
* Copy reads of both engines use the read entries of the host lane in
  ``svr_msch``, up to 64 of its 104. Once started, a move is not paced by
  its owner's background bucket, so a move of a partition without a
  background bucket runs at the full engine rate and takes bandwidth from
  the other partitions (``make test-tb_qos_isolation``).
* A command waits in the engine while the owner has no background tokens.
  ``svr_rpk`` only issues commands for partitions that have tokens, and an
  owner that issues a command without tokens holds its engine until they
  come.
