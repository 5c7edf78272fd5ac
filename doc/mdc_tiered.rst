6 Descriptor Cache in Tiered Mode
=================================

In a tiered region the modify slot places every host line operation on the
page's current layout, raises the frame, ring, promotion and repack
requests of the page, and runs the operations of the copy engines. Host
and engine operations share the in-order pipeline of section 5, so a host
write and a copy read or commit of its page take effect in hit-stage order.

6.1 Ports
---------

The following table lists the ports added for tiered mode. Valid-only
outputs are always accepted by their units.

==============================  ====  ==============================  ===========================================
Port                            Dir   Type                            Meaning
==============================  ====  ==============================  ===========================================
``eng_mdc_valid_i``             in    ``logic [NumEng-1:0]``          engine operation valid
``eng_mdc_ready_o``             out   ``logic [NumEng-1:0]``          two-entry queue per engine has room
``eng_mdc_op_i``                in    ``svr_eop_t [NumEng-1:0]``      engine operation
``eng_mdc_stage_i``             in    ``svr_desc_t [NumEng-1:0]``     staged descriptor, stable from a commit's
                                                                      handshake until its response
``mdc_eng_rsp_valid_o``         out   ``logic``                       valid only, one per operation except
                                                                      ``LopCopyRd``
``mdc_eng_rsp_o``               out   ``svr_ersp_t``                  status, dirty lines, descriptor
``csr_mdc_pool_i``              in    ``svr_pool_cfg_t``              ``sample`` and ``promote`` are used
``alloc_mdc_frame_valid_i``     in    ``logic [NumPart-1:0]``         growth frame offered to partition *p*
``alloc_mdc_frame_i``           in    ``logic [NumPart-1:0][26:0]``   the offered frame (first chunk pointer)
``mdc_alloc_frame_take_o``      out   ``logic``                       the modify slot took the offer of
                                                                      ``mdc_alloc_frame_part_o`` shown in the
                                                                      cycle before
``mdc_alloc_frame_part_o``      out   ``logic [PartW-1:0]``           partition of the take
``mdc_alloc_free_valid_o``      out   ``logic``                       free of a cleared page's storage or of a
                                                                      frame found all zero by ``LopAge``
``mdc_alloc_free_ready_i``      in    ``logic``
``mdc_alloc_free_o``            out   ``svr_free_t``                  entries, mask and partition charged
``hif_mdc_frame_wait_i``        in    ``logic [NumPart-1:0]``         a frame waiter is on the list *p* draws on
``hif_mdc_frame_head_i``        in    ``logic [NumWrTrk-1:0]``        write tracker *t* is the oldest waiter of
                                                                      its free list
``hif_mdc_frame_member_i``      in    ``logic [NumWrTrk-1:0]``        write tracker *t* is parked for a frame
``hif_mdc_frame_fail_i``        in    ``logic [NumWrTrk-1:0]``        a lap marked on write tracker *t* freed
                                                                      nothing
``hif_mdc_promo_fail_i``        in    ``logic [NumPart-1:0]``         a lap marked on the waiting promotion of
                                                                      *p* freed nothing
``mdc_hif_promo_wait_o``        out   ``logic [NumPart-1:0]``         the last repack of *p* became a promotion
                                                                      and found no frame
``mdc_tier_append_valid_o``     out   ``logic``                       valid only, append the page to its
                                                                      owner's ring, one cycle after the decision
``mdc_tier_append_o``           out   ``svr_pgref_t``
``tier_mdc_append_ok_i``        in    ``logic [NumPart-1:0]``         ring of *p* takes an append decided this
                                                                      cycle
``mdc_tier_promote_valid_o``    out   ``logic``                       valid only, compressed page is hot
``mdc_tier_promote_o``          out   ``svr_pgref_t``                 page and owner
``mdc_tier_force_o``            out   ``logic [NumPart-1:0]``         pulse, a write of *p* got ``NackFrame``,
                                                                      or *p* waits for a repack's frame
``mdc_tier_park_o``             out   ``logic [NumPart-1:0]``         pulse, a write of *p* that was not parked
                                                                      got ``NackFrame``, or a repack of *p*
                                                                      became a promotion that found no frame
``tier_mdc_lapfail_i``          in    ``logic [NumPart-1:0]``         a lap of *p* freed nothing (read by the
                                                                      checker only)
``mdc_rpk_req_valid_o``         out   ``logic``                       valid only, repack request
``mdc_rpk_req_o``               out   ``svr_rpkreq_t``                page, owner and the write's line
``rpk_mdc_capfail_i``           in    ``logic [NumPart-1:0]``         last repack of *p* aborted for capacity,
                                                                      registered on entry with its page
``rpk_mdc_capfail_pg_i``        in    ``svr_pgref_t [NumPart-1:0]``   page of that repack
``csr_mdc_clear_mode_i``        in    ``svr_mode_e``                  mode of the region of a page clear, with
                                                                      ``csr_mdc_clear_valid_i``
``mdc_csr_clear_fail_o``        out   ``logic``                       pulse with ``mdc_csr_clear_done_o``: the
                                                                      clear was not applied
==============================  ====  ==============================  ===========================================

The ring append, the frame take, the engine response, the promotion and
repack requests and the force and parking pulses leave from registers one
cycle after the decision. An append is decided only while
``tier_mdc_append_ok_i`` of its ring is high. A ring whose append still sits
in the output register is treated as full for that cycle, because
``svr_tier`` counts the append only once it is shown, so two appends in a
row never go to the same ring. ``svr_mdc_chk`` asserts both rules, and
``make test-mdc_tier_append_order`` checks that the appends of two rings
whose room changes at random arrive once each and in the order of the
writes that took the frames. ``svr_alloc`` keeps an
offered frame for the take of the next cycle and still shows it in that
cycle, so the modify slot treats the offer of the partition that just took
a frame, and every offer of that frame, as absent for one cycle.
The promotion request is decided with the owner's frame wait
(``hif_mdc_frame_wait_i``) as it stands in the modify slot, so no unit
output depends combinationally on that input. ``mdc_hif_wake_o`` pulses one
cycle after every commit and abort, at every MSHR release, and with the
NACK of a reserved tracker when an MSHR is free (section 5.3).

6.2 Placement
-------------

*L* is the class of the line in the descriptor and *c* the natural class of
a written line. *n* is the number of non-null chunk pointers and *S* the sum
of the 64 classes. Slot *k* is usable when 512·*n* − 64·(*k* + 1) ≥ 8·*S*.
The following table gives the decision for each page and operation. A copy
read is placed as a read and is not counted for hotness. A copy read of a
poisoned page is placed as if the page were not poisoned, because the commit
of its move fails on the poison bit and a refused read would be logged as a
copy error.

=======================  ==================  =================================================================
Page                     Operation           Decision
=======================  ==================  =================================================================
poisoned                 read, merge, write  ``PlaceNone``, SLVERR, ``ErrPoison``, no change
uncompressed             read, merge, copy   ``PlaceFrame`` at class 8; ``PlaceNone`` at *L* = 0
uncompressed             write               ``PlaceFrame`` at class 8 (``PlaceNone`` at *c* = 0), *L* := *c*
compressed, *n* = 0      read, merge, copy   ``PlaceNone``, zero line
compressed, *n* = 0      write, *c* = 0      ``PlaceNone``, no change
compressed, *n* = 0      write, *c* ≠ 0      frame offered to the writer *p*, not claimed (section 6.8), and
                                             ring of *p* has room: the frame is taken, the page becomes
                                             uncompressed with owner *p*, ``chunk[0]`` = frame, every other
                                             class 0, ring bit set, append raised, ``PlaceFrame``. Else
                                             write parked for a frame and ``hif_mdc_frame_fail_i``:
                                             SLVERR, ``ErrSpace``. Else NACK ``NackFrame``, with
                                             ``mdc_tier_force_o[p]`` when no frame is offered and
                                             ``mdc_tier_park_o[p]`` when the write was not parked, or
                                             ``NackRing`` when only the ring refused
compressed               read, merge, copy   own slot: ``PlaceSlot`` at class 8. Else ``PlacePacked`` at *L*,
                                             ``PlaceNone`` at *L* = 0
compressed               write, *c* ≤ *L*    ``PlacePacked`` at *L* (``PlaceNone`` at *L* = 0), own slot freed
compressed               write, *c* > *L*    own slot, else the lowest free usable slot: ``PlaceSlot`` at
                                             class 8. Else: page locked, NACK ``NackMove``; owner's
                                             ``rpk_mdc_capfail_i`` with this page in
                                             ``rpk_mdc_capfail_pg_i``, or owner's frame wait and
                                             ``hif_mdc_promo_fail_i``, SLVERR ``ErrSpace``; otherwise NACK
                                             ``NackRepack`` and a repack request (page, owner, line), and
                                             ``mdc_tier_force_o`` of the owner while its frame wait is set
=======================  ==================  =================================================================

A page locked by an engine is placed the same way, except that a write to a
held page and a first write of a page with no storage are NACKed with
``NackMove``, and a write that would need a repack is NACKed with
``NackMove`` and raises no request. Every write placed on a locked page,
including one that changes only the descriptor, sets the engine's dirty
bit of its line.

Hotness is counted for host reads, merges and writes of uncompressed pages
and of compressed pages with storage that are not refused. A free-running
15-bit counter in the hit stage steps once for every tiered host operation
that reaches the descriptor, and the operation is counted when its low
``sample`` bits are zero. A counted access increments the saturating 4-bit
hotness in the same update. A counted access of a compressed, unlocked page
whose new hotness is at least ``promote`` (``promote`` ≠ 0) raises a
promotion request, so a page whose promotion failed asks again on a later
counted access. The request is dropped while the owner has first writes
parked for a frame (``hif_mdc_frame_wait_i``), so that the frames the
forced sweep frees reach those writes instead of promotions. Pages with no
storage are not counted and stay all zero.

6.3 Packed end
--------------

The class sum *S* and the chunk count *n* of every cached descriptor are
kept beside it in a 14-bit layout word, so that the usable-slot rule needs
no 64-input sum in the modify slot. The word is held in each update-buffer
entry, in a 256 x 14 RAM beside each descriptor bank, in each write-back
entry and in each MSHR. The following table gives where it is produced.

=========================  ===========================================================
Descriptor written by      Layout word
=========================  ===========================================================
fill                       summed in two registered stages after the data returns
write-back entry install   copied from the entry
host write                 *S* − *L* + *c*; a first write sets *S* = *c*, *n* = 1
commit                     summed from ``eng_mdc_stage_i`` two cycles behind it
page clear, ``LopAge``     0, or the kept chunk count of an uncompressed clear
=========================  ===========================================================

6.4 Engine operations
---------------------

Each engine has a two-entry queue. A copy read of the page pinned by the
engine's own lock always hits, so it leaves the queue when issued and the
queue passes one copy read per cycle. Every other operation stays at the
head until the hit stage has passed it, and is issued again when it found
no MSHR, wait-queue entry or way. A lock replayed from a wait queue ahead
of other operations pins a way that is still pending, where a copy read
would need a wait-queue entry. Copy reads then stay at the head like other
operations until the hit stage clears the pending bit of the pinned way. A
miss takes an MSHR, uncharged, and the operation waits in its queue like a
host operation. Engine operations are never NACKed. Issue alternates
between the host stream and the other sources (the ``NumEng`` engines and
the internal operations, in turn), so the host stream keeps one operation per
cycle while no other source has work. An internal operation that is issued
while no engine can be issued leaves the engines' turn where it is, so an
engine that keeps a request ready is passed by at most ``NumEng`` − 1 other
engines (``a_eng_turn``, proved by ``make formal-mdc``).

Each engine has one lock slot with a pin (way, descriptor line and pending
bit), a lock bit, a hold bit, a 64-bit dirty vector, a failed-commit count
and a poisoned-during-move bit. The pin is set when the lock passes the hit
stage, so the way is never chosen as a victim, never invalidated by a walk
and makes a page clear wait from that cycle on. The rest is set in the
modify slot. The following table gives each operation's effect.

=============  ====================================================================  =====================
Operation      Effect in the modify slot                                             Response
=============  ====================================================================  =====================
``LopLock``    other engine holds the page, or the fill failed: pin released         ``EngBusy``
               poison bit set: pin released                                          ``EngPoison``
               else lock set, dirty vector and count cleared, hold := ``op.hold``    ``EngOk`` + descriptor
``LopCopyRd``  placed as a read (mop with ``trk`` = {eng, slot}, ``prio``            none
               ``PrioBg``), clears dirty bit ``op.line``
``LopCommit``  no lock held by the engine on the page                                ``EngBusy``
               poison bit or poisoned-during-move bit set                            ``EngPoison``
               any dirty bit set: count increments, hold set at the second failure   ``EngDirty`` + vector
               staged page uncompressed with ring bit clear and its owner's ring     ``EngBusy``
               full
               else the staged descriptor is written (ring bit set and an append     ``EngOk``
               raised for an uncompressed page with ring bit clear), lock and pin
               released, wake, commit mop sent to ``svr_ldec``
``LopAbort``   lock and pin released if held, wake; from engine 1 with               ``EngOk``
               ``op.force_age``: frame wait of ``op.part`` set and its sweep forced
``LopAge``     fill failed: nothing changed                                          ``EngFetchErr``
               not ``op.part``'s uncompressed page with ring bit: ring bit cleared   ``EngStale``
               if set and the page is not ``op.part``'s uncompressed page
               locked by either engine                                               ``EngKeep``
               every class 0: frame freed (charged to ``op.part``), descriptor 0     ``EngFreed``
               hotness 0 or ``op.force_age``                                         ``EngDemote``
               else hotness decremented                                              ``EngKeep``
=============  ====================================================================  =====================

The response descriptor is the one the operation found in the modify slot,
and it is not defined after a failed fill. A sweep look-up whose fill failed
is answered ``EngFetchErr`` and leaves the descriptor, the frame and the
ring bit alone. The fill logs ``ErrDescFill`` once, and the sweep appends
the page again without counting it as kept (``mdc_tier_age_fetch_err``). A
host write error that poisons a locked page sets the poisoned-during-move
bit as well as the descriptor's poison bit.

The frame wait of a partition marks that its last repack became a promotion
and found no frame. Every other ``LopAbort`` or ``LopCommit`` of engine 1
for the partition clears it. A write that waits for such a repack keeps the
owner's sweep forced, and it is refused only after a forced lap freed
nothing, as a first write with no frame is.

6.5 Page clear and frees
------------------------

``csr_mdc_clear_mode_i`` gives the region mode with the clear request. In a
compress-in-place region the clear writes the descriptor as zero, as in
section 5.5. In a tiered region the descriptor is fetched first (the clear
is retried until it hits, like a poison), and a clear of a page pinned by a
lock is retried until the commit or abort. A compressed page frees every
non-null chunk pointer, charged to the descriptor's ``part``, and becomes
zero. An uncompressed page keeps frame, owner, tier and ring bit and
zeroes classes, hotness, poison and slots. ``mdc_csr_clear_done_o`` pulses
when the free has been accepted by ``svr_alloc``, or one cycle after the
modify slot when nothing is freed.

Frees wait in a four-entry queue. A clear or a sweep look-up is issued only
while the queue and the operations between issue and the modify slot that
may free leave room for one more, so the queue never overflows.

6.6 Bounded retries
-------------------

The following table gives the outcome of each internal operation that
cannot complete. Each ends within a bounded number of its own retries.

=================================  ================================================================
Case                               Outcome
=================================  ================================================================
poison, descriptor fetch fails     dropped after 15 failed fetches; ``ErrHostWr`` logged with the
                                   line's region-relative address, each failed fetch logs
                                   ``ErrDescFill``, and the next queued poison is handled
poison, every way of the set       dropped at once, ``ErrHostWr`` logged
pinned for a write-back error
page clear, fetch fails            fails after 15 failed fetches: ``mdc_csr_clear_done_o`` and
                                   ``mdc_csr_clear_fail_o`` pulse together, and ``svr_csr`` logs
                                   the command error
page clear, every way of the set   fails at once, as above
pinned for a write-back error
write-back errors                  offered to the hit stage round robin from the entry after the
                                   last one offered, so an entry whose set is fully pinned does
                                   not hold back the others
=================================  ================================================================

A host write error is queued with the partition and region of its write
context and logged with them, whether its poison is applied or dropped.

6.7 Update rate
---------------

The update buffer has 16 entries. Issue holds an operation back only when
the entries that are reusable now (clean and not held by an operation that
skipped its bank read) do not cover every operation in S1 and S2, every
write behind S2 that does not hold its own entry, and the operation being
issued. A write that merges into its descriptor's entry therefore costs no
new entry. The following table gives the rates measured by
``mdc_update_rate`` with ``svr_ldec`` always ready.

======================================  ======================  =========
Write stream                            Operations per cycle    Asserted
======================================  ======================  =========
2,000 writes to one page                1.000                   ≥ 0.99
2,000 writes over 8 pages               1.000                   ≥ 0.99
2,000 writes over 512 random pages      1.000                   ≥ 0.99
2,000 writes over 32 pages of one bank  0.702                   ≥ 0.69
2,000 reads over 64 cached pages        1.000                   \-
======================================  ======================  =========

The 512 random pages fill sets 64 to 127, so they lie in every way and
every bank. A write to a descriptor that is not in the buffer reads its
bank and later drains to it. When every such write falls in one bank, the one-port bank
must serve a read and a write per write, so the stream cannot pass 0.5 per
cycle once the buffer has filled, and the 32-page figure holds only because
half of the pages stay in the 16 entries.

6.8 Frame order
---------------

Frame waiters are served oldest first per free list. The waiters are the
first writes that found no frame and the promotions that parked writes
wait on. ``svr_hif`` keeps the order and ``svr_mdc`` enforces it in the
modify slot.

``svr_hif_frame_wait`` holds the order of 80 waiters: the 64 write
trackers and one promotion per partition. A tracker enters at its first
``NackFrame`` and stays through later NACKs for a frame, an MSHR or the
ring. It leaves when its write completes, or at a ``NackMove`` or
``NackRepack``, which show that the page has storage now. The promotion
of partition *p* is a member while ``mdc_hif_promo_wait_o[p]`` is set,
that is while the last repack of *p* became a promotion and found no
frame. Two triangular 80 x 80 matrices record, for each pair of members,
which entered first and whether they belong to one partition. Of two
waiters that enter in one cycle, the one with the higher index counts as
older.

A partition draws on its own list, or on the shared list while
``alloc_hif_frame_shared_i[p]`` is set. Two members are on one list when
they belong to one partition or both partitions draw on the shared list.
A member with no older member on its list is the head of that list.
Members, heads and the wait bits are registered from the next state, so
they show a write two cycles after the modify slot refused it.
``hif_mdc_frame_wait_o[p]`` is set while any member is on the list that
*p* draws on. ``hif_alloc_eng_hold_o`` refuses a frame to the tier engine
for every such partition, and to the repack engine unless the promotion
of that partition heads its list.

A parked member is woken only as the head of its list, or once its lap has
failed. ``alloc_hif_wake_i[p]`` pulses when the frame offer of *p* rises.
That pulse, a member that becomes the head and a member whose lap fails
each set a pending bit of the member that wakes it as soon as it is
parked, so a wake that comes while the write is in flight is not lost.
The head also wakes on ``mdc_hif_wake_i``. Every member keeps its
1,024-cycle timer, so the writes behind the head are retried and refused
again.

Each member is marked by the first ``tier_hif_lap_start_i`` pulse of its
partition after it entered. When a marked lap ends with
``tier_hif_lap_fail_i``, the member fails: ``hif_mdc_frame_fail_o`` shows
the write, which is answered SLVERR ``ErrSpace`` at its next placement. A
lap that freed a frame leaves the mark, and the next lap carries it. The
failure of a promotion (``hif_mdc_promo_fail_o[p]``) refuses the writes
waiting on its repack. It lasts until a frame is offered to *p* or a new
lap starts, because that repack is not retried while its writes are
refused.

In the modify slot the offer of *p* is claimed when ``hif_mdc_frame_wait_i``
is set for *p* and the write being placed is not the head. The NACK
register is included, because a write refused one cycle earlier is not yet
shown by ``svr_hif``, and since its list is not known there, such a NACK
claims the offers of every partition for that cycle. A claimed offer is
not taken, and the write is NACKed with ``NackFrame``, so it parks behind
the others.

A write counts as parked when ``hif_mdc_frame_member_i`` shows its tracker.
A write that is not parked yet is never refused for space. It parks, and
forces the sweep when no frame is offered.

The following table gives the events of one freed frame.

=====  ==================================================================
Cycle  Event
=====  ==================================================================
0      the frame offer of *p* rises in ``svr_alloc``
1      ``alloc_hif_wake_i[p]`` pulses
2      the pending bit of the head is set and wakes it once parked
3      the head leaves the park and enters the ready list once its
       hazards are clear
\-     the head is dispatched, takes the frame in the modify slot and
       completes; the next member becomes the head, which sets its
       pending bit, so it is retried and takes the next frame when one
       is offered
=====  ==================================================================
