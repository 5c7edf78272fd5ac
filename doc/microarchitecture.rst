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
``lcmp_ldec_store``    ``svr_store_t``    valid only     Store buffer write at write-tracker index, presented in
                                                         the cycle the write leaves ``svr_lcmp``.
``mdc_ldec``           ``svr_mop_t``      valid/ready    Operation, placement, class to locate, response and the
                                                         descriptor after the update, in hit-stage order.
``mdc_hif_nack``       ``svr_nack_t``     valid only     Operation refused for an MSHR (quota or none free) and
                                                         removed from the pipeline.
``mdc_hif_wake``       pulse              none           An MSHR was released.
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
index, and a 32-bit context that ``svr_msch`` returns unchanged. Host reads
and merges use ``svr_rdctx_t`` (class to decode, and for the compressed tier
the byte offset and beat). Host writes use ``svr_wrctx_t`` (the descriptor
line to poison on a write error). ``svr_mdc`` uses the index for its MSHR or
write-back buffer entry.

2.2 Scheduler entries
---------------------

The read queue holds 128 entries and the write queue 64. Host-path reads may
hold at most 112 read entries, so 16 always remain for descriptor fills.
Host writes may hold at most 56 write entries, so 8 always remain for
descriptor write-backs. ``svr_hif`` dispatches a host write only with a
write credit of its partition: the partition's held entries must be below
its ``wq_max`` and the host total below 56. A credit returns through
``msch_hif_wcredit`` when the entry is freed at its BRESP or merged into an
older queued write, and through ``ldec_hif_wr.credit`` when the write needs
no data access. One partition's writes therefore never hold the host path
at the ``svr_msch`` input.

2.3 Placement in this release
-----------------------------

The modify slot (``svr_plc``) decides per operation:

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

3 Storage
=========

RAMs over 4,096 bits sit behind ``svr_ram_1p`` (ASAP7 fakeram, one port, no
write mask) and ``svr_ram_1r1w`` (ASAP7 fakeregfile). Both have one cycle of
read latency. Read-during-write to one address of ``svr_ram_1r1w`` returns
the old data, and callers that need the new data forward it themselves.
