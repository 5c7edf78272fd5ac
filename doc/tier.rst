=================
Svir-IMC Tiering
=================

1 Design
========

``svr_tier`` demotes cold uncompressed pages and promotes hot compressed
ones. It holds one sweep ring per partition, a clock sweep that looks ring
entries up in ``svr_mdc``, a promotion queue and the tier copy engine
(``svr_copy`` with ``Eng = EngTier``). Two valid/ready muxes put the sweep's
look-ups and the engine's operations on the one ``tier_mdc`` port, and the
ring's DRAM traffic and the engine's destination writes on client lane 3 of
``svr_msch``. The unit is split as follows.

======================  ==========================================================
Module                  Contents
======================  ==========================================================
``svr_tier``            top level, engine commands, error merge, region busy
``svr_tier_ring``       ring state of 16 partitions, append register and offer, pop,
                        fill and spill choice, error reports
``svr_tier_ring_buf``   head and tail buffer RAMs, popped entry
``svr_tier_ring_req``   fill and spill request to ``svr_msch``
``svr_tier_sweep``      watermarks, force and laps, rest, look-up, append again,
                        demotion requests
``svr_tier_rearm``      change pulses that wake a resting sweep
``svr_tier_promo``      promotion queue
``svr_tier_arb2``       two-way alternating valid/ready mux
``svr_tier_pkg``        ring entry, sizes, sweep states
======================  ==========================================================

2 Ports
=======

The ports are those of the tiered-mode contract, in the following table.
Every valid and ready output is low in reset.

==================================  ===  ===================================  ===========================================
Port                                Dir  Type                                 Use
==================================  ===  ===================================  ===========================================
``csr_tier_region_i``               in   ``svr_region_t [NumRegion]``         descriptor base, tiered check
``csr_tier_region_hold_i``          in   ``logic [NumRegion]``                region under a commit, see section 8
``csr_tier_pool_i``                 in   ``svr_pool_cfg_t``                   not used (moves size from descriptors)
``csr_tier_part_i``                 in   ``svr_part_pool_t [NumPart]``        ring base and size, watermarks, quotas
``alloc_used_frames_i``             in   ``logic [NumPart][FrameCntW]``       frames charged to each partition
``alloc_tier_held_frames_i``        in   ``logic [NumPart][FrameCntW]``       frames charged less frees taken
``alloc_tier_mdc_freed_i``          in   ``logic [NumPart]``                  pulse, a frame free of svr_mdc taken
``alloc_tier_freed_i``              in   ``logic [NumPart]``                  level, growth frame free for p
``alloc_mdc_frame_valid_i``         in   ``logic [NumPart]``                  growth frame offered to p
``mdc_tier_append_valid_i``         in   ``logic``                            valid only
``mdc_tier_append_i``               in   ``svr_pgref_t``                      page to append to its owner's ring
``tier_mdc_append_ok_o``            out  ``logic [NumPart]``                  ring of p takes an append this cycle
``mdc_tier_promote_valid_i``        in   ``logic``                            valid only
``mdc_tier_promote_i``              in   ``svr_pgref_t``                      promotion candidate
``mdc_tier_force_i``                in   ``logic [NumPart]``                  pulse, write of p NACKed for a frame
``mdc_tier_park_i``                 in   ``logic [NumPart]``                  pulse, a write of p parks for a frame
``hif_tier_frame_wait_i``           in   ``logic [NumPart]``                  level, p's free list has a frame waiter
``tier_mdc_lapfail_o``              out  ``logic [NumPart]``                  level, see section 5
``tier_hif_lap_start_o``            out  ``logic [NumPart]``                  pulse, a lap of p begins, see section 5
``tier_hif_lap_fail_o``             out  ``logic [NumPart]``                  pulse, a lap of p proved a shortage
``tier_mdc_valid_o``                out  ``logic``                            engine op or LopAge
``tier_mdc_ready_i``                in   ``logic``
``tier_mdc_op_o``                   out  ``svr_eop_t``
``tier_mdc_stage_o``                out  ``svr_desc_t``                       engine's staged descriptor
``mdc_eng_rsp_valid_i``             in   ``logic``                            valid only, broadcast
``mdc_eng_rsp_i``                   in   ``svr_ersp_t``                       LopAge answers go to the sweep
``ldec_eng_rd_valid_i``             in   ``logic``                            to the engine
``ldec_eng_rd_i``                   in   ``svr_crd_t``
``ldec_eng_mark_valid_i``           in   ``logic``                            to the engine
``ldec_eng_mark_i``                 in   ``logic [EngW]``
``tier_alloc_req_valid_o``          out  ``logic``                            engine allocation
``tier_alloc_req_ready_i``          in   ``logic``
``tier_alloc_req_o``                out  ``svr_areq_t``
``alloc_tier_rsp_valid_i``          in   ``logic``
``alloc_tier_rsp_i``                in   ``svr_arsp_t``
``tier_alloc_free_valid_o``         out  ``logic``                            engine free
``tier_alloc_free_ready_i``         in   ``logic``
``tier_alloc_free_o``               out  ``svr_free_t``
``tier_hif_fence_req_o``            out  ``logic``                            engine read fence
``hif_tier_fence_done_i``           in   ``logic``
``qos_tier_bg_level_i``             in   ``logic [NumPart][BgLvlW]``          signed background bucket level of p
``qos_tier_bg_full_i``              in   ``logic [NumPart]``                  background bucket of p full
``tier_bg_charge_valid_o``          out  ``logic``                            valid only, engine charge (BgSrcTier)
``tier_bg_charge_o``                out  ``svr_bgchg_t``                      start charge or settlement of a move
``tier_qos_ring_charge_valid_o``    out  ``logic``                            valid only, one ring line (BgSrcRing)
``tier_qos_ring_charge_o``          out  ``svr_bgchg_t``                      ring's partition, one line
``tier_msch_valid_o``               out  ``logic``                            client lane 3
``tier_msch_ready_i``               in   ``logic``
``tier_msch_req_o``                 out  ``svr_dreq_t``                       ``{SrcRing, {spill, p}}`` or ``{SrcTier, beat}``
``tier_msch_wdata_o``               out  ``svr_wdata_t``
``msch_rd_valid_i``                 in   ``logic``                            ring fills
``msch_rd_i``                       in   ``svr_drd_t``
``msch_wr_valid_i``                 in   ``logic``                            ring spills and engine writes
``msch_wr_i``                       in   ``svr_dwr_t``
``tier_csr_err_valid_o``            out  ``logic``                            valid only
``tier_csr_err_o``                  out  ``svr_err_t``                        ErrRing, or the engine's ErrCopy
``tier_csr_busy_o``                 out  ``logic [NumRegion]``                region with a move or a popped entry
``tier_csr_sweep_idle_o``           out  ``logic [NumPart]``                  sweep of p idle, see section 9
``tier_csr_force_idle_o``           out  ``logic [NumPart]``                  no forced lap of p
``tier_csr_eng_idle_o``             out  ``logic``                            engine, command and promotion queue idle
==================================  ===  ===================================  ===========================================

3 Sweep Rings
=============

3.1 Layout and pointers
-----------------------

Ring p is ``ring_size`` 32-bit entries at DRAM byte ``ring_base`` · 4096.
Entry i is at + 4 i and holds the page index in bits 24:0, the region in
bits 28:25 and a valid bit in bit 31. Every position advances by compare and
reset at ``ring_size``, with no modulo. A ring line is the 16 entries of one
64-byte DRAM line, and the last line of a ring whose size is not a multiple
of 16 is short.

Each partition keeps the registers of the following table in flops.

=================  ==========================================================
Register           Meaning
=================  ==========================================================
head position      next entry to pop
tail position      next entry to append
spill position     oldest entry still in the tail buffer
fill position      next entry to read from DRAM
count              entries in the ring
DRAM count         entries between fill and spill position
head count         entries arrived in the head buffer and not popped
tail read, write   indices of the tail buffer, and its count
=================  ==========================================================

The count equals head count plus DRAM count plus tail count, plus the
entries of a fill in flight. A checker asserts this and that the count never
passes ``ring_size``.

3.2 On-chip ends
----------------

The tail buffer holds RingTopLines (2) lines, 32 entries, as a circular
buffer. The head buffer holds two line slots, each filled from one DRAM line.
Both are 16 banks of ``svr_ram_1r1w`` (32 words of 32 bits, one word per
partition and line), so an append or a pop touches one bank and a fill or a
spill moves a whole line in one access. The tail buffer is circular rather
than line aligned because a ring of 17 to 32 entries spans three line
segments, which two line slots cannot hold without a spill.

An append from ``svr_mdc`` leaves a register of ``svr_mdc`` one cycle
after its decision, is registered again at the ring's input and is written
to the tail buffer in the cycle after that. ``tier_mdc_append_ok_o[p]``
depends on flops only. It is high when the ring and the tail buffer of p
have a free place, or two free places in a cycle in which an entry is
written to ring p. ``svr_mdc`` never appends to one ring in two cycles in a
row, so an append decided while the offer is high always finds its place.
The sweep appends again only in a cycle in which neither the input register
nor an arriving append of ``svr_mdc`` is valid, and it may take the last
free place, which the offer of that cycle then withholds. One append
therefore happens per cycle. A checker asserts that the entry written in a
cycle and the offer never claim more places than the ring and the tail
buffer have free, and that an arriving append still has its place. An entry that the sweep appends
again to a ring whose count has reached ``ring_size`` is dropped. Ring bits
keep the count within the frames held, so this happens only when a page
gained a second entry, and waiting for room would stop the sweep of every
partition.

A pop takes the head buffer while it holds entries. When head buffer and
DRAM are both empty and no fill is in flight, the whole ring is in the tail
buffer and the pop takes it from there, with no DRAM access.

3.3 Fill and spill
------------------

A spill writes the tail entries from the spill position to the end of their
DRAM line, with strobes on those entries only. It is issued once all of
these entries are in the tail buffer. While the ring is popped from the tail
(head and DRAM empty), it is issued only when the tail buffer is full, so a
ring of up to 31 entries stays on chip. A fill reads the line at the fill
position into the next free head slot when the DRAM count is non-zero. After
the first spill the spill position is line aligned, so a fill always reads
to the end of a line. Each partition has at most one fill and one spill in
flight, and a fill of the line that a spill in flight is writing waits for
that spill's answer. Spills and fills of all partitions are picked round
robin (``svr_rr_arb``), the two kinds alternate, and one request is prepared
at a time. The request carries priority ``PrioBg`` and the partition, and its
context carries the line, the first and last entry, the head slot and a
bad-line flag, so the answer needs no per-request state. A fill answer is
registered before the ring takes it and writes its head slot in the next
cycle, because a unit input straight into a RAM pin cannot meet hold
against the later clock of the macros. Each request is charged as one
background line to its ring's partition on ``tier_qos_ring_charge_o``
(source BgSrcRing), in the cycle in which it is first shown on the lane.

3.4 Errors
----------

A fill answered with an error marks its head slot bad. A pop from a bad slot
returns an invalid entry, which the sweep drops. A spill answered with an
error records the position of the lost line, and the later fill of that
line is marked bad in the same way, so entries of the lost line are not
taken from whatever DRAM holds. Both log ErrRing with the DRAM byte address
of the line and the partition. One failed spill per partition is remembered.
A second failed spill of the same partition before the first line is read
back is logged, but its entries come back as the DRAM content.

4 Sweep
=======

4.1 Watermarks
--------------

The sweep of p is wanted once ``alloc_used_frames_i[p]`` is above
``frame_high``, until it is at or below ``frame_low``, unless it rests
(section 4.2), or while p is forced (section 5). A partition at or below
``frame_low`` is never wanted unforced, also when ``frame_low`` is above
``frame_high``, which the registers allow. The clear at or below
``frame_low`` takes priority over the set above ``frame_high``, so frames
in use between the two leave the sweep idle, and frames above both are
freed down to ``frame_low``. An unforced partition is popped only within a
lap and only while it has room, that is while its held frames less its
pending frees are above ``frame_low``.
The held count of svr_alloc leaves out a frame from the second cycle after
its free was taken, and the sweep counts the pending frees that the held
count does not show yet, as listed in the following table.

===================================  ===========================================================
Pending free                         Counted
===================================  ===========================================================
demotion of p in hand                from the cycle its answer becomes the demotion, through the
                                     cycle after the engine hands its old frame to svr_alloc
all-zero page of p (EngFreed)        from its answer to the ``alloc_tier_mdc_freed_i[p]`` pulse
===================================  ===========================================================

A look-up answered EngDemote while p has no room is appended again. Room is
registered, so it lags the counts by one cycle, which is why a demotion is
counted from the cycle of its answer. svr_mdc pushes the free of an
all-zero page in the cycle it answers and its free queue has no bypass, so
the pulse never comes before the answer. A page clear keeps the frame of
an uncompressed page, which the sweep frees only when it pops the page with
room, so clears during the last demotion leave p at ``frame_low``.

A round-robin choice is made among partitions that are wanted,
have an entry to pop, have background tokens and are not holding at the end
of a lap. The choice is registered, and the pop in the next cycle
takes it only if that partition is still eligible, so the pop and the ring
counts that it updates start from flops.

A partition has background tokens when ``qos_tier_bg_level_i[p]`` is at
least MoveLinesMax (129 lines, the largest start charge of a move) or
``qos_tier_bg_full_i[p]`` is set, so a bucket shallower than one move still
admits work once it is full. The comparison is registered at the unit's
input, and the command register and the engine see the same flop.

4.2 Look-up
-----------

``svr_mdc`` answers LopAge with no tag and may answer out of order after a
miss, so exactly one look-up is in flight. Its steps are pop, region check
and descriptor line (``desc_base`` · 64 + page), LopAge on ``tier_mdc``
(``force_age`` while p is forced), answer and action. An invalid entry, or an
entry of a region that is no longer enabled and tiered, is dropped without a
look-up. An entry of a held region (section 8) is appended again without a
look-up. The actions on the answer are given in the following table.

=============  ==============================================================
Answer         Action
=============  ==============================================================
EngFreed       dropped, counts as a frame freed for the lap
EngStale       dropped
EngKeep        appended again, counts as a kept page for the lap
EngFetchErr    appended again (the descriptor fetch failed and nothing
               changed), counts as neither freed nor kept
EngDemote      held as the one demotion of the sweep until the engine is free
other          appended again
=============  ==============================================================

The sweep holds one demotion at a time and keeps popping while the engine
moves it. A demotion whose partition has no background tokens waits for
them in the demotion register and is offered to the command register once
they are back. It keeps its place in the lap while it waits, and the
partition is not popped meanwhile, because it has no tokens either. A
demotion is never skipped for want of tokens alone. It goes back to the
ring before the engine has taken it in two cases only: its region is held
(section 8), or a look-up of any partition has been answered EngDemote
while the demotion still waits. In the second case the waiting demotion
leaves the register in the next cycle and the new one takes it. This
exception keeps the completion bound, because a forced lap of another
partition would otherwise stand behind an empty bucket that it cannot
refill. The lap of the partition whose demotion went back proves no
shortage (section 5), so no write is refused for it.

The engine results of a demotion are given in the following table.

===========================  ===================================================================
Result                       Action
===========================  ===================================================================
MvCommitted                  dropped, counts as a frame freed for the lap
MvBusy with ``done_short``   the engine found the bucket short of the move's start charge after
                             the lock, and the demotion waits for tokens in its register again
other                        appended again behind every entry of the current lap, so the page
                             is tried again in the next lap
===========================  ===================================================================

An unforced sweep also runs in laps, so that a page that is skipped or
aborted in every lap is not tried for ever. Such a lap begins in the cycle
after p is wanted with no lap open, takes its count as a forced lap does
and shares its counter, and ends under the same condition. A forced lap
closes it. A lap that ends having freed no frame, answered no look-up
EngKeep, passed no entry of a held region, given back no demotion for a
hold and seen no wake pulse puts the sweep of p to rest. Otherwise the next
lap begins in the following cycle. A resting sweep is not wanted, so p is
not popped and ``tier_csr_sweep_idle_o[p]`` rises once its work in the
sweep has ended. A forced lap runs as usual while p rests.

``svr_tier_rearm`` pulses ``rearm[p]`` one cycle after a change of
``alloc_used_frames_i[p]``, of one of the six fields ``frame_quota``,
``frame_rsv``, ``chunk_quota``, ``chunk_rsv``, ``frame_high`` and
``frame_low`` of p, or after an append of p from ``svr_mdc``. The pulse
ends the rest, and it marks an open lap so that another follows. The
append is watched besides the frame count because the entry reaches the
ring some cycles after its frame was taken, and a lap that took its count
in between would miss it.

A demotion that gave way to another demotion for want of tokens does not
keep the sweep awake, because two partitions short of tokens could
otherwise hand their demotions to each other without end. Nor does a
look-up answered EngFetchErr, because a descriptor line that always fails
would otherwise keep the sweep of p awake, with a fill error logged on every
look-up. In both cases the page stays in the ring and is looked up in the
next lap after a wake, and in every forced lap.

5 Forced Sweep and Laps
=======================

A pulse on ``mdc_tier_force_i[p]`` forces the sweep of p. In the next cycle
a lap begins with a count of the ring's entries plus the entries of p still
in the sweep (look-up, append again, demotion), and the lapfail of p is
cleared. Every pop of p decrements the count, and p is not popped beyond
it. The lap ends when the count is zero, or the ring is empty, and no work
of p is in the sweep. A demotion begun in the lap therefore ends, by commit
or abort, before the lap does, unless a growth frame that becomes free for
p ends the lap first (end of this section), and such a demotion still runs
to its end. A demotion that commits, or a look-up
answered EngFreed, counts as a freed frame at once, because the frame's
deferred free is then pending.

``svr_mdc`` pulses ``mdc_tier_park_i[p]`` when a write of p that was not
parked yet is NACKed for a frame (a new parking), and pulses the force
alone when a parked write is refused again at its retry. A new parking
during a lap marks the lap, because that write may be refused only by a lap
that began after it parked. A retry does not mark the lap, otherwise a lap
longer than the 1,024-cycle retry timer would never end a wait with a
refusal. The end of a lap is given in the following table, where the first
row that applies decides.

=====================================================  ========================================  ===============
Lap                                                    End                                       Lap pulse
=====================================================  ========================================  ===============
freed a frame                                          force off, no lapfail                     none
passed over an entry of a held region, or gave back    force stays on, next lap begins, no       none
a demotion for a hold or to another demotion           lapfail
freed nothing and was marked by a new parking          force stays on, next lap begins, no       lap_fail
                                                       lapfail
freed nothing otherwise                                force off, ``tier_mdc_lapfail_o[p]`` set  lap_fail
=====================================================  ========================================  ===============

A lap that skipped pages for a hold or for tokens proves no shortage, so a
write is not refused because its partition's pages were held for a short
region commit or its bucket ran dry. A new parking at the end of a lap is
treated as a mark.

``tier_hif_lap_start_o[p]`` is asserted for one cycle in the cycle after a
lap of p took its count, which is at least one cycle after the force that
started it. ``tier_hif_lap_fail_o[p]`` is asserted for one cycle in the
cycle after a lap ended having freed nothing and proved a shortage, as the
last column of the table gives, and never while a growth frame is free for
p or offered to it. A lap that a freed growth frame ends gives no pulse.
The pulses leave the new-parking mark to ``svr_hif``, which marks each
parked write with the first lap that starts after it parks, so a lap marked
by a parking still pulses lap_fail for the writes that parked before it. A
checker asserts that lap_fail comes only while a lap is open and never in
the cycle of a start.

The bound on the duration of a forced lap is given in the interface
specification, section 12.6. The sweep spends six cycles of its own on each
look-up besides the wait for ``svr_mdc``, and the pop choice is made while
the previous look-up runs.

While lapfail is set, only a new parking forces the sweep again. A retry
that left the modify slot before the refusal reached it is ignored, so that
the parked writes see the refusal at their next retry. A further force while
a lap runs does not restart it.

Lapfail is cleared while a growth frame is free for p
(``alloc_tier_freed_i``) or offered (``alloc_mdc_frame_valid_i``), and the
output is masked by both. The offer alone would not do, because it drops
while the allocator refreshes a top entry or recomputes its counters, and a
write retried in such a cycle would be refused with frames free. While a
growth frame is free for p, a force starts no lap, and a growth frame that
becomes free during the lap ends the lap and the force at once, with no
lapfail.

6 Promotion Queue and Engine Commands
=====================================

The promotion queue holds PromoDepth (4) pages. A page equal to a queued
one, to the command waiting for the engine or to the move the engine is
running is dropped, and so is any page when the queue is full. A region
commit discards the region's requests: while ``csr_tier_region_hold_i[n]``
is set, an arriving page of region n is dropped and every queued page of
region n is marked dead. A dead entry keeps its place until it reaches the
head, which it leaves in one cycle without being offered, so the order of
the others is kept. A queue head whose region is no longer enabled and
tiered is dropped as well.

A promotion that arrives while its partition is forced (section 5), or in
the cycle of a force of its partition, or while ``hif_tier_frame_wait_i``
shows a frame waiter on the partition's free list, is dropped. A promotion
in the command register is withdrawn while either holds. A force or a
waiter means that a write is parked for the next frame of that list, and a
promotion would take it out of age order. The waiter level covers a
partition that draws on the shared list while another partition's write
waits there, which no force of its own shows. ``svr_alloc`` also refuses an
engine's frame on such a list, but only after the page is locked and the
start charge taken. ``svr_mdc`` stops raising such
promotions only once ``svr_hif`` has parked the write, some cycles after the
force. A promotion that the engine has taken ends as usual, and one queued
before the force runs if it reaches the engine after the force has ended.

One command register feeds the engine. A demotion is offered when its
partition has background tokens (section 4.1), and so is the queue head. When both are
offered they take turns, so neither starves. The command carries the
descriptor line, and ``hold`` is set when the page is the last one whose
move ended MvAborted or MvNoSpace. A promotion that ends without a commit is
not retried: ``svr_mdc`` raises the page again when it is accessed while
hot. The queue head waits while its partition has no background tokens.

7 Shared Ports
==============

``tier_mdc`` carries the engine's operations and the sweep's LopAge. Lane 3
carries the engine's destination writes and the ring's fills and spills.
Each is an ``svr_tier_arb2`` mux that alternates between its two inputs when
both are valid and keeps its grant while the output is valid and not taken.
Answers on ``mdc_eng_rsp`` with ``op = LopAge`` go to the sweep and the
others to the engine. Answers on the lane with source SrcRing go to the ring
and those with source SrcTier to the engine. An engine error report goes to
``tier_csr_err_o`` at once, and a ring report waits for a cycle without one.

``tier_csr_busy_o[n]`` is high while the sweep holds an entry of region n
(in the one cycle in which a popped entry is read, every region counts as
busy), while a command of region n waits for the engine, and while the
engine reports region n. A held region counts less, as section 8 gives.
The output is registered and follows these conditions one cycle late,
because the hold and the forces that withdraw a command are inputs of the
unit. A region commit looks at it from the second cycle of its hold on, when
it already shows the hold.

8 Region Hold
=============

A region commit raises ``csr_tier_region_hold_i[n]`` and waits until
``tier_csr_busy_o[n]`` is low. While region n is held, nothing new starts on
it, in the following ways.

* The sweep appends entries of region n again without a look-up, in ring
  order, so none is lost.
* A demotion that the sweep has not yet handed over goes back to the ring,
  and a command of region n that the engine has not taken is withdrawn from
  the command register. A withdrawn demotion is appended again and a
  withdrawn promotion is dropped.
* Promotions of region n are dropped at the queue head.
* A move that the engine has taken ends as usual.

Under the hold, region n counts as busy only for a LopAge in flight, a
demotion in the command register and a move in the engine. An entry between
pop and look-up, or on its way back to the ring, touches no descriptor and
does not count, and neither does the cycle in which an entry is read. The
busy output therefore falls once the work begun before the hold has ended,
even while the sweep keeps popping the held entries.

9 Idle Status
=============

Three outputs give the idle status of the unit for the IDLE and TIER_IDLE
registers. Each is registered, so it follows the state of the previous
cycle, and is high in reset. They are given in the following table.

============================  ===================================================================
Output                        High while
============================  ===================================================================
``tier_csr_sweep_idle_o[p]``  p is not forced, its watermarks do not want its sweep or it rests,
                              and no look-up, entry to append again or demotion of p is in the
                              sweep
``tier_csr_force_idle_o[p]``  p is not forced and no lap of p is open
``tier_csr_eng_idle_o``       no move runs in the engine, the command register is empty and the
                              promotion queue holds no entry, dead or live
============================  ===================================================================

The engine reports a move done only after it has handed the old storage to
``svr_alloc`` as a deferred free, so no deferred free of the unit is pending
while the engine is idle. A promotion that waits for tokens keeps
``tier_csr_eng_idle_o`` low.

10 Verification
===============

The unit testbench (``dv/tier``) contains a descriptor model that answers
LopAge and the engine operations as ``svr_mdc`` does, with copy reads and
write markers, a DRAM model on lane 3 with random latency, backpressure and
fill or spill error injection, a frame-accounting model of ``svr_alloc`` and
a behavioural copy engine. A reference queue per ring is filled from every
append seen at the ring (from ``svr_mdc`` and from the sweep) with its
position computed independently, and every LopAge is checked against it.
Entries of a failed line are removed from the reference. Every test ends by
popping every ring empty and comparing the ring lines charged with the
ring requests taken, per partition. A lap reference checks each rise of
lapfail against the forced look-ups since the force or the latest new
parking, and each lap_fail pulse against the forced look-ups since its lap
began and against the frames freed since then. A monitor checks every cycle
that an idle output is low whenever its work was in hand in the cycle
before. The bucket model draws the level and the full flag in every cycle
within what the test asks for. The tests are given in the following table.

==============================  ==============================================================
Test                            Checks
==============================  ==============================================================
``tier_ring_basic``             400 appends over four rings with spills and fills, popped in order
``tier_ring_onchip``            a 24-entry ring of 20 pages recirculates with no DRAM access
``tier_ring_full``              the offer stays up with one free place in the ring or in the tail
                                buffer; an entry appended again to a full ring is dropped, sweep
                                goes on; 200 appends from ``svr_mdc`` at random offsets from the
                                sweep's each take their place and cost one entry appended again
``tier_ring_wrap``              2,500 look-ups over rings of 16, 33, 50 and 77 entries that wrap
``tier_sweep_watermark``        sweep from above high until exactly low, stop, restart
``tier_sweep_low``              the same with every free reaching the held count 300 cycles late,
                                all-zero pages among the demotions, ends at exactly low twice
``tier_clear_low``              pages cleared while the last demotion above low is in hand keep
                                their frames, and the sweep ends at exactly low
``tier_age_demote``             hotness aged once per lap, then demotion with the right line
``tier_stale``                  stale entries dropped once, ring bits cleared, not demoted
``tier_zero_free``              clear and rewrite 400 times on an 8-entry ring, frames freed
``tier_force_lap``              lapfail only after a full lap with nothing freed, cleared by a
                                freed frame, not set when a demotion frees a frame, when a frame
                                is offered, or when a frame is freed during the lap; no lap and
                                no lapfail while a growth frame is free but not offered, and the
                                output masked in the cycle a growth frame becomes free
``tier_lap_count``              a forced lap looks up every page of its partition exactly once,
                                whatever the sweep holds to append again when the lap begins
``tier_promo_dup``              order, duplicates queued and in flight, full queue, no space, hold
``tier_force_promote``          a promotion that arrives with the force of another partition runs
                                in turn with the lap; one of the forced partition, with the force
                                or during the lap, is dropped for good and takes no frame, one in
                                the command register is withdrawn, and the lap fails as before;
                                promotions run again once the force has ended
``tier_ring_err``               fill and spill errors logged with their line, lost entries skipped
``tier_lapfail_fresh``          the lapfail of a failed lap is cleared when a new parking starts
                                a lap, and that lap frees frames from pages made compressible
``tier_dem_tokens``             a demotion of a partition without tokens gives way to another
                                partition's forced lap, which ends with lapfail
``tier_lap_park``               retries neither prolong a lap nor start one under lapfail, and a
                                parking in the middle of a lap defers lapfail to the next lap
``tier_region_hold``            entries of a held region kept in the ring and passed in order, no
                                look-up, move or busy on it, promotions dropped, a forced lap
                                over held entries ends with no lapfail, all resumes after the
                                hold
``tier_lap_pulses``             one start and one fail per failed lap after exactly its entries;
                                a parking in the middle of a lap still gives lap_fail and a
                                second lap follows at once; no lap_fail for a lap that demotes
                                a page or passes over a held region
``tier_promo_waiter``           promotions of a partition with a frame waiter are dropped on
                                arrival and in the queue, withdrawn from the command register,
                                take no frame, and run again once the waiter has left; another
                                partition's promotion runs meanwhile
``tier_hold_bound``             laps over 30 held entries follow each other within the lap
                                bound, and the first lap after the release fails within two
                                lap bounds with exactly 30 look-ups
``tier_dem_short``              a demotion that the engine hands back short of tokens after the
                                lock waits 3,000 cycles in its register with its lap open, is
                                not appended again, and then runs without a second look-up
``tier_sweep_laps``             24 pages of hotness 15 swept from above the high watermark to
                                the low one, each page looked up at most 16 times and demoted
                                at its 16th look-up
``tier_sweep_rest``             the sweep rests within 30,000 cycles, with no look-up or command
                                in the next 5,000, over six incompressible pages, over eight
                                class-2 pages of which two find chunks, and over frames with no
                                ring entry; quota, reservation and watermark changes, a new
                                page (which is demoted) and a freed frame each wake it for at
                                least one look-up
``tier_sweep_rest_fetch_err``   over five incompressible pages and one whose look-up answers
                                EngFetchErr, the sweep rests as above with all six entries in
                                the ring; a watermark write wakes it for exactly one lap of six
                                look-ups, one of them of the failing page; a forced lap looks
                                each page up once and fails; once the fetch succeeds, the next
                                change demotes the page
``tier_sweep_low_above_high``   ``frame_low`` 7 above ``frame_high`` 2: five frames between the
                                two leave the sweep at rest within 30,000 cycles with no
                                look-up; four more pages are freed to exactly 7 with frees 300
                                cycles late, and the sweep rests; lowering ``frame_low`` to 4
                                wakes it, and it frees down to 4 and rests
``tier_dem_wait``               a demotion without tokens waits 5,000 cycles with its lap open,
                                then runs without a second look-up; it gives way in the next
                                cycle to a demotion of another partition, whose lap then fails
``tier_lap_bound``              forced laps of 20 entries on chip and 100 entries in DRAM, alone
                                and two at once, each within *W* · *C* · (*A* + 6) cycles
``tier_promo_discard``          a region commit discards the region's queued and arriving
                                promotions and keeps the order of the others
``tier_idle``                   each idle output low while its work is in hand, and a promotion
                                waiting for tokens keeps the engine busy
``tier_random``                 16 partitions, all of the above at random with short region
                                holds, fixed seed
``tier_random_asap7``           ``tier_random`` with the RAM wrappers tiled from the macro models
``tier_engine_*``               seventeen of the tests with the copy engine of ``rtl/move``
==============================  ==============================================================

Every test passes. The ``tier_engine_*`` targets are defined while
``rtl/svr_move.f`` exists. The behavioural engine checks the bucket after
the lock against the largest start charge (129 lines) and hands the move
back short of tokens otherwise, as the engine does with its own charge.

The lap durations measured by the bound tests are given in the following
table (*A* = 6, bound *W* · *C* · (*A* + 6) cycles).

============================================  ======  =======  ==============================
Lap                                           Cycles  Bound    Measured by
============================================  ======  =======  ==============================
20 entries on chip, one partition swept       170     240      ``make test-tier_lap_bound``
100 entries in DRAM, one partition swept      838     1,200    ``make test-tier_lap_bound``
20 entries on chip, two partitions swept      333     480      ``make test-tier_lap_bound``
100 entries in DRAM, two partitions swept     1,027   2,400    ``make test-tier_lap_bound``
30 entries of a held region, passed over      124     360      ``make test-tier_hold_bound``
failing lap after the hold, from the release  341     720      ``make test-tier_hold_bound``
============================================  ======  =======  ==============================

11 Synthesis
============

The unit was synthesized with its copy engine for ASAP7 at the slow corner
and a period of 2,222 ps, with inputs at the fixed input delay of a unit
run. The following table gives the result.

=========================================  =======  ===================  ==============================================
Run                                        Cells    Worst setup slack    Measured by
=========================================  =======  ===================  ==============================================
flat, sweep stopping at the low            128,746  +122.2 ps            ``NUM_CORES=1 make synth-unit UNIT=tier``
watermark (17,199 flops)
flat, pop choice registered one-hot,       123,056  +422.9 ps            ``NUM_CORES=2 make synth-unit UNIT=tier``
spill and fill counts per partition
as above, hierarchical                     153,674  +139.5 ps            ``SYNTH_HIERARCHICAL=1 NUM_CORES=2 make
                                                                         synth-unit UNIT=tier``
flat, the unit as this document gives it   129,107  +352.9 ps            ``NUM_CORES=2 make synth-unit UNIT=tier``
=========================================  =======  ===================  ==============================================

In the first two flat runs the worst path runs from the sweep's held entry
to ``tier_csr_busy_o``, an output of the unit. In the last one it runs from
a ring's size register to the read address of a tail-buffer macro. The
first run was made with one core because of the machine's load, which does
not change the netlist. In the hierarchical run, where the pop choice
cannot be merged into the ring's logic, it runs from the registered pop
choice through the spill and fill choice into a ring's DRAM count. The path
from the background-token input through the pop choice into the ring's
counts, which missed by 702.2 ps before the pop choice was registered
one-hot, now meets timing.

12 Limits
=========

* One LopAge is in flight, so the sweep handles one entry per look-up round
  trip. The answer carries no tag that would allow more.
* The sweep appends again only in cycles without an append from
  ``svr_mdc`` in the input register.
* An append from ``svr_mdc`` reaches the ring one cycle after it is shown.
* A ring's base and size may be changed only while the ring is empty.
* The promotion queue head blocks the queue while its partition has no
  background tokens.
* MoveLinesMax is a fixed threshold. A partition whose moves cost less is
  still held until its bucket reaches 129 lines or is full.
* While a region is held, a sweep whose ring holds only that region's
  entries keeps popping and appending them, with the ring traffic that this
  takes, until the hold ends.
* Frames come from one demotion at a time. With copy slots freed in line
  order and 16 slots per engine, a demotion at 200 cycles of downstream
  latency took 456 to 1,320 cycles, 742 on average over the first 40
  demotions of ``make test-tb_tier_random_slow_s1`` run with
  ``+trace_frames`` in ``VL_RUN_ARGS``, and with about 60 first writes
  parked at once the last of them completed 20,538 to 27,074 cycles after
  its address handshake (seeds 1 to 3 with ``+no_bound``). Slots are now
  freed when their data returns and each engine has 32 of them
  (Page-Copy Engine and Repack, section 1.5), and seed 2 of that test
  still has one write over the completion bound of 20,000 cycles, because
  a parked first write waits for one demotion per older waiter of its
  list.
