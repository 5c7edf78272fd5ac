========================
Svir-IMC Microarchitecture
========================

1 Datapath
==========

Svir-IMC runs on one clock (``clk_i``) and one active-low asynchronous
reset. ``svr_rst_sync`` synchronizes the deassertion of ``rst_ni``, and every
unit is reset by its output. Host line operations flow through one in-order
pipeline, one operation per cycle.

.. code-block:: text

   host AXI4 --> svr_hif --op+wdata--> svr_lcmp --op+class--> svr_mdc/svr_plc --mop--> svr_ldec locate --dreq--> svr_msch --> memory AXI4
                  ^   ^                   |  store buffer write            |   fill, write-back        ^      |
                  |   |                   +--------------------------------+---------------------------+      |
                  |   +------ write completion, NACK, wake ----------------+                                  |
                  +---------- read data (svr_ldec decoder) <------------------------- read return broadcast ----+
   APB4 --> svr_csr --> region table, partition and scheduler configuration, walks, page clear
   irq  <--

Every operation, read or write, passes ``svr_lcmp`` so that the stream into
``svr_mdc`` keeps dispatch order. Write data does not travel through the
descriptor cache. ``svr_lcmp`` writes the raw line, its strobes and its
natural encoding into the store buffer entry of the write tracker, and
``svr_ldec`` reads that entry when it turns the placement into a beat write.
Only the operation and its class pass ``svr_mdc``, so missed operations can
wait behind an MSHR without holding line data.

The top level ``svr_imc`` instances ``svr_msch``, ``svr_csr`` and two
subsystems. ``svr_host_path`` holds the host-path units ``svr_hif``,
``svr_lcmp``, ``svr_mdc`` and ``svr_ldec``, and the links between them stay
inside it. ``svr_tiering`` holds ``svr_alloc``, ``svr_tier``, ``svr_rpk`` and
``svr_qos``. The engines' allocation ports, their frees and the background
charges and levels stay inside it.

2 Unit Interfaces
=================

All request interfaces are valid/ready. The payload is stable while valid is
asserted and ready is low, and a transfer happens in a cycle where both are
high. Return paths (read data, write responses, completions, credits, NACKs)
are valid-only and are always accepted, because their landing space is
reserved before the request is issued.

The following table lists the interfaces between units. Types are from
``svr_pkg``.

=====================  =================  =============  ==========================================================
Interface              Type               Flow control   Meaning
=====================  =================  =============  ==========================================================
``hif_lcmp``           ``svr_lop_t``,     valid/ready    Dispatched line operation. Writes carry the full line
                       ``svr_wdata_t``                   after any read-merge; strobes are all set except for
                                                         bypass partial writes (``partial`` set).
``lcmp_mdc``           ``svr_cop_t``      valid/ready    Operation with the natural class of a written line.
``lcmp_ldec_store``    ``svr_store_t``    valid only     Store buffer write at write-tracker index, presented once,
                                                         in the first cycle the write is offered on ``lcmp_mdc``.
``mdc_ldec``           ``svr_mop_t``      valid/ready    Operation, placement, class to locate, response and the
                                                         descriptor after the update, in hit-stage order.
``mdc_hif_nack``       ``svr_nack_t``     valid only     Operation refused for an MSHR (quota or none free) and
                                                         removed from the pipeline.
``mdc_hif_wake``       pulse              none           An MSHR was released.
``hif_mdc_frame``      head, member and   level          Oldest write tracker of each partition parked for a
                       wait vectors                      frame, every tracker parked for a frame, and the
                                                         partitions with such writes.
``alloc_hif_wake``     partition vector   none           The frame offer of a partition rose.
``ldec_msch``          ``svr_dreq_t``,    valid/ready    Host-path beat request, in hit-stage order.
                       ``svr_wdata_t``
``mdc_msch``           ``svr_dreq_t``,    valid/ready    Descriptor fill and write-back.
                       ``svr_wdata_t``
``msch_rd``            ``svr_drd_t``      valid only     Read return broadcast; each client takes its tag sources.
``msch_wr``            ``svr_dwr_t``      valid only     Write response broadcast for every write, at its BRESP.
``msch_hif_wcredit``   partition          valid only     A host write's scheduler entry was freed or merged.
``ldec_hif_rd``        ``svr_hrd_t``      valid only     Decoded line for a read tracker or a merge.
``ldec_hif_wr``        ``svr_hwr_t``      valid only     Host write line complete.
``*_csr_err``          ``svr_err_t``      valid only     Error report for the log, one per cycle per source.
=====================  =================  =============  ==========================================================

2.1 Tags and contexts
---------------------

Every downstream request carries a tag (``svr_tag_t``) naming its source and
index, and a 70-bit context that ``svr_msch`` returns unchanged. Host reads
and merges use ``svr_rdctx_t`` (class to decode, and for the compressed tier
the byte offset and beat). Host writes use ``svr_wrctx_t`` (the descriptor
line to poison on a write error, and the partition, region, page index and
line that the error log reports). ``svr_mdc`` uses the index for its MSHR or
write-back buffer entry.

2.2 Scheduler entries
---------------------

The read queue holds 208 entries and the write queue 64. Host-path reads may
hold at most 184 read entries, the ``ldec`` lane's range, and host writes at
most 44 write entries (``WrqHostMax``), so the other clients always find
their own entries. ``svr_hif`` dispatches a host write only with the write
credits it can need: one for a write to a bypass or compress-in-place
region, and two for a write to a tiered region, because a compressed-tier
line that crosses a beat boundary is written as two beats and takes two
scheduler entries. The credits are taken at the check stage of the
dispatcher if the partition's held credits stay within its ``wq_max`` and
the host total within 44. A partition whose ``wq_max`` is 1 may send a
tiered write alone, holding two entries, so that such a write never waits
forever.

A tiered write at the head of an allowed partition that fits the
partition's share but not the host total sets a flag for the next cycle.
While the flag is set, a one-credit write needs the host total to stay
within 43, which leaves a returned credit for the tiered write to pair
with. Otherwise one-credit writes of other partitions could take every
credit as it returns, and the total would never fall to 42. The flag
follows the blocked head, so it clears when that write is granted or
leaves the head, and one-credit writes keep 43 credits meanwhile.

Every scheduler entry of a host write returns its credit through
``msch_hif_wcredit`` when it is freed at its BRESP or merged into an older
queued write. ``svr_ldec`` returns the credits that the write's beats did
not take in ``ldec_hif_wr.credit`` (two for a tiered write without a data
access, one for a one-beat tiered write or a bypass or compress-in-place
write without a data access), and a NACK from ``svr_mdc`` returns every
credit the write took. A held credit is therefore returned exactly once, and
one partition's writes never hold the host path at the ``svr_msch`` input.

2.3 Placement outside tiered regions
------------------------------------

The modify slot (``svr_plc``) decides per operation as follows. Tiered
pages are placed as section 6 describes.

=================  ==================  ===========================================================
Region mode        Operation           Placement
=================  ==================  ===========================================================
bypass             any                 ``PlaceBypass``, class 8, no descriptor lookup
compress in place  write               class of the line updated; ``PlaceHome`` with the new class,
                                       or ``PlaceNone`` for class 0
compress in place  read, merge         ``PlaceHome`` with the current class, ``PlaceNone`` for 0
any managed        any, page poisoned  ``PlaceNone``, SLVERR, no update
any managed        any, fill error     ``PlaceNone``, SLVERR, no update
=================  ==================  ===========================================================

``svr_ldec`` issues a home-slot access as one 32-byte narrow transfer for
classes 1 to 4 and one full beat for classes 5 to 8, at the line's home
address. A narrow write carries strobes on bytes 0 to 31 only.

2.4 Compressor handshake
------------------------

``svr_lcmp`` holds up to four operations, one in each of its three stages
and one in a skid register behind stage 3. The ready to ``svr_hif`` is a
register. It is set for the next cycle when fewer than four of these slots
will be full, so the ready of ``svr_mdc`` never reaches ``svr_hif`` in the
same cycle. A stage moves forward whenever the slot ahead of it is free or
is emptied in that cycle. An operation in stage 3 that the descriptor cache
does not take moves into the skid register, and the skid register is
offered first.

While the cache is ready, an operation leaves three cycles after it is
accepted and one leaves every cycle. After a stall, the four held
operations cover the four cycles until a newly accepted one reaches stage
3, so every cycle in which the cache is ready carries an operation as long
as ``svr_hif`` offers one.

The store buffer write of a write is presented once, in the first cycle the
write is offered on ``lcmp_mdc``, because its valid may not depend on the
cache's ready. It can precede the handshake by any number of cycles.
``svr_ldec`` reads the entry only after the placement of that write leaves
``svr_mdc``, and a write tracker carries one write at a time, so no other
operation sees the early write. The copy engine takes the payload from
``lcmp_ldec_store`` together with the operation, which stays stable while
the operation waits.

3 Storage
=========

RAMs over 4,096 bits sit behind ``svr_ram_1p`` (ASAP7 fakeram, one port, no
write mask) and ``svr_ram_1r1w`` (ASAP7 fakeregfile). Both have one cycle of
read latency. Read-during-write to one address of ``svr_ram_1r1w`` returns
the old data, and callers that need the new data forward it themselves.

4 Scheduler
===========

``svr_msch`` keeps every downstream request in a read queue of 208 entries
or a write queue of 64 entries, chooses one command per cycle for the memory
port and returns every response on the ``msch_rd`` or ``msch_wr``
broadcast. Read IDs are read-queue entries and write IDs 0 to 63 are
write-queue entries. The destination writes of a copy engine leave their
entry at the W handshake and use the engine's own write ID (64 plus the
engine). Tags and contexts are returned unchanged.

4.1 Clients and entries
-----------------------

Each client has its own lane and owns a fixed range of entries, so a client
never waits for another client's entries. The ``ldec`` lane has an
acceptance port of its own, and the other four lanes take turns at a second
port (section 4.2). The following table gives the ranges.

=========  ==============  ===============  ==============================================
Client     Read entries    Write entries    Notes
=========  ==============  ===============  ==============================================
``ldec``   0 to 183        0 to 47          host reads 0 to 87, then 32 copy reads per
                                            engine: tier engine 88 to 119, repack engines
                                            120 to 151 and 152 to 183. Host writes hold
                                            credits and merge
``mdc``    184 to 199      48 to 55         descriptor fills and write-backs
``alloc``  200 to 203      56 to 57         free-list stack fills and spills
``tier``   204 to 207      58 to 60         sweep ring and copy destination writes
``rpk``    none            61 to 63         copy destination writes of both repack
                                            engines
=========  ==============  ===============  ==============================================

The depths and ranges are ``svr_pkg`` parameters (``WrqDepth``,
``RdqHostMax``, ``RdqEngNum``, ``WrqTierNum`` and the others). The read
queue depth ``RdqDepth`` is the sum of the client ranges, with one lane of
``RdqEngNum`` entries per copy engine (``NumEng``), and the read ID width
``MemRidW`` follows from it. A queue depth need not be a power of two or a
multiple of 16. The select pads its last 16-entry group with empty entries.
The AXI IDs must be at least as wide as the entry index, with the engine
write IDs above the write entries, and elaboration stops otherwise.

A copy read (tag source ``SrcCopyRd``) takes an entry of its engine's lane
in the ``ldec`` range, and never a host read entry. The engine is the field
in the top ``EngW`` bits of the ``CopyIdxW``-bit copy index of the tag.
Each engine keeps at most ``RdqEngNum`` copy reads in flight, so its lane
always has an entry, and the checker asserts that a copy read always
finds one. The engine lanes hold a write entry only until the W handshake
of a destination write (section 4.5), so three entries each cover the
writes still queued.

Every lane's ready is a flop with an asynchronous reset, so no lane input
reaches a ready in the same cycle. Ready is low in reset and in the first
cycle after it. Because ready is set before the request is seen, it looks a
cycle ahead at the entries that the request may take. A refused request is
held unchanged, so while it waits, ready looks at the entries of its own
type only. Any other request may be of each type that its lane sends, and
ready then requires a free entry of every one of them, as the following
table gives.

=========  ==========================================================================
Lane       Free in the next cycle for the ready of a new request
=========  ==========================================================================
``ldec``   a host read entry
``mdc``    a read entry and a write entry of the range
``alloc``  a read entry and a write entry of the range
``tier``   a read entry and a write entry of the range, and room for a destination
           write of the tier engine
``rpk``    a write entry of the range, and room for a destination write of each
           repack engine
=========  ==========================================================================

The ``ldec`` lane counts only its host read entries, because a host write
always finds an entry (``svr_hif`` sends it only with a credit) and each
engine keeps at most ``RdqEngNum`` copy reads in flight. A request that
meets a full range of another type is refused in its first cycle and taken
in the next one if its own entry is free. A destination write also waits
while its engine has ``EngPostMax`` writes open (section 4.5). The ``rpk``
lane has no read entries and must never present a read.

The other four lanes share the second port, which one of them owns at a
time, and only the owner's ready can be high. The owner for the next cycle
is chosen round-robin among the lanes left waiting with an entry of their
own type free, and otherwise stays, so a lane that streams alone keeps the
port. A waiting request stays valid and its entries only free up, so the
new owner is taken in its first cycle. A request therefore waits at most 4
cycles for the port and never for another client's entries. The checker
asserts that every accepted request finds an entry of its type, that an
owner chosen for a waiting lane is accepted in the next cycle, and that a
request refused twice in a row lacks its own entry or the port.

Every lane has the four ports below, with ``<client>`` one of ``ldec``,
``mdc``, ``alloc``, ``tier`` and ``rpk``.

===========================  =========  ===============  ======================================
Port                         Direction  Type             Meaning
===========================  =========  ===============  ======================================
``<client>_msch_valid_i``    in         ``logic``        request valid
``<client>_msch_ready_o``    out        ``logic``        request accepted when both are high
``<client>_msch_req_i``      in         ``svr_dreq_t``   line address, write, narrow, tag,
                                                         context, priority, partition
``<client>_msch_wdata_i``    in         ``svr_wdata_t``  write data and strobes
===========================  =========  ===============  ======================================

Write data is kept in one store per port, so both ports can write in every
cycle. The host store (64 words of 576 bits) is written in E3 and the store
of the shared port (32 words) at acceptance, both ``svr_ram_1r1w``
instances. Tags and contexts are kept per port in ``svr_ram_1r1w`` instances
as well. Those of reads are read once, when the read completes. Those of
writes are read at the BRESP and, for the host store, for a merge, or, for
the shared store, at the W handshake of a destination write, so each write
store has two copies.

A read entry keeps its line in a line store per port (``svr_ram_1r1w``,
128 and 32 words of 30 bits) and only the 16-bit fold of section 4.2 in
flops. A write entry keeps its line in flops for the exact compare, and a
copy in a line store per port (64 and 32 words), written for a new entry
only, because a merge keeps the line of its target. Each line store is
read at its queue's launch candidate in every cycle, so the launch
decision does not reach a RAM enable. ARADDR and AWADDR are driven from
the word read for a launch in the next cycle, when the valid rises, and
from a holding register after that.

4.2 Enqueue pipeline
--------------------

Each port accepts one request per cycle, so at most two requests enter in
a cycle, against one command launched. The stages are as follows.

=====  ==================================================================================
Stage  Work
=====  ==================================================================================
E0     Handshake. The request takes the next free entry of its client and type. A write
       of a lane other than ``ldec`` stores its line at once.
E1     The line address of each port is compared with the 208 read and 64 write
       entries, and with the requests of both ports in E1 and E2. The index of the
       newest write of the line is encoded, and bank and row are extracted.
E2     Hazards are resolved and the entry is committed. A merge reads the older line.
E3     A host line, or the merged line, is written to the host store.
=====  ==================================================================================

Requests of one cycle are ordered by port, the ``ldec`` request first, and
the order of acceptance is the order that every ordering rule below refers
to. A committed entry can be selected in the
cycle after E2, so an uncontended read reaches ARVALID 5 cycles after its
handshake.

The write-queue compare is exact. The read-queue compare uses a 16-bit fold
of the line address (the low 16 bits exclusive-or the upper 14), because
only a write uses it, to wait for older reads of its line. A false match
delays that write and is otherwise harmless.

4.3 Ordering and forwarding
---------------------------

All rules apply per 64-byte DRAM line. Every write entry that is the newest
queued write of its line carries a newest flag, and the compare in E1 finds
at most one such write. A read that finds it is handled as follows.

========================================  ==========================================================
Newest write of the line                  Read
========================================  ==========================================================
none                                      issued normally
queued, strobes cover the bytes read      answered from the write store, no DRAM access
(bytes 0 to 31 narrow, 0 to 63 full)
queued, strobes do not cover              waits for the write's BRESP, and the write becomes urgent
queued and aged, strobes cover            waits for the write's BRESP
already issued                            waits for the write's BRESP
========================================  ==========================================================

An aged write takes no further forwarded reads, so that a stream of reads
to its line cannot hold it back. Forwarded reads take the write store in
round-robin order of their entries. The round-robin choice is registered,
so a forwarded read reads the store 2 cycles after its commit at the
earliest, and the next choice is ready when it does.

Coverage is tracked per 32-byte half. After a merge it is the union of the
halves either write covered until the merged strobes are written in E3, so
a read in that window may wait for the BRESP instead of being forwarded. A
write waits for the BRESP of the newest older write of its line and for
every older read of that line still queued. The reads are counted in E2,
and each read names the first later write that counts it, so a write needs
only its counter to reach zero. An urgent write makes the older write it
waits for urgent too. A write with a forwarded read pending is not issued
until that read has taken its data. A write that is not aged is also not
issued in a cycle in which a read of its line is in E2, because E2 sees a
launch only through the issued flags of the next cycle. The forwarded-read
counts and urgent marks decided in E2 reach the write entries one cycle
later, and a count still on its way holds its write back and prevents a
merge like a pending forwarded read.

Only host writes merge (lane ``ldec``, tag source ``SrcHostWr``). A host
write merges into the newest write of its line when that write is a host
write that is still queued, not urgent, has no forwarded read pending, no
read of the line is queued after it, the merged-response FIFO has room,
and the shared port has no request for the line in the same E2 cycle.
The newer bytes replace the older ones by strobes, and the entry takes the
newer tag, context and priority. The older write is answered at the merge:
its tag and context enter a 4-entry FIFO and leave on ``msch_wr`` with
``RespOkay`` in the next cycle without a BRESP, at the earliest 2 cycles
after the merge. Its bytes are then held by the newer write, so a later
read of the line sees them, and a BRESP error of the merged write is
reported with the newer tag only. The merging write's own entry and its
credit are returned at once, and the merged entry's credit returns at its
BRESP, so every host write returns exactly one credit and gets exactly one
response. A merge holds the host store's read port in its E2 cycle. When
that kept a launch or a forward off the port, the next host write does not
merge and takes an entry of its own, so a stream of merging writes cannot
hold the port.

4.4 Selection
-------------

Each queue feeds a two-stage select. The order is the level first and then
the lowest entry. Stage 1 finds the two lowest eligible entries of every
group of 16 entries at every level, merges these groups in a balanced tree,
and registers the first two entries in that order. Stage 2 takes the first,
or the second when the first was launched in the previous cycle, so the
launch path holds no search. Every entry keeps three row bits
(``svr_msch_rows``): its row is the open row of its bank, its row-hit hint
for the select, and its row was opened by the launch two cycles back. They
are set at commit from the open-row table and updated by the one compare of
each entry with the row opened by every launch, so the launch choice reads
single bits of its candidates and never their bank or row. The following
table lists the levels from highest to lowest.

=====  ======================================================================
Level  Entries
=====  ======================================================================
0      urgent writes
1      ``PrioShare`` hitting the last row issued to their bank
2      ``PrioShare``
3      ``PrioExcess`` of the partition holding the turn, hitting the last row
       issued to their bank
4      ``PrioExcess`` of the partition holding the turn
5      ``PrioExcess`` of the other partitions
6      ``PrioBg`` hitting the last row issued to their bank
7      ``PrioBg``
=====  ======================================================================

Excess entries are served round-robin by partition (``svr_msch_excess``,
one per queue). A counter per partition holds its excess entries that have
not issued, counted up at commit and down at launch or forward (and moved by
a merge that changes a write's priority), and the checker asserts that it
equals the queue contents. The turn goes to the first partition with a
nonzero count at or after a pointer.
An excess launch moves the pointer to the partition after the one
launched. The turn is registered, so it reaches the select two cycles after
the launch, and a partition may launch up to three excess entries in a row
while another waits. Arrival order plays no part between partitions.

An entry is aged ``age_max`` cycles after its commit. Each client has a FIFO
of its aged entries per queue. With ``age_max`` held, a client commits at
most one entry per cycle, so its entries age one per cycle and enter its
FIFO in commit order. The oldest head among the client FIFOs moves to an
old slot, which offers it ahead of the select. The slot is refilled in the
cycle its entry launches, so aged entries can launch back to back, oldest
first. An aged entry may still launch through the select, and it is then
dropped from its FIFO when it reaches the head. Such stale words can fill a
FIFO, and an entry is then marked aged only when its FIFO has room again,
so every aged entry is held in its FIFO or in the old slot. Both queues use
one block for their FIFOs and old slot (``svr_msch_age``), and its checker
asserts this rule. ``age_max`` must be written only while the queues
are empty, because a change under traffic can age several entries of one
client in one cycle, and those enter the FIFO lowest entry first.

The two beats of a compressed-tier line arrive as consecutive ``ldec``
reads whose context has ``two_beat`` set, the second with ``second`` set.
The second beat is linked to its first in E2 and is not eligible until the
first launches. It is then offered ahead of every other candidate in the
next cycle, so the beats issue in consecutive cycles unless the AR channel
stalls, a forwarded line blocks reads, or the run cap holds the second. A
second beat that arrives later than the cycle after its first, or whose
first is forwarded, is scheduled as an ordinary read.

A run is counted per bank over consecutive launches to one row. When a
launch brings a run to ``run_max``, the other rows of that bank count as
hits and the capped row as a miss. This reaches the select three cycles
later, so in the two cycles after such a launch a launch to the capped row
is held back, through the per-entry bit of the launch two cycles back and
the compare with the row just opened. A run therefore goes past ``run_max`` only when no other row
of its bank has an eligible entry at the same or a higher level, or when an
aged entry extends it. Bank and row are the fields at ``bank_lsb`` (5 bits)
and ``row_lsb`` (``row_bits`` bits) of the DRAM byte address. Entries and
the open-row table keep the row as an 8-bit fold (row bit *b* goes to key
bit *b* mod 8), so two rows of one bank that fold alike count as one row
for runs, hits and caps. This changes only the order of issue.

One command is launched per cycle, in this order: the second beat of a
two-beat line, an urgent write, an aged read, an aged write, a write while
draining, a read, and a write when no read is waiting. Draining starts when
the queued (not yet issued) writes reach ``wq_high`` and stops when they
fall to ``wq_low``. While draining, a read other than an aged one is
launched only in a cycle where no write can be. A stream of reads issues
one read per cycle, and a drain issues one write per cycle. Each W beat is
offered in launch order as soon as its data is read, and it never waits for
AWREADY. ``msch_csr_beat`` reports every launched command with its write
flag, size, partition and priority (``msch_csr_beat_prio_o``).

4.5 Posted destination writes
-----------------------------

A write of the ``tier`` lane with tag source ``SrcTier``, or of the ``rpk``
lane with ``SrcRpk``, is a destination write of a page move. The ``rpk``
lane carries both repack engines. On either lane the engine of a
destination write is the engine field of its tag, which the entry keeps.
The ring writes of the ``tier`` lane (``SrcRing``) carry no engine and are
ordinary writes. A destination write is queued,
ordered and launched like any write, but its AWID is 64 plus its engine
(64 for the tier engine, 65 and 66 for the repack engines), and its entry
is freed one cycle after its W handshake. Its tag and context then enter an answer FIFO of its engine
(``svr_msch_post``, ``EngPostMax`` words), and each B on that ID pops the
head and leaves on ``msch_wr`` with its response, 2 cycles after the B like
every write response. The tag and context words sit in a 32-word
``svr_ram_1r1w`` per engine, read one cycle ahead at the next head. A
counter per engine holds the destination writes accepted and not yet
answered on ``msch_wr``, and the engine's lane refuses a destination write
while it holds ``EngPostMax``, so the FIFO never overflows whatever the
engine does. The checker asserts both bounds.

A destination write never merges, because only host writes merge. The
ordering rule of section 4.3 still holds across the posted writes: a write
is issued only after the B of every older write to its line. A write that
waits for a destination write is moved, when that write leaves its entry,
to wait for its engine's answers up to that write. For this the FIFO
pointers carry a wrap bit, and a waiting write keeps, per engine, a wait
bit and a mark (the FIFO tail after the write it follows). The wait ends
when the head reaches the mark. A destination write that arrives after the
older write of its line has left its entry finds it in two ways. The
shared port compares its line in E1 with a 16-bit fold of every
unanswered destination line of every engine, and a match makes the write
wait for that engine's current tail. A write that left its entry between
E1 and E2 is caught in E2 through its posted flag. A false fold match only
delays a destination write.

No other lane compares with the answer FIFOs, because no read or other
write reaches a destination line while a write to it is unanswered: an
engine commits or aborts only after all its answers, and its storage is
handed on only after that. The checker asserts that no read waits for or
is forwarded from a destination write, and that no write launches while an
older write to its line, posted or not, is unanswered.

4.6 Returns and credits
-----------------------

R and B are always accepted. A read return appears on ``msch_rd`` 2 cycles
after its R beat and a write response on ``msch_wr`` 2 cycles after its B.
A forwarded line takes a cycle in which no R beat returns. If it waits 8
cycles, reads stop issuing until it has left. The response of a merged
write takes a cycle in which no B returns. A host write credit returns on
``msch_hif_wcredit`` 3 cycles after the BRESP that frees the entry, or 4
cycles after the handshake of a write that merged. Credits of one cycle are
counted per partition and sent one per cycle.

4.7 Completion bound
--------------------

Let *k* be the number of cycles per command that the memory port accepts,
counting the cycles lost to run-cap holds, and *D* the memory's answer
time, latency plus bank conflict plus 128 cycles of return queueing. An
entry is aged ``age_max`` cycles after its commit, which is 2 cycles after
its handshake, and reaches the old slot behind every older aged entry.
Aged entries wait only for older entries, which are aged before them, so
the oldest aged entry can always launch. Ahead of an aged entry launch at
most the older aged entries and the urgent writes and second beats that
go before them, all among the 199 other entries held at once. A request
committed after it can age only ``age_max`` cycles later, so for
``age_max`` of at least 200·*k* a request that meets no earlier request to
its line completes within T = ``age_max`` + 200·*k* + *D* + 32 cycles of
its handshake. A request that finds *n* earlier requests to its line still
open completes within (*n* + 1)·T. The unit testbench checks this bound on
every response of every test.

5 Descriptor Cache
==================

``svr_mdc`` holds 1,024 descriptors in 128 sets of 8 ways. The set is
``desc_line[6:0]`` and the tag ``desc_line[29:7]``. Hits continue under
misses, and every operation, host or internal, passes one in-order pipeline
at one per cycle. The following table lists its storage.

======================  ==============================  =====================================
Storage                 Size                            Implementation
======================  ==============================  =====================================
Tags                    128 x (8 x 23)                  ``svr_ram_1p``, whole-row writes
Descriptor banks        4 x 256 x 512                   ``svr_ram_1p``, bank b holds ways 2b
                                                        and 2b+1
State bits              4 x 128 x 8                     flops (valid, pending, dirty, pinned)
Pseudo-LRU              128 x 7                         flops
Update buffer           16 x (512 + 14)                 flops
Layout words            4 x 256 x 14                    ``svr_ram_1p`` beside each bank
Write-back buffer       8 x 512                         ``svr_ram_1r1w``
MSHR wait queues        16 x 4 operations               ``svr_ram_1r1w``
Fill data               16 x 512                        ``svr_ram_1r1w``
Output FIFO             8 ``svr_mop_t``                 ``svr_fifo``
======================  ==============================  =====================================

The unit is split into the modules of the following table.

==================  ==========================================================
Module              Contents
==================  ==========================================================
``svr_mdc``         top level, stage registers, free and output FIFOs
``svr_mdc_issue``   S0 source choice, hold-off for output, update-buffer and
                    free room, engine and internal turn
``svr_mdc_tag``     tag RAM, state bits, pseudo-LRU, victim choice
``svr_mdc_hit``     S2 compares and decision, hotness sampling counter
``svr_mdc_data``    descriptor banks, layout words, update buffer
``svr_mdc_mshr``    MSHRs, wait queues, fill data, replay engine
``svr_mdc_resv``    refused trackers and the MSHR reservation
``svr_mdc_wb``      write-back buffer, downstream request port
``svr_mdc_int``     walk, page clear, poison and write-back error sources
``svr_mdc_lock``    engine operation queues and page lock slots
``svr_mdc_mod``     modify slot around ``svr_plc``, its frees, appends,
                    promotion, repack and force requests
``svr_plc``         placement decision
``svr_mdc_pkg``     sizes, pipeline operation and hit-stage result types
==================  ==========================================================

5.1 Pipeline
------------

The following table gives the stages. An operation accepted from
``svr_lcmp`` in cycle *t* that hits is pushed into the output FIFO at the
end of cycle *t* + 5 and offered to ``svr_ldec`` in cycle *t* + 6.

=====  ===================================================================
Stage  Work
=====  ===================================================================
S0     Issue from the replay engine, the engine queues, the internal
       sources or ``svr_lcmp``; tag read
S1     Tag RAM output and the state bits of the set registered, with the
       tag write and state update of the cycle merged in
S2     Hit stage: 8-way compare, victim choice, MSHR and write-back buffer
       compares, NACK, state updates
S3     Bank read of the way, skipped when the update buffer holds it
S4     Bank output registered; final update-buffer compare; install data
       read
M      Modify slot (``svr_plc``, lock slots), update-buffer write,
       write-back copy, output FIFO push, NACK
=====  ===================================================================

The stages behind S0 never stall. Issue is held instead in three cases: the
output FIFO could not take every operation in flight, the update buffer
could not take one more new descriptor, or a tag write (a miss two cycles
earlier) holds the tag RAM port. ``lcmp_mdc_ready_o`` depends on registers
only. The replay engine has priority. The engines and the internal
operations take turns among themselves and alternate with host operations,
so the host stream runs at one operation per cycle while they are idle.
Every NACK, including a refusal for an MSHR or a way in S2, leaves from the
modify slot one cycle after it, so NACKs and placements of one descriptor
are made in order.

The 8-way tag compare, the MSHR compare (MSHR set and way against the hit
way) and the write-back buffer compare are all made in S2. The victim
choice reads only the registered state bits, so it runs beside the
compare. Whether the tag write of a cycle hits the set in S2 is registered
a cycle early, and the results of internal operations are registered
before they move their queues. The bank output is registered before the
modify slot.

5.2 Update buffer
-----------------

Every descriptor change (host write, hotness count, engine operation,
poison, clear, install) is written to the 16-entry update buffer in the
modify slot, together with its layout word (section 6.3). An entry is
drained to its bank in a cycle in which S3 does not read that bank, one
entry per cycle. There is at most one entry per descriptor, so successive
updates merge. Forwarding follows three rules:

- S2 compares the descriptor with the buffer. A match skips the bank read,
  and the entry is then held until the operation reaches the modify slot.
- S4 compares again. The modify slot uses the matched entry, or the entry
  written by the operation just ahead when it is the same descriptor, or
  else the registered bank data.
- Only clean, unheld entries are reused. A drain precedes the reuse by at
  least one cycle and never coincides with a read of its bank, so an
  operation that read the bank before the drain always finds the entry.

Issue is held when the reusable entries do not cover every operation in S1
and S2, every write behind S2 that does not hold its own entry, and the
operation being issued. The issue rates are given in section 6.7.

5.3 Misses
----------

A miss takes an MSHR and a way chosen by pseudo-LRU among the ways that are
neither pending nor pinned, preferring an invalid way. The tag is written at
once and the way is marked pending, so a later operation on the same
descriptor matches the pending way and joins the wait queue of its MSHR.
A dirty victim is read through the same pipeline and copied into a
write-back buffer entry. The fill is a full-beat read with tag
``SrcMdcFill`` and index MSHR. If the newest write-back buffer entry holds
the line, no read is sent and the entry is installed instead. Fills are
sent round robin over the MSHRs, so a fill waits for at most 15 others
(``a_fill_turn``). A fixed order would let low MSHRs, refilled as soon as
they are released, hold a high one back while the downstream is busy.

When the data is present, the replay engine issues an install operation and
then the waiting operations in order, one MSHR at a time. Filled MSHRs are
taken round robin, so a filled MSHR waits for at most 15 other MSHRs to
replay (``svr_mdc_mshr_chk`` asserts this). Under a steady miss stream the
replay engine is the bottleneck and a released MSHR is refilled at once,
which is why a fixed order is not used. The MSHR is released, and
``mdc_hif_wake_o`` pulses, when its last waiting operation passes S2. A host operation is refused (``mdc_hif_nack``) in these cases:

- its partition holds ``mshr_max`` MSHRs, or no MSHR is free;
- the wait queue of its MSHR holds 4 operations;
- every way of the set is pending or pinned;
- the victim is dirty and no write-back buffer entry is free.

Internal operations are retried in the same cases instead.

A host operation refused only for want of an MSHR or of its partition's
quota (the victim and the write-back buffer would allow the miss) marks its
tracker as waiting in ``svr_mdc_resv``. One waiting tracker at a time holds
a reservation, chosen round robin over the 192 read and write trackers.
While it is held, another operation may take the last free MSHR only if
the reserved tracker's partition is at its quota, and another operation of
that partition may take its last quota slot never. The partition of the
reserved tracker is read from a register array in the cycle after the
choice, and until then every partition is treated as the reserved one.
A region commit or a partition change can move the tracker's region to
another partition while it waits. The reserved partition is therefore
loaded again from every later refusal of the reserved tracker, and it is
always the partition of the tracker's latest refusal (``a_resv_part`` in
``svr_mdc_resv_chk``, ``make test-mdc_resv_move``). The reservation flag
reaches S2 through a 192-to-1 selection of the waiting flags and is not
registered, because that path has 943.6 ps of setup slack against 518.4 ps
for the worst path of the unit (``make synth-unit UNIT=mdc``).
The tracker stops waiting, and the reservation ends, when its next request
passes S2 in any other way. A tracker that does not come back, such as one
that ``svr_hif`` holds for a region hold, loses the reservation after 1,280
cycles (``MdcResvLapse``) in which an MSHR and a quota slot of its partition
were free. That is longer than the retry timer of ``svr_hif`` and its
dispatch, so a parked tracker is back before then. The tracker waits again
at its next refusal (``make test-mdc_resv_lapse``). If the reserved tracker is refused again with
its partition below its quota and an MSHR is released before its NACK
leaves, ``mdc_hif_wake_o`` pulses with the NACK, because the release pulse
reached ``svr_hif`` before the tracker was parked. A refusal for the quota
waits for a release of the partition's own MSHRs instead, so that the
tracker is not retried in a loop. ``svr_mdc_resv_chk`` asserts that a waiting tracker is passed by
at most 191 reservations, and ``svr_mdc_cache_chk`` that no other operation
takes what is reserved. ``make test-mdc_nack_order`` refuses reads under a
steady miss stream and retries the youngest first, and no read waits more
than the bound of that test from its first refusal to its output.
A fill answered with an error installs nothing. Every waiting operation is
answered with ``RespSlverr``, ``PlaceNone`` and ``ErrDescFill``, the way
is freed, and ``ErrDescFill`` is logged once.

5.4 Write-back buffer
---------------------

An entry is written with tag ``SrcMdcWb``, index entry, all strobes, and is
held until its response. Entries of one line are sent in the order they were
taken, whatever their index. An entry stays readable by later misses until it
is answered ``OKAY``. On an error the descriptor is pinned, with its dirty
bit set, where it is cached, or installed again from the entry. A pinned way
is never chosen as a victim and never written back by a walk, so the
descriptor is never read again from DRAM. A page clear releases the pin.
When every way of the set is already pinned, the descriptor stays in its
entry, which is retried and not reused, and a miss on it is refused until a
page clear releases a way. ``ErrDescWb`` is logged once per failed write,
when the error first reaches the hit stage.

5.5 Internal operations
-----------------------

Internal operations are issued one at a time, in this priority:
write-back errors, poison, page clear, walk.

- Walk: while ``csr_mdc_walk_req_i`` is high, one operation per set finds
  the first valid, unpinned way whose line lies in [lo, hi] and is dirty
  (or, with ``csr_mdc_walk_inval_i``, any such way). It writes it back and
  invalidates it when asked, and repeats the set until every way found by
  its first look is done. Ways dirtied after that look stay dirty, so a
  write stream to one set cannot hold the walk.
  ``mdc_csr_walk_done_o`` pulses once every set is passed and every walk
  write-back is answered. The next walk starts after the request drops.
- Page clear: in a compress-in-place region the descriptor becomes all
  zeros and dirty. A miss takes a way without a fill, and a clear of a
  pending descriptor is retried until the fill is done.
  ``mdc_csr_clear_done_o`` pulses in the cycle after the modify slot
  applies it. A clear in a tiered region is described in section 6.5.
- Poison: an ``msch_wr`` error with source ``SrcHostWr`` is queued (64
  entries, more than the 56 host writes that can be outstanding). With
  ``managed`` set, the descriptor's poison bit is set. A poison that misses
  only starts the fetch and is retried until it hits, so a failed fetch
  does not lose it. ``ErrHostWr`` is logged once, when the poison is
  applied or dropped, or at once without ``managed``.

A poison or a clear that cannot be applied gives up within a bounded
number of retries, and write-back errors are offered round robin (section
6.6).

The following table lists the logged errors. Only one is logged per cycle.

============  ====================================  ===========================
Code          When                                  Address
============  ====================================  ===========================
ErrDescFill   failed fill, at its install           descriptor DRAM address
ErrDescWb     failed write-back, first hit stage    descriptor DRAM address
ErrHostWr     host write error, when handled        region-relative address of
                                                    the line (page and line of
                                                    the write context), and
                                                    partition and region of the
                                                    context
============  ====================================  ===========================

A page clear that gives up is not logged here. ``mdc_csr_clear_fail_o``
makes ``svr_csr`` log it as a command error.

5.6 Tiered mode
---------------

Placement of tiered pages, the page-move operations of the copy engines
and their lock slots, and the page clear of tiered pages are described in
section 6.

.. include:: mdc_tiered.rst

7 Tiered-Mode Units
===================

The allocator, the copy engines with repack, the tiering unit and the
regulator each have a document of their own. The following table lists
them.

==================  ===================  ==================================================
Unit                Document             Contents
==================  ===================  ==================================================
``svr_alloc``       ``alloc.rst``        pools, stacks and top buffers, allocation rules,
                                         frame offers, sync, stack errors, bounds
``svr_copy``,       ``move.rst``         move sequence, line buffer and packer, recopy,
``svr_rpk``                              commit, fence and deferred free, repack slots
``svr_tier``        ``tier.rst``         sweep rings, clock sweep, lap rule, promotion queue
``svr_qos``         ``qos.rst``          token buckets, grant classes, background charge
==================  ===================  ==================================================

8 Read Latency
==============

A bypass read that meets no queue takes the path below from its AR
handshake to its R beat, at 80 cycles of downstream latency. Cycle 0 is
the AR handshake. The host-port figures are measured by ``make
test-hif_perf``, the decompressor's by ``make test-ldec_home``, and the
descriptor cache's and scheduler's figures are those of sections 5.1, 4.2
and 4.6. The following table gives the stages in order.

=====  ======================================  ====================================================
Cycle  Event                                   Reason for the register
=====  ======================================  ====================================================
0      AR handshake into the input buffer      ARREADY comes from a register
1      region and burst checks on the buffer   16 range compares of the page number
       head, splitter loaded
2      line leaves the splitter, its tracker   the tracker limit is checked against registered
       is granted and the line ordered         counts
3      hazard compare stage                    the line is compared with every tail of the
                                               hazard table (384 comparators)
4      link stage                              the match vectors are registered before the link
5      offered to the dispatcher and granted   a tracker with nothing to wait for passes its
                                               empty ready list
6      fetch stage                             the tracker's line and region are read from RAM
7      check and translate stage               hold, range and credit checks, DRAM address add
8      ``hif_lcmp`` valid                      unit output register
11     ``lcmp_mdc`` valid                      three compressor stages, which reads also pass to
                                               keep one stream into the descriptor cache
17     ``mdc_ldec`` valid                      descriptor cache stages S0 to S4 and the modify
                                               slot (section 5.1), taken by bypass reads as well
20     ``ldec_msch`` handshake                 locate stages 1 to 3: group sums, byte offset and
                                               beat address, issue
25     ARVALID on the memory port              enqueue E0 to E2 and the two-stage select
                                               (section 4.2)
105    R beat on the memory port               downstream latency
107    ``msch_rd`` valid                       return registers of the scheduler (section 4.6)
111    ``ldec_hif_rd`` valid                   return register, decode stages 1 and 2 and the
                                               output register of ``svr_ldec``
113    RVALID                                  the line is written to the reorder buffer and read
                                               back into the R output register
=====  ======================================  ====================================================

The stages add up to 113 cycles. ``make test-tb_throughput`` measures 114
cycles from AR to the first R beat at least, and 128.9 cycles on average
with every tracker busy. The extra cycle was not placed in the table,
because no top-level trace of a single read was taken.

A line leaves on R as soon as its data is in the reorder buffer. It no
longer waits for its retirement from the hazard table, which took one
more cycle and longer while an older operation of its line was still
held. Its tracker is released at the later of its R handshake and its
retirement. No other stage of ``svr_hif`` or ``svr_ldec`` was removed.
Each of them holds a compare, a RAM read or a unit boundary that a single
cycle at 2,222 ps does not also fit, and no timing run of these units
shows the margin to merge two of them.

The plan's budget of about 95 cycles is therefore missed by 19 cycles. At
114 cycles and one line per cycle, 114 trackers are busy, within the 128
that the host port holds.
