8.2 Descriptor
--------------

Every page of a compress-in-place or tiered region has one 64-byte
descriptor at DRAM address ``desc_base * 4096 + 64 * page_index``. Bit *n*
of the descriptor is bit *n mod 8* of byte *n / 8*. The following table
gives its fields.

==========  ===========  ==========================================================
Bits        Field        Meaning
==========  ===========  ==========================================================
4i+3:4i     cls[i]       size class of line i (i = 0..63), see the class table
256         tier         1: uncompressed tier, 0: compressed tier (tiered regions)
257         poison       page content lost after a downstream error
258         ring         the page is queued in its owner's sweep ring (tiered)
262:259     part         owning partition, set when storage is first allocated
266:263     hotness      saturating access counter
294:267     slot[k]      inflation slot k (k = 0..3) at bits 267+7k: bit 6 valid,
                         bits 5:0 line index
510:295     chunk[k]     chunk pointer k (k = 0..7) at bits 295+27k
511         reserved     written as zero
==========  ===========  ==========================================================

The all-zero descriptor is a compressed-tier page of 64 zero lines with no
storage, so software initializes descriptor arrays to zero. In a
compress-in-place region only ``cls`` and ``poison`` are used, and the other
fields are kept as read.

8.3 Size classes
----------------

A size class gives the stored size of a line in 8-byte steps.

=======  ============  =================================================
Class    Stored bytes  Form
=======  ============  =================================================
0        0             zero line, nothing stored
1        8             one repeated 8-byte value, no header
2 to 7   16 to 56      headed form, byte 0 names the form
8        64            raw line
9 to 15  \-            reserved
=======  ============  =================================================

8.4 Compression format
----------------------

A line is 64 bytes, ``b[0]`` to ``b[63]``. An element of size *k* bytes is
read little-endian: element *j* is ``b[k*j]`` (least significant) to
``b[k*j+k-1]``. The encoder produces the natural encoding of a line, which
is the first of the following that applies.

1. Every byte is zero: class 0, nothing stored.
2. The eight 8-byte elements are equal: class 1, the element stored in bytes
   0 to 7.
3. One of the six base-plus-delta forms below applies: the smallest class
   among those that apply, and among forms of equal class the first in the
   table.
4. Otherwise: class 8, the line stored raw.

A base-plus-delta form with base size *k* and delta size *d* splits the line
into *n* = 64/*k* elements *e[0..n-1]*. The base is *e[0]*, and the delta of
element *j* is *e[j] − e[0]* modulo 2^(8k). The form applies when the delta
of every element *j* = 1..n−1 lies in the signed range of *d* bytes, from
−2^(8d−1) to 2^(8d−1)−1, read as a signed *k*-byte number. The encoding is
the header byte, the base (*k* bytes, little-endian) and the deltas of
elements 1 to *n*−1 in order (*d* bytes each, little-endian two's
complement). The following table lists the forms.

======  ====  =====  =========  =========  =====
Header  Base  Delta  Elements   Bytes      Class
======  ====  =====  =========  =========  =====
0x01    8     1      8          16         2
0x02    8     2      8          23         3
0x03    8     4      8          37         5
0x04    4     1      16         20         3
0x05    4     2      16         35         5
0x06    2     1      32         34         5
======  ====  =====  =========  =========  =====

Two more header codes exist for the stored forms of the compressed tier
below: 0x08 names a zero line (the header byte alone) and 0x09 a repeated
value (the header byte and the 8-byte value in bytes 1 to 8). Every other
header value is reserved. The bytes of a stored line beyond its encoding, up
to the size of its class, are zero. A decoder reads a line from its class
alone: nothing at class 0, the repeated value at class 1, the raw bytes at
class 8, and at classes 2 to 7 the form named by the header. A line stored
at classes 2 to 7 whose header is reserved, or names a form longer than the
class, is a decode error.

8.5 Stored form at a layout class
---------------------------------

A compressed-tier line keeps the class of its layout until the page is
rewritten by a move, and a rewrite in place must use the stored form that
the layout class names. A line with natural class *c* can be stored at
layout class *L* when *c* ≤ *L*, as follows.

==============  ========================================================
Layout class    Stored form
==============  ========================================================
0               nothing (only a zero line fits)
1               the repeated value; a zero line is a repeated zero
2 to 7          natural class 0: header 0x08; natural class 1: header
                0x09 and the value; natural class 2 to *L*: the natural
                encoding
8               the raw line
==============  ========================================================

In a compress-in-place region the stored form is always the natural
encoding, because the descriptor takes the new class on every write.
