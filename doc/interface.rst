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

This release implements bypass and compress in place. Tiered mode, the
allocator, tiering, repack and the regulator are specified in section 12,
but a region cannot be committed in tiered mode (section 11).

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
``m_aw*``           out  \-     AWVALID/AWREADY (in), AWID 6, AWADDR 36,
                                AWLEN 8, AWSIZE 3, AWBURST 2
``m_w*``            out  \-     WVALID/WREADY (in), WDATA 512, WSTRB 64, WLAST
``m_b*``            in   \-     BVALID/BREADY (out), BID 6, BRESP 2
``m_ar*``           out  \-     ARVALID/ARREADY (in), ARID 7, ARADDR 36,
                                ARLEN 8, ARSIZE 3, ARBURST 2
``m_r*``            in   \-     RVALID/RREADY (out), RID 7, RDATA 512, RRESP 2,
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
The DDR5 controller behind the memory port must be reset together with the
block, because responses to requests issued before the reset would arrive
with IDs that the block no longer owns. DRAM content is not changed by a
reset.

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
invalidated. The new entry is then committed, and the held requests proceed
with the new entry. A held request whose page is outside the new entry
completes with DECERR. No data is converted: a region switched from compress
in place to bypass exposes the stored encodings, and a region switched to
compress in place reads its descriptors from DRAM as they are.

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

WREADY is asserted only for data whose AW has been accepted. A beat's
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
Trackers of one partition at its maximum       AR or AW is held (it is one channel, so every
                                               partition waits); the host keeps each partition's
                                               outstanding lines within its maximum
=============================================  ===================================================

A write burst keeps the tracker of its first line until its B response, so
a partition that issues write bursts of more than one beat must have a
write-tracker maximum of at least 2. The reserved-minimum check of admission
lags by a cycle, so admission may stop one read tracker or two write
trackers before the exact reserved point.

6.4 Completion bound
--------------------

Every accepted request completes while the downstream makes progress. With
the scheduler registers at their reset values, a downstream latency of at
most 200 cycles and each memory-port READY high in at least half of all
cycles, every host burst of up to 16 beats receives its last R beat or its
B within 20,000 cycles of its address handshake, provided the host accepts
R and B within the same bound. A request refused for a descriptor-cache
MSHR is retried on the next MSHR release or after 1,024 cycles, and the
bound includes such retries.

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
are always high. Read IDs name read-queue entries (0 to 127) and write IDs
write-queue entries (0 to 63), and responses may return in any order across
IDs. A read of an address with a queued write may be answered from the
queue without a DRAM access.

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
Host request in no enabled region         DECERR                                     7
Reserved burst, bad WRAP, size, 4 KiB     SLVERR                                     8
Downstream SLVERR on a host line read     SLVERR on that line, zero data             1
Downstream SLVERR on a host line write    host already answered; page poisoned       2
                                          (compress in place); logged
Downstream SLVERR on a descriptor fetch   SLVERR on every request waiting for it;    3
                                          nothing installed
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

Tiered mode is specified here for the units that follow. It cannot be
committed in this release.

12.1 Pages and moves
--------------------

An uncompressed-tier page stores line *i* raw at frame + 64·*i* and keeps
the actual class of every line, updated on each write. Class 0 in the
uncompressed tier is a zero line: host reads, merge reads and copy reads of
it return zeros without a data access, so a frame reused from another
partition never exposes its old content. A compressed-tier page stores its
lines packed in order from byte 8·Σ(j<i) class(j) of the concatenation of
its chunks, at the stored form of section 8 for its layout class. Inflation
slot *k* lies at byte 512·*n* − 64·(*k*+1), where *n* is the number of
non-null chunk pointers, and holds a raw line. A compressed layout is built
only when its packed size plus two slots fits in seven chunks.

The first non-zero write to a page with no storage takes a frame and makes
the page uncompressed. When the owner has no frame within its quota, the
write is parked and the sweep demotes that partition's compressible pages
regardless of hotness. The write is answered SLVERR only when a complete
sweep lap has freed nothing. A repack that turns into a promotion follows
the same rule.

A page move (promotion, demotion, repack) locks the descriptor, allocates
the destination, copies every line, and commits the new descriptor in one
descriptor-cache operation. Host writes during the copy are placed in the
old layout and set the move's dirty bit for their line. The commit fails
when any dirty bit is set, and also when the page was poisoned during the
move, in which case the move aborts and the page stays poisoned in its old
layout. The old storage is freed only after every read dispatched before
the commit has completed and every write that passed the descriptor cache
before the commit has been accepted downstream.

The page-move rules that the protocol models check, listed in section 5.1
of the Protocol Models document, are part of this specification.

12.2 Sweep
----------

Each partition keeps a ring of its uncompressed page numbers in DRAM. A page
is appended when it takes a frame. The sweep of a partition pops an entry,
ages the page's hotness, and demotes it or appends it again, so a lap costs
the partition's own pages and not the whole descriptor space.

12.3 Write queue share
----------------------

Each partition may hold at most ``PART_WQ`` of the scheduler's write
entries. A host write is sent downstream only after it has reserved its
entry, so a partition whose writes drain slowly holds only its own entries
and never blocks other partitions' reads at the scheduler's input. This
rule is in force in this release.
