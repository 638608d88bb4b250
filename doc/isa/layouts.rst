Memory layouts
~~~~~~~~~~~~~~

These layouts are fixed by the hardware. Every multi-byte value is little
endian. FP16 and FP32 values are IEEE binary16 and binary32.

Slice words
^^^^^^^^^^^

A feature vector of ``C`` channels is kept as ``S = C / 32`` slices of 32
FP16 channels. One slice fills one 64-byte word, with channel ``c`` of the
slice at bytes ``2c`` and ``2c + 1``. The same slice word is the unit of the
sampling layout below and of most scratchpad tensors.

Sampling layout
^^^^^^^^^^^^^^^

A map that the sampler reads stays in system memory, split by pixel parity
into four quarter maps so that the four neighbours of any bilinear tap come
from four different quarter maps. For a map of ``W x H`` pixels:

* pixel ``(x, y)`` is in quarter map ``g = 2 (y mod 2) + (x mod 2)`` at
  quarter position ``qx = floor(x / 2)``, ``qy = floor(y / 2)``;
* ``QW = ceil(W / 2)``, ``QH = ceil(H / 2)``, ``QWL = ceil(QW / 4)`` and
  ``QHL = ceil(QH / 2)``;
* a line is 512 bytes and holds a block of 4 by 2 quarter pixels of one
  slice ``s``.

Line number and byte address of channel ``c`` of slice ``s`` are

  ``line = ((g S + s) QHL + floor(qy / 2)) QWL + floor(qx / 4)``

  ``MAP_BASE + VIEW_STRIDE v + 512 line + 64 (4 (qy mod 2) + (qx mod 4)) + 2 c``

for view ``v``. ``MAP_BASE`` and ``VIEW_STRIDE`` come from the BILINEAR
instruction. A line is what one tap-cache fill reads (one 16-beat burst).
Positions of a block that fall outside the quarter map are padding and are
never used for a tap inside the map. A DMA store with ``BLOCK`` writes them as
zero.

Gaussian records
^^^^^^^^^^^^^^^^

Records are numbered from 0 at job start, in the order the writer receives
them, which is program order of the EMIT operations. A record has one 64-byte
line at SH degree 0 and 1, two at degree 2 and three at degree 3 (``NL``
below), and record ``i`` is at ``REC_BASE + 64 NL i``.

.. list-table::
   :header-rows: 1

   * - Line
     - Bytes
     - Content
   * - 0
     - 0 to 11
     - position x, y, z (FP32)
   * - 0
     - 12 to 35
     - covariance s00, s01, s02, s11, s12, s22 (FP32)
   * - 0
     - 36 to 39
     - opacity (FP32)
   * - 0
     - 40 to 63
     - SH coefficients 0 to 11 (FP16)
   * - 1
     - 0 to 63
     - SH coefficients 12 to 43
   * - 2
     - 0 to 7
     - SH coefficients 44 to 47
   * - 2
     - 8 to 63
     - zero

SH coefficient ``j = 3 k + colour`` holds basis function ``k`` (0 to 15 in
band order, ``l`` from 0 to 3 and ``m`` from ``-l`` to ``l``) for colour r, g
or b (0, 1, 2). Coefficients ``j >= 3 (degree + 1)^2`` are written as zero.
The record line is the record bus ``BW_GREC_*`` in bit order, so line ``n``
holds bus bits ``512 n`` to ``512 n + 511``.

Tile table
^^^^^^^^^^

Tiles of side ``T`` are numbered in raster order, ``t = TX ty + tx`` with
``TX = ceil(W / T)``. Entry ``t`` is 8 bytes at ``TILE_TAB_BASE + 8 t``: the
index of the tile's first record (u32), then the number of records written
for the tile (u32).

Pixel table
^^^^^^^^^^^

Pixel slots are laid out tile by tile in tile raster order, and row-major
inside the tile clipped to the map. Pixel ``(x, y)`` of tile ``t`` with
top-left pixel ``(x0, y0)`` and clipped width ``wt`` has slot

  ``p = P(t) + wt (y - y0) + (x - x0)``

where ``P(t)`` is the number of pixels in tiles before ``t``. Entry ``p`` is
the u32 record index at ``PIX_TAB_BASE + 4 p``. It names the pixel's own
record, or the record of the representative that absorbed it.

Hyperplane table
^^^^^^^^^^^^^^^^

The table holds the ``K`` signature hyperplanes, each a vector of ``C`` FP16
values. Hyperplane ``k``, channel ``c`` is at byte offset ``2 (k C + c)``
from the start of the table image, and a table load (DMA with ``TABLE``)
writes table word ``w`` from image bytes ``32 w`` to ``32 w + 31``, so word
``w`` holds the 16 values at flat positions ``16 w`` to ``16 w + 15``. The
image is at most 512 words (``K = 32``, ``C = 256``).

Writer input
^^^^^^^^^^^^

The tile scheduler drives the writer with four kinds of items, and the writer
derives every address from them and from its own counters.

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields used
     - Effect
   * - ``RECORD``
     - ``rec``, ``pix``
     - writes record ``i`` (the record counter, then incremented) and sets
       pixel entry ``pix`` to ``i``
   * - ``ALIAS``
     - ``pix``, ``aux``
     - sets pixel entry ``pix`` to ``F + aux``, where ``F`` is the first
       record index of the current tile
   * - ``TILE_END``
     - ``aux``
     - writes tile entry ``aux[15:0]`` as ``(F, i - F)`` and starts the next
       tile at ``F = i`` (bits [26:16] carry the tile's pixel count, which the
       writer does not use)
   * - ``FLUSH``
     - none
     - writes out everything held, then answers ``wr_flush_done`` once every
       write before it has its response

An ``ALIAS`` can name a representative that the tile has not written yet,
because its index is fixed by its position in the tile. ``wr_flush_resp`` is
the OR of the write responses since the previous FLUSH, so it is nonzero when
any of them was an error.

The writer merges these writes in 512-byte aligned blocks and sends a block as
one 16-beat burst once every byte of it has been written. A block that is
still partial when the writer needs its buffer, or at a FLUSH, goes out as a
burst over the beats that hold data, with strobes on the written bytes only.
