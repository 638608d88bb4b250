Path selection
~~~~~~~~~~~~~~

The tile scheduler works on one tile at a time. PATH.BEGIN fixes the tile,
its probe set and its pixel queue. PATH.GATHER copies one batch of the queue
from the feature rows in the scratchpad into queue order. PATH.DECIDE picks the
tile path from the probe statistics, and PATH.EMIT converts one batch of
Gaussians and hands the records to the writer. The tile state set by BEGIN
holds until the next BEGIN, so GATHER, DECIDE and EMIT always refer to the
most recent tile. A nonzero reserved field of any of the four is an illegal
instruction, also when the operation is skipped, and the operation does
nothing else. The method follows "SCARF: A Scene-Adaptive Accelerator for
Generalizable 3D Gaussian Splatting Encoders" (section "Stage 3: SAES Adaptive
Materialization").

Tile geometry
^^^^^^^^^^^^^

The tile side is T = 2^LOG2T from the ``TILE`` register, and the map is
W x H pixels (``MAP_SIZE``). Tile (tx, ty) starts at x0 = tx T, y0 = ty T and is
clipped at the map border, so its width and height are

* w = min(T, W - x0)
* h = min(T, H - y0)

There are TX = ceil(W / T) tiles in a row. The tile index is t = ty TX + tx.
The pixel-table slot of pixel (x, y) of the tile is

  slot = ty T W + tx T h + (y - y0) w + (x - x0)

which is the number of pixels in the tiles before t in raster order plus the
pixel's row-major index within the clipped tile.

Probe set
^^^^^^^^^

The probe count is K_p(T) = 4 + ceil(2 log2(T / 4)), so a tile has
M = K_p(T) - 4 subgrid probes on top of its four corners.

.. list-table::
   :header-rows: 1

   * - T
     - K_p(T)
     - M
     - G
     - cells used, in order (i, j)
   * - 4
     - 4
     - 0
     - none
     - none
   * - 8
     - 6
     - 2
     - 2
     - (0, 0), (1, 1)
   * - 16
     - 8
     - 4
     - 2
     - (0, 0), (1, 1), (1, 0), (0, 1)
   * - 32
     - 10
     - 6
     - 3
     - (1, 1), (1, 0), (0, 1), (2, 1), (1, 2), (0, 0)

Candidate probes are listed in this order:

1. the corners of the clipped tile: top-left (x0, y0), top-right
   (x0 + w - 1, y0), bottom-left (x0, y0 + h - 1) and bottom-right
   (x0 + w - 1, y0 + h - 1);
2. one pixel for each used subgrid cell, in the order of the table.

The G x G subgrid covers the clipped tile. Cell (i, j) holds columns
x0 + a_i to x0 + a_{i+1} - 1 and rows y0 + b_j to y0 + b_{j+1} - 1, where
a_i = floor(i w / G) and b_j = floor(j h / G). Its probe is the pixel closest to
the cell centre, which is

  (x0 + floor((a_i + a_{i+1} - 1) / 2), y0 + floor((b_j + b_{j+1} - 1) / 2))

so a tie between two pixels goes to the lower column and the lower row. A cell
that is empty (a_{i+1} = a_i or b_{j+1} = b_j, which happens when w or h is
below G) gives no candidate.

A candidate equal to an earlier candidate is dropped. The probe set P is what
remains, in candidate order, and has between 1 and K_p(T) pixels. The queue is
P followed by every other pixel of the clipped tile in row-major order, so it
holds each of the w h pixels exactly once. Batch b is queue positions 64 b to
64 b + NPIX - 1.

PATH.BEGIN
^^^^^^^^^^

BEGIN (``OPC`` 0x10) takes the tile coordinates and builds the probe set. It
sets the tile path to Full, so an operation predicated on the path before the
tile's DECIDE runs as Full. It reads and writes no scratchpad range.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - instr 107:102
     - ``TX``
     - tile column, tx T must be below W
   * - instr 113:108
     - ``TY``
     - tile row, ty T must be below H
   * - instr 127:114
     - reserved
     - must be zero

A tile outside the map is an illegal instruction. A skipped BEGIN is not
checked against the map, only its reserved field. The tile path is Full from
START until the job's first BEGIN.

PATH.GATHER
^^^^^^^^^^^

GATHER (``OPC`` 0x11) writes batch ``BATCH`` of the queue in queue order into
the write range, together with the list of its pixel coordinates. The feature
rows come from ``RA``, which holds S = C/32 slice words per pixel (one word is
32 FP16 channels of one pixel, channel c at bytes 2c and 2c + 1) for a band of
consecutive rows of the clipped tile:

  RA word of (x, y, s) = RA_BASE + ((y - y0 - ROW0) w + (x - x0)) S + s

The band holds rows y0 + ROW0 to y0 + ROW0 + floor(RA_LEN / (w S)) - 1. A
queue pixel outside the band is left unwritten and is not a fault, so a batch
that spans more rows than fit can be gathered by several GATHERs with
different bands.

The write range holds the coordinate list first, then the features:

.. list-table::
   :header-rows: 1

   * - W word
     - Contents
   * - W_BASE, W_BASE + 1
     - pixel i of the batch at bits [16 (i mod 32) + 15 : 16 (i mod 32)] of
       word i / 32, x in the low byte and y in the high byte; entries at and
       past ``NPIX`` are zero
   * - W_BASE + 2 + i S + s
     - slice s of pixel i of the batch

Both coordinate words are always written. ``W_LEN`` must be at least
2 + NPIX S.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - instr 106:102
     - ``BATCH``
     - batch index b, 0 to 15
   * - instr 111:107
     - ``ROW0``
     - first tile row held in ``RA``
   * - instr 127:112
     - reserved
     - must be zero

A batch position at or past w h, or a write past ``W_LEN``, is a range
violation. The access is suppressed and the operation completes.

PATH.DECIDE
^^^^^^^^^^^

DECIDE (``OPC`` 0x12) reads the probe statistics word at ``RA_BASE``, which a
REDUCE in tile-statistics mode writes. The word holds FP32 values in 32-bit
lanes (lane k at bytes 4k to 4k + 3):

.. list-table::
   :header-rows: 1

   * - Lane
     - Value
   * - 0
     - probe feature variance, the mean over probes and channels
   * - 1
     - mean probe depth
   * - 2
     - probe depth standard deviation

The path is

* L0 if variance < ``TAU_F``;
* else L1 if deviation < ``TAU_D``;
* else Full.

Both are IEEE FP32 comparisons, so a value equal to its threshold fails and a
NaN on either side fails. The variance and the deviation are formed from
squared deviations and are never below +0, so probes with equal features
give a variance of +0 or close to it, and probes with equal depths give a
deviation of +0 or close to it, never a NaN. A build without sparsification always yields Full.
The path is driven to the command processor once DECIDE retires and stays
until the next BEGIN or DECIDE. The instruction has no class-specific fields
(bits 127:102 are reserved), and a DECIDE with ``RA_LEN`` of zero is an
illegal instruction.

PATH.EMIT
^^^^^^^^^

EMIT (``OPC`` 0x13) converts batch ``BATCH`` and passes the results to the
writer. ``RA`` holds the depths and ``RB`` the raw attribute rows:

.. list-table::
   :header-rows: 1

   * - Range
     - Pixel i of the batch
   * - ``RA``
     - FP32 depth at word RA_BASE + i / 16, bytes 4 (i mod 16) to
       4 (i mod 16) + 3
   * - ``RB``
     - raw attribute row at words RB_BASE + 2 i and RB_BASE + 2 i + 1

Consecutive words of every region lie in different banks, so the two words of
a row and the two words of the next row fall on four different banks, and the
Gaussian unit reads two rows a cycle on its four lanes (lane k takes the words
whose address ends in k). The raw row is specified with the Gaussian
conversion. Pixel i goes to the
Gaussian unit with its queue coordinates, its depth, the address of its raw
row and its pixel-table slot, and its record goes to the writer in queue
order. When ``LAST`` is set, a tile end (tile index t in ``wr_in_aux``
[15:0], w h in [26:16]) follows the batch. ``LAST`` may end a tile before
every pixel is converted. The pixel-table entries of the pixels not converted
are not written, and the tile table counts the records written. The
invariants (one record or one alias per pixel) hold for a tile whose pixels
are each converted once, and an EMIT of a batch already converted converts
it again. Every EMIT then ends with a flush,
and it retires when the writer reports that every write of the flush has its
response.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - instr 106:102
     - ``BATCH``
     - batch index b, 0 to 15
   * - instr 107
     - ``LAST``
     - the tile's last EMIT
   * - instr 127:108
     - reserved
     - must be zero

EMIT declares the record region and both tables through its parameter slot
as its system-memory write range, for the scoreboard only.

The fault set of an EMIT is collected over the whole operation before it
retires. A depth or raw row outside its range is a range violation and the
pixel is skipped. A degenerate quaternion sets the quaternion fault and the
record is still passed on. An SLVERR or DECERR among the write responses of
the flush sets its bit. One EMIT can therefore report several bits, for
example a range violation on one pixel and an SLVERR on a later write.

L0 and L1 paths
^^^^^^^^^^^^^^^

On an L0 or L1 tile the probes are converted as on the Full path, but their
records stay in the tile scheduler, together with the SH coefficients that
the Gaussian unit hands over in FP32 before its FP16 rounding. Every other pixel of the tile is absorbed
into the probes by soft assignment and gets no record of its own. After the
tile's last batch we write one representative per probe, built by moment
matching from the probe's record and the pixels it absorbed. The arithmetic
is fixed bit for bit in the arithmetic specification (section "Tile
sparsification"). The path is the one the tile's DECIDE drove, and DECIDE
also keeps the three statistics (variance, mean depth and depth deviation)
for the arithmetic.

EMIT reads these ranges on an L0 or L1 tile:

.. list-table::
   :header-rows: 1

   * - Range
     - Used for
     - Contents
   * - ``RA``
     - probes only
     - FP32 depth of pixel i, as on the Full path
   * - ``RB``
     - probes only
     - raw attribute row of pixel i, as on the Full path
   * - ``W``
     - every pixel of the batch
     - the batch as GATHER wrote it, slice s of pixel i at
       W_BASE + 2 + i S + s

``W`` is only read. Declaring the gathered batch as the write range makes the
scoreboard order EMIT after the GATHER that fills it and keeps later
operations off it until EMIT retires. A feature slice outside ``W`` is a
range violation. An absorbed pixel with such a slice is skipped and gets no
alias, and a probe slice outside ``W`` is taken as zero.

Batch 0 is the probe batch. Its first |P| pixels are the probes, and their
features, depths and records are held for the rest of the tile. The other
pixels of batch 0 and every pixel of later batches are absorbed. Batch 0
must be the tile's first EMIT on these paths. An L0 or L1 EMIT of a later
batch before it, or a batch 0 with ``NPIX`` below |P|, is an illegal
instruction. A probe whose depth or raw row is outside its range is a range
violation, and its held record and depth are all zero.

Each absorbed pixel is handled in queue order:

#. Its feature slices are read from ``W`` and its squared feature distance
   to every probe is formed on the scheduler's own 32-lane datapath.
#. The weights r(i, p) follow, with the depth reliability factor on L1.
#. The interpolated depth is back-projected to a world position through the
   same extended-precision chain as the Gaussian unit, so an absorbed pixel
   and a Full pixel at the same depth get the same position.
#. The weights, moments and mixing matrix of every probe are accumulated.
#. An ``ALIAS`` item goes to the writer with the pixel's slot in ``pix`` and
   the winning probe in ``aux``. The winner is the probe of largest weight,
   ties to the lowest probe.

Probe pixels send no item during their batch. The tile's last EMIT sends,
after its own aliases, one ``RECORD`` per probe in probe order with the
probe's slot in ``pix``. Representative p is therefore record F + p of the
tile, which is what the aliases name, and the tile table counts |P| records.
The ``TILE_END`` and the flush follow as on the Full path.

A tile whose pixels are all probes (a 2 x 2 border tile, for example)
absorbs nothing, and each representative equals its probe record apart from
the opacity clamp and a -0 that may become +0. A degenerate probe quaternion sets the quaternion
fault on the probe batch's EMIT, and the probe's record, computed with the
identity rotation, is held as any other.

Invariants
^^^^^^^^^^

These hold on every L0 and L1 tile, and the testbench and the bound checker
test both:

* every pixel of the tile gets exactly one pixel-table entry, either its own
  record (probes) or one alias (absorbed pixels);
* the weights r(i, p) of every absorbed pixel, summed in FP64, are within
  2^-10 of 1.
