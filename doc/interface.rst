=====================================
Svir-IMC Interface Specification
=====================================

1 Overview
==========

Svir-IMC is an inline memory compression and tiering controller for one
DDR5 channel. It is placed between the memory port of a last-level cache and
a DDR5 controller, and it serves host line requests from DRAM through one of
three region modes:

* bypass, where a host page maps one to one onto a DRAM frame;
* compress in place, where a host page still owns a DRAM frame but every
  line is stored compressed in its home slot, which saves bandwidth;
* tiered, where a page is held uncompressed in a frame or compressed and
  packed into 512-byte chunks, which saves capacity.

Tiered mode, the allocator, tiering, repack and the regulator are
specified in section 12.

The block has one clock, ``clk_i`` (450 MHz target), and one active-low
asynchronous reset, ``rst_ni``. The APB4 register port runs on the same
clock and reset.

2 Ports
=======

2.1 Clock, reset and interrupt
------------------------------

The following table lists the global ports.

===========  ===  =====  ======================================================
Port         Dir  Width  Description
===========  ===  =====  ======================================================
``clk_i``    in   1      Clock for every port and all logic
``rst_ni``   in   1      Asynchronous reset, active low; deassertion is
                         synchronized inside
``irq_o``    out  1      Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` non-zero
===========  ===  =====  ======================================================

2.2 Host port
-------------

The host port is an AXI4 slave with 512-bit data, 48-bit addresses and 8-bit
IDs. The partition of a request is carried on AxUSER. The following table
lists its signals. ``s_awlock_i``, ``s_awcache_i``, ``s_awprot_i`` and
``s_awqos_i`` (and their AR twins) are accepted and have no effect other
than the exclusive-access rule of section 5.4.

==================  ===  =====  ===============================================
Port                Dir  Width  Description
==================  ===  =====  ===============================================
``s_aw*``           in   \-     AWVALID/AWREADY (out), AWID 8, AWADDR 48,
                                AWLEN 8, AWSIZE 3, AWBURST 2, AWLOCK 1,
                                AWCACHE 4, AWPROT 3, AWQOS 4, AWUSER 4
``s_w*``            in   \-     WVALID/WREADY (out), WDATA 512, WSTRB 64, WLAST
``s_b*``            out  \-     BVALID/BREADY (in), BID 8, BRESP 2
``s_ar*``           in   \-     as AW
``s_r*``            out  \-     RVALID/RREADY (in), RID 8, RDATA 512, RRESP 2,
                                RLAST
==================  ===  =====  ===============================================

2.3 Memory port
---------------

The memory port is an AXI4 master with 512-bit data and 36-bit addresses
towards the DDR5 controller. Every transfer is a single beat (AxLEN 0,
AxBURST INCR). The following table lists its signals.

==================  ===  =====  ===============================================
Port                Dir  Width  Description
==================  ===  =====  ===============================================
``m_aw*``           out  \-     AWVALID/AWREADY (in), AWID 7, AWADDR 36,
                                AWLEN 8, AWSIZE 3, AWBURST 2
``m_w*``            out  \-     WVALID/WREADY (in), WDATA 512, WSTRB 64, WLAST
``m_b*``            in   \-     BVALID/BREADY (out), BID 7, BRESP 2
``m_ar*``           out  \-     ARVALID/ARREADY (in), ARID 8, ARADDR 36,
                                ARLEN 8, ARSIZE 3, ARBURST 2
``m_r*``            in   \-     RVALID/RREADY (out), RID 8, RDATA 512, RRESP 2,
                                RLAST
==================  ===  =====  ===============================================

2.4 Register port
-----------------

The register port is an APB4 slave with a 16-bit byte address and 32-bit
data. The following table lists its signals.

==================  ===  =====  ===============================================
Port                Dir  Width  Description
==================  ===  =====  ===============================================
``apb_psel_i``      in   1      Select
``apb_penable_i``   in   1      Enable (access phase)
``apb_pwrite_i``    in   1      Write
``apb_paddr_i``     in   16     Byte address, 32-bit aligned
``apb_pwdata_i``    in   32     Write data
``apb_pstrb_i``     in   4      Write byte strobes
``apb_pprot_i``     in   3      Accepted, no effect
``apb_pready_o``    out  1      High in every access phase out of reset (no
                                wait states); see section 3
``apb_prdata_o``    out  32     Read data
``apb_pslverr_o``   out  1      Unmapped or unaligned address
==================  ===  =====  ===============================================

3 Reset
=======

``rst_ni`` resets every register asynchronously. Its deassertion is
synchronized by two flops, so the logic leaves reset on the second rising
edge of ``clk_i`` after ``rst_ni`` rises. ``apb_pready_o`` stays low for one
more cycle, so an APB transfer whose setup phase fell in reset waits one
cycle. While ``rst_ni`` is low and until
the synchronized reset is released, every VALID and READY output of the two
AXI ports is low, ``apb_pready_o`` is low and ``irq_o`` is low, so no port
accepts a transfer while the logic behind it is in reset. A host request may
be presented in the first cycle after the release, and it is accepted
normally.

Every register returns to its reset value, the region table is cleared (no
region enabled) and the descriptor cache is empty. A reset in mid-traffic
drops every request in flight without a response. Dirty descriptors that
were not flushed are lost, and a write that was accepted on the host port
but not yet issued on the memory port is lost, so software flushes
descriptors (``CMD_FLUSH``) and quiesces traffic before a planned reset.
With no host traffic after the last BRESP, the scheduler registers at their
reset values and the downstream conditions of section 6.4, every write
answered before that BRESP is issued on the memory port within 1,500 cycles
of it. Such a write is aged ``AGE_MAX`` cycles after it is queued, and it
then waits at most for the answer of one older write to its line and for
the aged entries ahead of it.
The DDR5 controller behind the memory port must be reset together with the
block, because responses to requests issued before the reset would arrive
with IDs that the block no longer owns. DRAM content is not changed by a
reset.

After a reset the block accounts for no storage. The free lists, sweep
rings and frame and chunk counts are empty, and descriptors in DRAM may
still point at frames and chunks that no list or count holds. Software
therefore restarts compress-in-place and tiered regions as at power-on. It
zeroes their descriptor arrays, programs the pools, stacks, partitions and
rings, pushes every frame and chunk of the pools with ``CMD_FREE_GO`` and
commits the regions. Every page of such a region then reads as zeros until
it is written. A bypass region reads its DRAM content, in which a write
that the reset dropped may be missing, so software rewrites what it needs.

There is one clock domain, so no reset of a domain alone exists.

4 Address Translation
=====================

4.1 Regions
-----------

The region table has 16 entries. Each entry holds an enable bit, a mode, a
first and last host page (inclusive), a DRAM frame base and a descriptor
base. A host address belongs to the enabled entry whose page range holds
its page, and software keeps enabled ranges disjoint. When ranges overlap,
the lowest-numbered entry wins. The page index of an address is its host
page minus the entry's first page, and is below 2^25.

The following table gives the DRAM addresses that a host line at page index
*p* and line *i* uses. Frame and descriptor bases are DRAM frame numbers
(4 KiB units).

==================  ====================================  ==================================
Mode                Data                                  Descriptor
==================  ====================================  ==================================
bypass              ``frame_base*4096 + p*4096 + 64*i``   none
compress in place   home slot at the same address         ``desc_base*4096 + 64*p``
tiered              frame or chunks named by the          ``desc_base*4096 + 64*p``
                    descriptor (section 12.1)
==================  ====================================  ==================================

DRAM addresses wrap at 2^36. Software keeps data frames, descriptor arrays
and the pools of section 11 disjoint.

4.2 Region changes
------------------

A region entry is changed through the staging registers and the commit
command (section 11). While a commit of entry *n* is pending, requests to
region *n* are still accepted, but none is sent downstream. Operations of
region *n* already sent downstream complete, and when the old entry was in
compress-in-place mode its cached descriptors are written back and
invalidated. When the old entry was tiered, its page moves and sweep
look-ups end first and its descriptors are written back and invalidated
the same way. The new entry is then committed, and the held requests proceed
with the new entry. A held partial write whose old line was read under the
old entry reads it again under the new one, or is written with its own
strobes when the new entry is bypass. A held request whose page is outside
the new entry completes with DECERR. Lines of a write burst sent downstream
before the hold are performed, and when its held lines complete with
DECERR, so does its BRESP. No data is converted: a region switched
from compress in place to bypass exposes the stored encodings, and a region
switched to compress in place reads its descriptors from DRAM as they are.

5 Host Transactions
===================

5.1 Bursts
----------

Every beat of a burst is one 64-byte line operation. INCR, WRAP and FIXED
bursts are supported with AxLEN up to 255 (INCR) and sizes from 1 to 64
bytes. The address of beat *k* follows the AXI4 rules for the burst type
and size, and the line operation covers the 64-byte line that holds it.
A FIXED burst repeats one line.

5.2 Reads
---------

Each R beat carries the whole 64-byte line that holds the beat's address,
on all 64 byte lanes, so a narrow read finds its bytes on the lanes that
AXI4 assigns to it. R beats of one ID are returned in the order of their
AR handshakes and in address order within a burst. Beats of different IDs
may interleave. RLAST marks the last beat of a burst. RRESP is the response
of the beat's line.

5.3 Writes
----------

WREADY is asserted only for data whose burst has been admitted (section 6.3). A beat's
strobes select the bytes it writes, and unselected bytes of the line keep
their values. A beat with strobes not all set, including every narrow beat,
is a partial write. In a compress-in-place region a partial write first
reads the old line and then writes the merged line, which costs one read
access. B responses of one ID are returned in the order of their AW
handshakes. BRESP is returned when every line of the burst is complete. It
is DECERR for a DECERR burst, otherwise SLVERR when any line is SLVERR,
otherwise OKAY. A host write line is complete when its data has been
accepted by the block's downstream queue and its descriptor update has been
applied; BRESP can therefore precede the DRAM write.

5.4 Special cases
-----------------

The following table lists the requests that are not served normally. An
error burst sends nothing downstream and is logged.

=========================================================  ===================================
Request                                                    Response
=========================================================  ===================================
Address in no enabled region                               DECERR on every beat or the B; logged
AxBURST = 3 (reserved)                                     SLVERR on every beat or the B; logged
WRAP with a length other than 2, 4, 8 or 16 beats, or a    SLVERR; logged
WRAP address not aligned to AxSIZE
AxSIZE above 6                                             SLVERR; logged
INCR burst that crosses a 4 KiB boundary                   SLVERR; logged
Exclusive access (AxLOCK = 1)                              performed as a normal access and
                                                           answered OKAY, an exclusive failure
Access to a poisoned page                                  SLVERR, no change; logged
=========================================================  ===================================

INCR and FIXED bursts may start at an unaligned address, as AXI4 allows.
A burst that is both malformed and outside every region is answered SLVERR,
because the burst checks come before the region lookup. Every R beat with
an error response carries zero data.

6 Ordering
==========

6.1 Ordering points
-------------------

A write line is ordered in the cycle its data beat is accepted (its AW has
been accepted before). A read line is ordered inside the block after its AR
handshake and before its R beat. Operations on one line take effect in the
order in which they are ordered. Because the W channel is shared by all
IDs and partitions, the writes to one line take effect in the order of
their data beats on the W channel.

6.2 Outcomes on one line
------------------------

The following table gives the outcome wherever two requests meet on one
64-byte host line. A read line returns the line as it was after some prefix
of the line's writes in W order, and never a mix of two writes.

===========================================  =====================================================
Meeting                                      Outcome
===========================================  =====================================================
Read after write, the write's data beat      the read returns the write's data (or a later
accepted before the read's AR handshake      write's)
Write whose data beat is accepted after the  the read does not return the write's data
read's R beat
Read and write overlapping otherwise         the order is free: the read returns the line either
(including AR and W handshakes in one        before or after the write
cycle)
Two writes                                   applied in W-beat order; the later write's strobed
                                             bytes win, the others keep the earlier value
Two reads                                    no order between them; each returns the current line
Partial write to a compress-in-place line    the merge read and the write take effect together
                                             at the write's ordering point; no other operation on
                                             the line falls between them
Burst beats on one line (FIXED, WRAP)        each beat is a separate operation, in beat order
===========================================  =====================================================

6.3 Other meetings
------------------

The following table gives the outcome where requests meet on a descriptor,
a DRAM address or a shared resource.

=============================================  ===================================================
Meeting                                        Outcome
=============================================  ===================================================
Lines of one page (one descriptor)             independent: each line's class update is kept;
                                               none overwrites another
Descriptor miss and later requests to the      served in order behind the fetch; requests to other
same page                                      pages continue
Descriptor eviction and a new request to it    served from the write-back buffer, never from
                                               stale DRAM
Host write and a later read of the same DRAM   the read returns the write (forwarded or after it)
address downstream
Region mode change under traffic               section 4.2; held requests use the new entry
Partition configuration change under traffic   takes effect for the next admission or dispatch;
                                               requests in flight keep what they hold
Descriptor flush under traffic                 every descriptor dirty when the walk passes its set
                                               is written; later updates may stay dirty
Page clear under traffic                       undefined for requests to that page in flight;
                                               software quiesces the page first
Trackers of one partition at its maximum       the next requests of that channel wait in its
                                               input buffer and AR or AW is held behind them (it
                                               is one channel, so every partition waits)
=============================================  ===================================================

A request is admitted when its line is granted a tracker. Each address
channel takes up to three requests into its input buffer ahead of
admission. While they wait for trackers, AR (or AW) is held. Trackers stop
exactly at a partition's maximum and at the point where the free trackers
are all reserved for other partitions, also when the minimums add up to
more than the trackers, so the memory port sees at most the maximum of a
partition's lines. W beats are taken only for bursts that hold a tracker.

A write burst keeps the tracker of its first line until the handshake of
its B response, so a host that holds BREADY low keeps that tracker in use.
A partition that issues write bursts of more than one beat must therefore
have a write-tracker maximum of at least 2.

6.4 Completion bound
--------------------

Every accepted request completes while the downstream makes progress. With
the scheduler registers at their reset values, a downstream latency of at
most 200 cycles and each memory-port READY high in at least half of all
cycles, every host burst of up to 16 beats receives its last R beat or its
B within 20,000 cycles of its address handshake, provided the host accepts
R and B within the same bound. A request refused for a descriptor-cache
MSHR is retried on the next MSHR release or after 1,024 cycles, and the
bound includes such retries. The bound holds in tiered mode too, for a
write that waits for a repack of its page. Such a write is parked, and it
is retried when a move of its page commits or aborts, when its page's lock
is refused (for poison, or because the other engine holds the page), when
any entry of the repack request store is freed (also that of a request
discarded for a region commit), and otherwise after 1,024 cycles. A
request refused for a full store (section 12.4) is therefore asked again
once an entry is free, and never waits for the timer alone. The bound is
not guaranteed while stale entries fill the store, because a page that asks
later can then take the freed entry first.

Requests refused by the descriptor cache are served round robin by
tracker. For one refused tracker at a time, the cache reserves the next
MSHR quota slot of the partition of its latest refusal and, while that
partition is below its quota, the next free MSHR. Every other refused tracker holds the
reservation at most once before a given one does. The reservation ends when the tracker's request
next passes the hit stage, whatever its outcome. A tracker refused again
for want of an MSHR while it holds the reservation is woken with its NACK
if an MSHR has become free in the meantime. Descriptor fetches are sent
round robin over the MSHRs, so at most 15 other fetches are sent ahead of
a waiting one.

7 Memory Port Behaviour
=======================

Every downstream transfer is one beat at a 64-byte aligned address. The
following table lists the transfers.

===========================  ========  ==========================================================
Transfer                     AxSIZE    Use
===========================  ========  ==========================================================
full line                    6         bypass lines, compress-in-place classes 5 to 8,
                                       descriptor fetch and write-back
narrow line                  5         compress-in-place classes 1 to 4 (bytes 0 to 31 of
                                       the home slot, strobes on lanes 0 to 31)
===========================  ========  ==========================================================

A compress-in-place line of class 0 has no data access. RREADY and BREADY
are low in reset and in the first cycle after its release, and high from
then on. Read IDs name read-queue entries (0 to 207), and the
following table lists the write IDs.

=========  ========================================================  ======================
AWID       Writes                                                    Outstanding on the ID
=========  ========================================================  ======================
0 to 63    one write-queue entry each (host lines, descriptors,      at most 1
           free-list stacks, sweep rings)
64         destination writes of the promotion and demotion engine   at most 32
65, 66     destination writes of repack engines 0 and 1, one ID      at most 32
           each
=========  ========================================================  ======================

Responses may return in any order across IDs. Writes on IDs 64 to 66 must
be answered in the order of their AW handshakes, as AXI4 requires for one
ID. A write is issued only after the B of every older write to its line,
whatever the ID of either, so two writes to one line are never outstanding
on the memory port together. A read of an address with a queued write may
be answered from the queue without a DRAM access. A host write may merge
into a queued host write of the same line. The merged write is one
transfer, full size when either write was. No read or other write
reaches a line while a destination write to it is unanswered, because a
move commits or aborts only after all of its destination writes have been
answered (section 12.4).

Requests are issued in the order of their priority class (in share,
excess, background) under an age limit, preferring row hits within a
class. Excess requests of different partitions are served round-robin by
partition rather than in arrival order, and a partition may take up to
three excess slots in a row while the turn passes.

8 Data Layouts
==============

8.1 Compress in place
---------------------

Line *i* of a compress-in-place page is stored in its home slot at frame
address + 64·*i*, with its natural encoding starting at byte 0, and the
descriptor holds its class. A write always updates the class. Class 0 needs
no data access, classes 1 to 4 are read and written as one 32-byte narrow
transfer and classes 5 to 8 as one full beat. A descriptor whose classes
are all 8 describes the bypass layout. A fresh page whose descriptor is all
zero reads as zeros.

.. include:: format.rst

9 Errors
========

The following table lists the error cases and their responses. Every
logged error sets its bit in ``ERR_STATUS``, counts in ``ERR_COUNT`` and,
when the log is empty, is captured in ``ERR_LOG``.

========================================  =========================================  ============
Case                                      Response                                   Log code
========================================  =========================================  ============
Host request in no enabled region, or     DECERR                                     7
held for a region commit and outside
the new entry
Reserved burst, bad WRAP, size, 4 KiB     SLVERR                                     8
Downstream SLVERR on a host line read     SLVERR on that line, zero data             1
Downstream SLVERR on a host line write    host already answered; page poisoned       2
                                          (compress in place, tiered); logged
Downstream SLVERR on a descriptor fetch   SLVERR on every request queued on the      3
                                          fetch; nothing installed. A request
                                          refused meanwhile is retried and starts
                                          a new fetch
Downstream SLVERR on a write-back         descriptor kept in the cache, pinned,      4
                                          never refetched
Access to a poisoned page                 SLVERR, no change                          5
Stored line with a decode error           SLVERR, zero data                          6
Command or commit refused                 command not executed                       9
========================================  =========================================  ============

A partial write whose merge read fails, by a downstream error or a decode
error, completes with SLVERR and leaves the line unchanged. A poisoned page
stays poisoned until the page-clear command writes its whole descriptor as
zero, after which it reads as zeros.

A downstream write error poisons its page within 5,000 cycles of the
memory-port B that carried it, under the conditions of section 6.4. A
request whose AR or W handshake comes later sees the poison, and an earlier
one may be served normally. In a bypass region a downstream write error is
only logged: the line's content is undefined until it is written again, and
reads of it answer OKAY.

10 Performance
==============

The following table lists the performance targets of the requirements.
Measured values are in the README with the make target that measured them.

=====================================================  ==========================================
Item                                                   Target
=====================================================  ==========================================
Random 64-byte reads, bypass and compress in place,    at least 0.9 host lines per cycle over
descriptors cached, 80 cycles downstream, full         20,000 cycles
acceptance
Compressed-tier read over uncompressed-tier read,      at most 8 cycles more (tiered mode)
descriptor hit
Isolation (tiered mode)                                each of 15 partitions gets 95% of its
                                                       minimum share in every 10,000-cycle window
=====================================================  ==========================================

11 Registers
============

.. include:: registers.rst

12 Tiered Mode
==============

In a tiered region every page is held in one of two tiers. An uncompressed
page owns one frame from the frame pool and stores line *i* raw at frame +
64·*i*. A compressed page stores its lines packed into up to seven 512-byte
chunks from the chunk pool. Pages move between the tiers in the background
while host traffic to them continues, and every move is charged to the
partition that owns the page.

12.1 Pages
----------

The descriptor of section 8.2 describes a tiered page. ``tier`` is 1 for an
uncompressed page, whose frame is ``chunk[0]`` (the chunk pointer of the
frame's first chunk), and 0 for a compressed page, whose chunks are
``chunk[0]`` to ``chunk[n-1]`` with no gap. Chunk pointer 0 is null, so
neither pool contains chunk 0. The other pointers, and the slots of an
uncompressed page, are zero. ``part`` is the owning partition, set when the
page first takes storage, and ``ring`` (bit 258) is set while the page is
queued in its owner's sweep ring, which only an uncompressed page is.

The following table gives the data access of each host operation. *L* is
the class of the line in the descriptor and *c* the natural class of a
written line.

======================  =========  ==============================================================
Page                    Operation  Outcome
======================  =========  ==============================================================
any, poisoned           any        SLVERR, no change (code 5)
uncompressed            read       *L* = 0: zero line, no data access. Otherwise the raw line at
                                   frame + 64·*i*
uncompressed            write      raw line written at frame + 64·*i* (nothing written when
                                   *c* = 0); *L* becomes *c*
compressed, no storage  read       zero line, no data access
compressed, no storage  write      *c* = 0: nothing changes. Otherwise the page takes a frame of
                                   its writer's partition and becomes uncompressed, with *L* = *c*
                                   and every other class 0, and is queued in the sweep ring
compressed              read       from the line's inflation slot when one holds it (raw), else
                                   the packed line at class *L* (zero line at *L* = 0)
compressed              write      *c* ≤ *L*: in place, in the stored form of *L* (section 8.5),
                                   and the line's slot is released. Otherwise raw in the line's
                                   slot or in a free usable slot. Otherwise the write waits for a
                                   repack of the page (section 12.4)
======================  =========  ==============================================================

A class-0 line of an uncompressed page reads as zeros without a data
access, so a frame reused from another partition never shows its old
content. A line of a compressed page starts at byte offset
8·Σ(*j*<*i*) *L*\ (*j*) of the concatenation of its chunks and may span two
chunks. Inflation slot *k* lies at byte 512·*n* − 64·(*k*+1) of that
concatenation, where *n* is the number of non-null chunk pointers, and is
usable only when it lies at or above the packed end 8·Σ *L*. A compressed
layout is made only when its packed size plus two slots fits in seven chunks
(3,584 bytes). Chunk *k* of a layout is taken from the half of the chunk
pool whose DRAM address bit ``MSCH_MAP.BANK_LSB`` equals *k* mod 2, so the
two beats of a line that crosses a chunk boundary are in different banks.
When that half holds no chunk the partition may take, the allocation fails
as in a full pool (section 12.2), although the other half may hold free
chunks. When ``BANK_LSB`` is below 9 every chunk counts as half 0.

Hotness: one host access in 2^``TIER_SAMPLE`` to a tiered page increments
its saturating 4-bit hotness. A compressed page whose hotness reaches
``TIER_PROMOTE`` (0 disables promotion) is promoted to the uncompressed
tier, except that no promotion is requested while first writes of its
owner are parked for a frame (section 12.3). A promotion of a partition
whose free list has a waiter (section 12.3) does not start. It is dropped,
and the page is raised again when it is next accessed while hot, so a
promotion never takes a frame ahead of a parked write.

A page clear (``CMD_CLEAR_GO``) of a compressed page frees its chunks and
writes the descriptor as zero. A page clear of an uncompressed page zeroes
its classes, hotness, slots and poison and keeps its frame, owner and ring
bit, so the page reads as zeros and keeps its ring entry. The sweep frees
the frame when it next finds the page with every class 0. A page clear of a
page under a move waits until the move commits or aborts.

12.2 Allocation
---------------

The frame pool is the frames ``FRAME_POOL_BASE`` to ``FRAME_POOL_LIMIT`` and
the chunk pool the chunks ``CHUNK_POOL_BASE`` to ``CHUNK_POOL_LIMIT``. Each
pool has 17 free lists, one per partition for its reserved capacity and one
shared. Software fills the lists with ``CMD_FREE_GO`` at initialization.
Each list is a stack of 32-bit entries in DRAM (section 12.6) with its top
on chip.

Partition *p* uses frames and chunks charged to it (``CNT_p_FRAMES``,
``CNT_p_CHUNKS``). Storage is charged from its allocation until it is freed,
and the old storage of a move stays charged until its deferred free is
released. The following rules hold for each pool, with use *u*, quota *Q*
(``PART_FRAME_QUOTA`` or ``PART_CHUNK_QUOTA``), reservation *R*
(``PART_FRAME_RSV`` or ``PART_CHUNK_RSV``) and headroom *H* (2 frames or 14
chunks, one move of the promotion and demotion engine and one repack, the
most that run at once for one partition):

* An allocation that grows the partition's storage (a first write's frame,
  a promotion's frame, a demotion's chunks) succeeds only while
  *u* < *Q* − *H*. A repack's allocation, whose old storage is freed after
  it, may use the headroom (*u* < *Q*). So *u* never exceeds *Q*.
* While *u* < *R*, the entry comes from the partition's own list, or from
  the shared list while the own list is still being refilled. Otherwise it
  comes from the shared list.
* A free goes to the partition's own list when *u* ≤ *R* before the free,
  and to the shared list otherwise.
* Reserved capacity is never lent. Entries owed to raised reservations are
  subtracted from the shared entries that other partitions may take, and a
  write that raises a reservation by more than the shared entries available
  is refused (section 11.6).
* A quota, reservation or headroom change takes effect at the next
  allocation. Entries move between a partition's own list and the shared
  list in the background after a reservation change.

Quiescence is reached once host traffic has ended, every move has
committed or aborted and its deferred free has been released, and the
background rebalancing of reservations has ended. At quiescence, after
``CMD_POOL_SYNC``, every free entry of a pool is in a DRAM stack, and for each pool the free entries plus the entries charged to
partitions plus the entries lost to stack errors equal the entries pushed.
No frame or chunk is held by two descriptors or by a descriptor and a free
list.

12.3 Frame shortage
-------------------

When a first write finds no frame within its partition's quota, it is
parked, and the sweep of that partition is forced on and demotes its
compressible pages regardless of hotness. No promotion of a page of the
partition is requested while any of its first writes is parked. The first
writes of a partition wait on the shared list while its use is at or above
its reservation and below *Q* − *H* (section 12.2), and on its own list
otherwise. The parked first writes that draw on one list are served in the
order in which they parked, whatever their partitions, so a frame freed to a
list goes to the oldest waiter that may draw on it, and a later first write
parks behind them. The oldest waiter of a list is retried when a frame is
freed to the list and when it becomes the oldest, and every parked write is
retried at least every 1,024 cycles. A parked write therefore waits for one
freed frame for each older waiter of its list, and each frame that the sweep
frees costs one demotion of the promotion and demotion engine. A parked
write is answered SLVERR (code 13, the line unchanged) only when a sweep lap
of the partition that began after it parked freed no frame and no frame is
free at its retry. A lap that starts a demotion ends when that demotion
commits or aborts, or earlier once a frame is free for a first write of the
partition (section 12.6). A pending deferred free of a frame of the
partition counts as freed. A lap that skipped a page for a region commit
(section 4.2) or for want of background tokens (section 12.5) proves no
shortage, and another lap follows it.

12.4 Page moves
---------------

A promotion moves a compressed page into a frame. A demotion packs an
uncompressed page into chunks, and is skipped when the page's packed size
plus two slots exceeds seven chunks. A repack packs a compressed page into a
fresh compressed layout, and becomes a promotion when the result does not
fit seven chunks with two slots. Each move is run by a copy engine (one for
promotion and demotion, one for repack) in these steps:

1. The page is locked. A locked page is skipped by the other engine and by
   the sweep. A page whose region is no longer tiered is released and
   skipped.
2. The move is charged its start cost in lines to the owner's background
   bucket, twice the beats of the old layout plus one, and starts only when
   the bucket holds that charge or is full. Otherwise the page is released
   and the move is tried again later. A promotion or demotion is offered to
   its engine only under the stricter condition of section 12.5. When the
   move ends, the difference to the lines actually read and written,
   recopies and the descriptor line included, is charged or refunded
   (section 12.5).
3. The destination is allocated, sized from the descriptor, and charged to
   the owner.
4. Every line is read and written to the destination. Host reads continue
   in the old layout, and host writes are placed in the old layout and mark
   their line dirty. A write that cannot be placed in the old layout waits
   for the move to end.
5. The new descriptor is committed when every destination write has been
   answered. The commit fails when a line is dirty, and those lines are
   copied again. After two failed commits, host writes to the page wait
   until the move ends.
6. After the commit, the old storage is freed once every host read
   dispatched before the commit has completed and every host write that
   passed the descriptor cache before the commit has been accepted
   downstream. A read refused by the descriptor cache has read nothing and
   counts as dispatched at its retry.

A move aborts when its destination cannot be allocated, when a recopied
line no longer fits its destination and no destination slot is free, or on
an error. An abort returns the destination storage and leaves the old
layout in place, and the next move of that page holds host writes from its
start. A demotion that aborts skips the page until the next lap of the
sweep. A downstream error on a copy read or on a destination write poisons
the page in its old layout and logs code 12. A host write to a page under a
move that is answered SLVERR downstream poisons the page too, and the
commit then fails. A host write that waits for a repack and still cannot be
placed after the page's repack aborted for capacity is answered SLVERR
(code 13) and the line keeps its old value. Each owner partition keeps only
its last page whose repack aborted for capacity, and that page is refused
until a move of the partition commits, after which its next write asks for
a repack again. When the repack became a promotion that found no frame, the
write waits under the rule of section 12.3 instead.

Repack requests are held in one store shared by every partition, with one
entry for each of the 64 host write trackers. The requests of a partition
are served in request order, and partitions with a stored request are
served round robin. A request for a stored page joins its entry, and a
request for the page under repack or for a region held for a commit is
dropped. A region commit discards the stored requests of its region, and a
discarded request keeps its entry until every request of its partition
that asked before it has left. A write that waits for a repack asks again
when it is retried.

Every stored page has a parked write, unless its writes completed after
they asked (a stale entry). A write that asks for a new page is not parked
on a stored page, so the store is found full only while it holds stale
entries. A request that finds the store full is dropped, and its write asks
again when it is retried. A page that asks later can then be stored ahead
of it.

12.5 Regulation
---------------

Each partition has a host token bucket (``PART_HOST_TOKEN``) and a
background bucket (``PART_BG_TOKEN``). A bucket gains RATE/1,024 tokens in
every cycle, kept with a 10-bit fraction, up to DEPTH. A bucket with RATE
and DEPTH both 0 is off: the partition is never held by it, which is the
reset state. A partition with host tokens is granted at in-share priority,
round robin among such partitions, and each line operation granted at
in-share priority takes one token. A partition without tokens is granted at
excess priority, after every in-share partition, when ``PART_MODE.HARD`` is
0, and is not granted when it is 1. An excess grant takes no token, so
borrowing idle slots never eats into a partition's guaranteed minimum. A
grant reaches the bucket two cycles after it is made, so a host bucket can
go one token below zero. Every downstream request carries the priority of its operation
(in share, excess, background), and the scheduler prefers them in that
order under its age limit.

The background bucket counts lines, and its level is signed. It is charged
by the promotion and demotion engine, the repack engine, the free-list
stacks (each line charged to the partition whose list it serves) and the
sweep rings (each line charged to the ring's partition). A charge is a
signed number of lines, and a negative charge is a refund. The level shows
a charge two cycles after it is made. It is capped at DEPTH after the
refill and again after the charges of a cycle, so a refund never lifts it
past DEPTH, and it saturates at −131,072 lines. The bucket is full when its
level is at least DEPTH. An off bucket is always full at level 0. A move is
charged at its start with two lines per beat of its old layout plus one
descriptor line, and starts only when its owner's level holds that charge
or the bucket is full, so a bucket shallower than the move still admits
it. At commit or abort the difference to the lines the move actually read
and wrote is charged or refunded. A move therefore takes the level below
zero by at most its own start charge and settlement. ``CNT_p_BG_LINES``
counts exactly the lines charged, refunds subtracted.

The descriptor cache issues one operation per cycle from its sources in the
following order. Replays of host operations that waited for a descriptor
fetch go first. After every host slot, one internal operation (an install,
a flush or invalidation walk step, a page clear or a poison update) may take
the next slot. A copy-engine operation (lock, copy read, commit, abort, and
the sweep's look-ups, which arrive on the engine of ``svr_tier``) takes a
slot that no host operation waits for, or passes a waiting host operation
once at least ``MDC_ISSUE.ENG_EVERY`` − 1 slots other than replays have gone
by since the last engine slot. The ``NumEng`` engines (the promotion and
demotion engine and the repack engines, three in this release) and the
internal operations are served round robin among themselves. At
``ENG_EVERY`` 0 and 1 the engines share the internal operations' turn
instead, so engines and host alternate. The following table gives the
resulting bounds, counted in issue slots other than replays. A cycle in
which the cache cannot issue (output queue or update buffer full, tag bank
busy) is no slot. The engine bound holds while the free queue has room for
the operation's free, and it is counted from the last change of
``ENG_EVERY``.

============================================  ==================================================
Quantity                                      Bound
============================================  ==================================================
Slots before a waiting host operation issues  at most 2
Engine slots while a host operation waits     at most one in every ``ENG_EVERY`` slots (2 to 15)
Slots until an operation at the head of an    at most ``NumEng``·``ENG_EVERY`` + 1 at
engine's queue issues, its own included       ``ENG_EVERY`` 2 to 15 (25 at the reset value),
                                              and at most 2·``NumEng`` + 2 (8) at 0 and 1
============================================  ==================================================

The engine bound consists of one slot in every ``ENG_EVERY`` for each of
the ``NumEng`` engines in turn, plus one slot for an internal operation,
which takes at most one turn in a round. A move issues a lock, one copy
read per line, a recopy per dirty line and a commit through the descriptor
cache. Under a saturated host port the copy reads of a 64-line page
therefore pass the issue stage within 64·(``NumEng``·``ENG_EVERY`` + 1)
slots, 1,600 at the reset value, and within 64·(``ENG_EVERY`` + 1) slots
(576) when the other engines are idle. The three bounds of the table are
proved by ``make formal-mdc``, which also shows that the engine bound one
slot lower fails. ``make test-mdc_issue_host_first`` and
``make test-mdc_issue_move_time`` measure the slot shares and 513 slots for
the 64 copy reads of one engine at ``ENG_EVERY`` 8.

Minimum grant: a work-conserving partition that holds host tokens and has a
line operation ready is granted within ``NumPart`` dispatch slots (16), and
its operation is issued by the descriptor cache within 3·``NumPart`` issue
slots other than replays (48) while it keeps its tokens. Both bounds are
proved by ``make formal-qos``.

The sweep looks up a page only while its owner's background bucket
holds 129 lines (the largest start charge of a move, two lines for each of
64 beats and one for the descriptor) or is full. The promotion queue offers
a promotion to the engine under the same condition. A demotion that the
sweep finds waits for that level before it is handed to the engine, and
keeps its place in the lap while it waits. An engine that finds
the bucket short of the move's start charge after it has locked the page
releases the page and hands the demotion back, and the demotion waits for
the level again. A demotion is therefore never skipped for want of tokens
alone. It goes back to the ring, and its lap then proves no shortage
(section 12.3), only when its region is held or when the sweep finds a page
of any partition to demote while it still waits, so a partition without
tokens never holds up the sweep of another. A bucket at level *L* reaches
129 lines within ⌈(129 − *L*)·1,024 / RATE⌉ cycles, which bounds that wait.
Every ring fill and spill is charged to the background bucket of the ring's
partition as one line. Every downstream access of a move (copy reads and writes, and
descriptor, stack and ring traffic of the tiering units) is counted in
``CNT_p_BG_LINES`` of the page's owner, and so are stack and ring accesses
of the partition. A change of a bucket or a mode takes effect at the first
grant from the second cycle after the write.

12.6 Free-list stacks and sweep rings
-------------------------------------

The free-list stacks are numbered *s*: frame lists *s* = list (0 to 15 for
partitions, 16 shared), chunk lists *s* = 17 + 2·list + half. Stack *s*
occupies the DRAM bytes from ``STACK_BASE``·4096 + *s*·4·2^``STACK_SIZE``,
and its entry *e* (0 at the bottom) is the 32-bit little-endian word at that
address plus 4·*e*, holding a chunk pointer in bits 26:0 (for a frame, the
pointer of its first chunk). Software sizes 2^``STACK_SIZE`` at least as
large as each pool. After ``CMD_POOL_SYNC`` completes, stack *s* holds
exactly ``POOL_COUNT`` entries (with ``POOL_SEL`` = *s*) in DRAM, from
entry 0.

Each partition's sweep ring is a circular buffer of ``PART_RING_SIZE``
32-bit entries at DRAM frame ``PART_RING_BASE``. An entry holds a page index
in bits 24:0, the region entry in bits 28:25 and a valid bit in bit 31. A
page is appended when it takes a frame (or is promoted) and its ring bit is
clear, and the ring bit is set in the same descriptor update. The sweep of
a partition runs while its frames in use exceed ``PART_FRAME_HIGH`` until
they fall to ``PART_FRAME_LOW``, unless it rests as given below, or while
it is forced (section 12.3). A partition with at most ``PART_FRAME_LOW``
frames in use is never swept unforced, also where ``PART_FRAME_LOW`` is
above ``PART_FRAME_HIGH``, and its sweep then looks up no page and its
``TIER_IDLE`` bit reads idle. A frame whose free the sweep has started (a
demotion handed to the engine, a committed demotion or an all-zero page)
counts as freed at once, although ``CNT_p_FRAMES`` counts it until the
allocator has pushed it, and a demotion that aborts stops counting. The
sweep's own frees therefore never take an unforced partition below
``PART_FRAME_LOW``, and with every page demotable the sweep ends with
``PART_FRAME_LOW`` frames in use (``make test-tier_sweep_low``). A page
clear keeps the frame of an uncompressed page (section 12.1), and the sweep
frees that frame only when it pops the page under the same rule, so page
clears during the last demotion above ``PART_FRAME_LOW`` leave the partition
at exactly ``PART_FRAME_LOW`` (``make test-tier_clear_low``). At
the reset values (both 0) a partition is swept whenever it holds a frame,
so software sets both before it enables a tiered region. It
takes the oldest entry and looks the page up. An entry whose page is no
longer that partition's uncompressed page is dropped. The page's ring bit
is cleared when the page is compressed, and is kept when the page is an
uncompressed page of another partition, because it then marks that
partition's entry. A page whose classes are all 0 has its frame freed and
its descriptor written as zero. Otherwise a page with hotness 0 (or any page
while forced) is demoted, and any other page has its hotness decremented
and is appended again. A page that is not demoted after all stays in the
ring. Without host traffic to its pages, a partition therefore reaches its
low watermark after at most 16 look-ups of each page (a page of hotness 15
is aged in 15 laps and demoted at the 16th look-up), unless pages are
skipped as too large (``make test-tier_sweep_laps``). A frame quota above the ring size is refused (section 11.6), so a
ring never overflows.

The unforced sweep of a partition runs in laps. Each lap looks up the
entries that the ring and the sweep hold when it begins, a lap over an empty
ring ends at once, and a lap has the duration bound of a forced lap given
below. A lap puts the sweep to rest when it freed no frame, kept no page (a
look-up that decremented the hotness or found the page locked by a move),
passed over no entry of a held region, gave no demotion back for a hold
and saw no change of the partition. A demotion that was skipped, aborted or
given way to another demotion (section 12.5) frees nothing. A look-up whose
descriptor fetch failed (code 3, section 9) changes nothing and appends the
page again, and it neither keeps nor frees a page. A resting sweep looks up
no page and starts no demotion, and its ``TIER_IDLE`` bit reads idle. Any of
the following changes of the partition ends the rest, and a change during a
lap makes another lap follow it:

* its frames in use change (a frame is taken or freed),
* a page that takes a frame is appended to its ring,
* a register write changes its ``PART_FRAME_HIGH``, ``PART_FRAME_LOW``,
  ``PART_FRAME_QUOTA``, ``PART_FRAME_RSV``, ``PART_CHUNK_QUOTA`` or
  ``PART_CHUNK_RSV``.

With no host traffic and no such write, the sweep of a partition therefore
rests at the end of the lap that follows its last lap that freed a frame,
kept a page or saw a change. This holds also when its remaining pages
cannot be demoted, when their descriptor fetches fail, or when no ring
entry names them after a ring access error (code 11), so the wait of
section 11.3 ends. A page that host writes made compressible while the
sweep rests, and a page whose descriptor fetch failed, are looked up again
in the lap that follows the next change. Forced laps (section 12.3) run
whether the sweep rests or not (``make test-tier_sweep_rest``), and a
forced lap looks up a page whose fetch fails like any other, so a lap
whose remaining pages all fail or cannot be demoted frees no frame
(``make test-tier_sweep_rest_fetch_err``).

A forced lap of a partition begins by counting the entries of its ring plus
its entries still in the sweep, and it looks up at most that many entries
of the partition (an entry of a held region is passed over without a
look-up). It ends when the last of them has been looked up and its
demotion, if it started one, has committed or aborted. A forced lap also
ends, and the force with it, as soon as a frame is free for a first write
of the partition (section 12.2). A demotion that it has started still runs
to its end, and no forced lap starts while such a frame is free. The
following table gives the bound on its duration from its start. *C* is the
count, *A* the most cycles that the descriptor cache takes to accept and
answer a look-up, and *W* the number of partitions swept at the same time.
The bound holds while the partition's bucket holds 129 lines or is full and
every ring fill is answered within 16 look-ups.

==========================================  ============================================
Lap                                         Duration
==========================================  ============================================
no page demoted by the sweep                at most *W* · *C* · (*A* + 6) cycles
each entry of a held region                 counted in *C*, passed over within 6 cycles
                                            with no look-up
each demotion the lap starts                adds at most one move, and the wait of the
                                            demotion for its owner's bucket
==========================================  ============================================

A lap that passed over an entry of a held region, or gave a demotion back
to the ring, proves no shortage, and the next lap takes its count in the
cycle after it ends. A write parked for a frame that no lap frees is
therefore answered SLVERR at most two lap durations after the region commit
that held its partition's pages has ended, plus its retry interval of 1,024
cycles. A lap that frees frames hands them to the older waiters first
(section 12.3). ``make test-tier_lap_bound`` checks the first row with
*A* = 6, on one ring of 20 entries on chip, one of 100 entries in DRAM and
both at once (*W* = 2), and ``make test-tier_hold_bound`` checks a lap
over 30 held entries against the same bound and the failing lap that
follows a hold within two lap durations of its end.

12.7 Errors
-----------

The following table lists the errors of tiered mode in addition to those of
section 9.

==============================================  =========================================  ====
Case                                            Response                                   Code
==============================================  =========================================  ====
Downstream error on a free-list stack access    the stack stops: its DRAM entries are      10
                                                counted lost, allocations from it fail,
                                                frees to it go to the shared list
Downstream error on a sweep ring access         logged; entries of the failed line are     11
                                                lost to the sweep
Downstream error on a copy read or destination  page poisoned in its old layout, move      12
write                                           aborted
Write with no frame after a lap, or after a     SLVERR, line unchanged                     13
repack aborted for capacity
==============================================  =========================================  ====

12.8 Ordering
-------------

Moves do not change the outcomes of section 6: a read returns the last
completed write of its line under AXI ordering, across every move. Two
operations that meet on one page under a move take effect in the order in
which they passed the descriptor cache. A region mode change of a tiered
region waits until the moves and sweep look-ups of that region have ended,
then writes back and invalidates the region's descriptors as in section
4.2.

12.9 Write queue share
----------------------

Each partition may hold at most ``PART_WQ`` of the scheduler's write
entries. A host write is sent downstream only after it has reserved its
entry, so a partition whose writes drain slowly holds only its own entries
and never blocks other partitions' reads at the scheduler's input.
