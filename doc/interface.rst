Blackwater-3DGS interface specification
=======================================

Blackwater-3DGS is driven by software through an APB4 register slave and an
instruction ring in system memory. It reads weights, features and instructions
and writes features and Gaussian records through one AXI4 master. This document
specifies everything that can be seen at those ports, fully enough that a
reference model and tests can be written from it alone. The arithmetic of every
operation is in the arithmetic specification.

Ports
-----

The block has one clock and one reset. Reset is asserted asynchronously and
released synchronously to ``clk`` by the SoC.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - block clock, 384 MHz target
   * - ``rst_n``
     - in
     - 1
     - active-low asynchronous reset
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - byte strobes, honoured on every register
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``
     - out
     - 1
     - high from the first rising edge of ``clk`` after ``rst_n`` rises, so
       every access takes two cycles; read data is sampled in the setup phase
   * - ``apb_pslverr``
     - out
     - 1
     - unmapped address
   * - ``axi_aw*``
     - out/in
     - 
     - ``awid`` (6), ``awaddr`` (40), ``awlen`` (8), ``awsize`` (3, always 5),
       ``awburst`` (2, always INCR), ``awcache`` (4, 0011), ``awprot`` (3,
       000), ``awvalid``, ``awready``
   * - ``axi_w*``
     - out/in
     - 
     - ``wdata`` (256), ``wstrb`` (32), ``wlast``, ``wvalid``, ``wready``
   * - ``axi_b*``
     - in/out
     - 
     - ``bid`` (6), ``bresp`` (2), ``bvalid``, ``bready``
   * - ``axi_ar*``
     - out/in
     - 
     - ``arid`` (6), ``araddr`` (40), ``arlen`` (8), ``arsize`` (3, always 5),
       ``arburst`` (2, always INCR), ``arcache`` (4, 0011), ``arprot`` (3,
       000), ``arvalid``, ``arready``
   * - ``axi_r*``
     - in/out
     - 
     - ``rid`` (6), ``rdata`` (256), ``rresp`` (2), ``rlast``, ``rvalid``,
       ``rready``
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of ``IRQ_STATUS & IRQ_ENABLE``

The AXI master issues INCR bursts of 1 to 16 beats of 32 bytes that never
cross a 4 KB boundary. It has at most 32 read bursts and 8 write bursts
outstanding. Read data may return in any order between IDs and is taken in
order within an ID. Write data is sent in address-channel order. ``wstrb``
can be any pattern, so unaligned DRAM starts and lengths cost no read.

Register map
------------

Every register is 32 bits. Reads of write-only bits return zero. An access to
an address that is not listed completes with ``apb_pslverr`` high, and a write
to it has no effect. Registers marked *job* are copied into a shadow bank when
a job starts, and the running job sees only the shadow copy, so they can be
rewritten for the next job while one runs. A read of a job register returns
the value last written, not the running job's shadow copy.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x42573347
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - major [31:16], minor [15:0]
   * - 0x008
     - ``BUILD``
     - RO
     - build
     - [0] depth cache present, [1] sparsification present, [2] SH degrees 2
       and 3 present, [15:8] MAC array side, [23:16] Gaussian pipelines
   * - 0x010
     - ``CTRL``
     - WO
     - 0
     - [0] START: writing 1 while idle starts a job, ignored while busy
   * - 0x014
     - ``STATUS``
     - RO, W1C
     - 0
     - [0] BUSY (RO), [1] DONE, [8:4] fault bits, bit 4+i for fault code i
   * - 0x018
     - ``FAULT_INDEX``
     - RO
     - 0
     - [15:0] ring index of the reported fault
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] done, [1] fault
   * - 0x020
     - ``IRQ_STATUS``
     - RO, W1C
     - 0
     - [0] done, [1] fault
   * - 0x030
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:9] ring base, bits [8:0] read as zero
   * - 0x034
     - ``RING_BASE_HI``
     - RW
     - 0
     - [7:0] ring base bits [39:32]
   * - 0x038
     - ``RING_SIZE``
     - RW
     - 0x100
     - [16:0] entries, a multiple of 32 from 32 to 65,536
   * - 0x03C
     - ``RING_HEAD``
     - RW
     - 0
     - [15:0] next entry the block reads; a write is ignored while busy
   * - 0x040
     - ``RING_TAIL``
     - RW
     - 0
     - [15:0] entry after the last one software has written
   * - 0x080 to 0x0B4
     - ``PERF_*``
     - RO
     - 0
     - performance counters, cleared at job start (see below)
   * - 0x100
     - ``VIEWS``
     - job
     - 2
     - [2:0] views including the reference, 2 to 4
   * - 0x104
     - ``MAP_SIZE``
     - job
     - 0x00200020
     - [8:0] width, [24:16] height, each 1 to 256
   * - 0x108
     - ``CHANNELS``
     - job
     - 32
     - [8:0] feature channels, 32 to 256 in steps of 32
   * - 0x10C
     - ``HYPS``
     - job
     - 16
     - [8:0] depth hypotheses D, 16 to 256 in steps of 16
   * - 0x110
     - ``WINDOW``
     - job
     - 1
     - [1:0] log2 R, 1 to 3
   * - 0x114
     - ``TILE``
     - job
     - 2
     - [2:0] log2 T, 2 to 5
   * - 0x118
     - ``SIG_K``
     - job
     - 16
     - [5:0] signature hyperplanes, 8 to 32
   * - 0x11C
     - ``SH_DEGREE``
     - job
     - 0
     - [1:0] SH degree, 0 to 3
   * - 0x120
     - ``LAG``
     - job
     - 64
     - [7:0] depth-cache lag L, 1 to 128
   * - 0x124
     - ``HAM_THRESH``
     - job
     - 2
     - [5:0] Hamming hit threshold
   * - 0x130 to 0x13C
     - ``INVD_BASE``, ``INVD_STEP``, ``INVD_SCALE``, ``INVD_OFFSET``
     - job
     - 0
     - FP32 inverse-depth grid (see the depth cache)
   * - 0x140 to 0x158
     - ``TAU_F``, ``TAU_D``, ``BETA_X``, ``BETA_F``, ``BETA_D``,
       ``EPSILON``, ``QUAT_THRESH``
     - job
     - see text
     - FP32 thresholds and bandwidths
   * - 0x160 to 0x174
     - ``REC_BASE``, ``TILE_TAB_BASE``, ``PIX_TAB_BASE`` (LO, HI pairs)
     - job
     - 0
     - 40-bit output addresses: LO holds bits [31:0] (bits [5:0] read as
       zero) and HI holds bits [39:32] in its bits [7:0]
   * - 0x180 to 0x1BC
     - ``REF_INV_FX``, ``REF_INV_FY``, ``REF_CX``, ``REF_CY``,
       ``REF_ROT0`` to ``REF_ROT8``, ``REF_TRANS0`` to ``REF_TRANS2``
     - job
     - 0
     - FP32 reference camera, rotation row major, camera to world
   * - 0x200 + 0x40 v
     - ``HOMO_M0`` to ``HOMO_M8`` (0x00 to 0x20), ``HOMO_B0`` to
       ``HOMO_B2`` (0x24 to 0x2C)
     - job
     - 0
     - FP32 sampling transform from the reference view to view v, v = 0 to 3

The FP32 registers reset to zero except these:

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
   * - ``TAU_F``
     - 0x3E4CCCCD (0.2)
   * - ``TAU_D``
     - 0x3DCCCCCD (0.1)
   * - ``BETA_X``
     - 0x40000000 (2.0)
   * - ``BETA_F``
     - 0x3F800000 (1.0)
   * - ``BETA_D``
     - 0x3F800000 (1.0)
   * - ``EPSILON``
     - 0x35800000 (2^-20)
   * - ``QUAT_THRESH``
     - 0x33800000 (2^-24)

The bandwidths and ``EPSILON`` have nonzero reset values because a zero
bandwidth makes every L0 and L1 weight NaN.

A job whose shadowed parameters are outside the listed ranges faults with an
illegal instruction at the ring index of ``RING_HEAD`` before fetching anything.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The counters are 32 bits, saturate, and count only while BUSY.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
   * - 0x080
     - busy cycles
   * - 0x084
     - instructions retired
   * - 0x088
     - MAC array active cycles: cycles in which the array steps one pair index
       of its operands, 128 for each group of a pass, the bubbles past a
       context GEMM's ``TAIL`` included
   * - 0x08C
     - sampler 32-channel slices: every slice of every hypothesis of the
       pixel's set in every sampled view, inside the map or not, in both modes
   * - 0x090
     - Gaussians converted
   * - 0x094
     - depth-cache lookups, the non-null ones only, in every build (each one a
       miss in the minimal build)
   * - 0x098
     - depth-cache hits
   * - 0x09C
     - AXI read beats
   * - 0x0A0
     - AXI write beats
   * - 0x0A4
     - issue stall cycles (scoreboard)
   * - 0x0A8, 0x0AC, 0x0B0
     - tiles decided L0, L1 and Full
   * - 0x0B4
     - records written

Jobs and the instruction ring
-----------------------------

Software writes 16-byte instructions into a ring of ``RING_SIZE`` entries at
``RING_BASE`` (512-byte aligned), then moves ``RING_TAIL`` past them. Entry i
is at ``RING_BASE + 16 i``. Writing START copies the job registers into the
shadow bank, clears the performance counters, invalidates the sampler's tap
cache and the depth cache, resets the pixel sequence counters and sets BUSY.
The block then reads entries from ``RING_HEAD`` onward while ``RING_HEAD``
differs from ``RING_TAIL``, and waits when they are equal. It never reads an
entry at or past the tail, so software can append while a job runs. The job
ends at a FENCE with the END flag, once every earlier operation and every write
response is done: BUSY clears, DONE and ``IRQ_STATUS[0]`` are set, and
``RING_HEAD`` points after the FENCE.

A read that follows the APB write of START sees BUSY set. BUSY clears in the
cycle in which DONE or a fault bit is set, together with ``FAULT_INDEX`` and
``IRQ_STATUS``, so no read sees BUSY clear without DONE or a fault bit, or
sees DONE or a fault bit beside a stale ``FAULT_INDEX`` or ``IRQ_STATUS``.

Instruction format
------------------

Every instruction is 128 bits, little endian in memory. Fields common to all
classes except SET:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``OPC``
     - opcode
   * - 8:6
     - ``PMASK``
     - paths on which the operation runs (bit 0 L0, bit 1 L1, bit 2 Full);
       zero runs it unconditionally
   * - 12:9
     - ``XSLOT``
     - parameter slot that extends this instruction
   * - 13
     - ``XUSE``
     - 1 if the slot is used
   * - 15:14
     - reserved
     - must be zero
   * - 28:16, 41:29
     - ``RA_BASE``, ``RA_LEN``
     - first read range of the scratchpad, in 64-byte words
   * - 54:42, 67:55
     - ``RB_BASE``, ``RB_LEN``
     - second read range
   * - 80:68, 93:81
     - ``W_BASE``, ``W_LEN``
     - write range
   * - 100:94
     - ``NPIX``
     - pixels in the batch, 0 to 64
   * - 101
     - ``SEQF``
     - the operation takes ``NPIX`` pixel sequence numbers
   * - 127:102
     - ``OPS``
     - class specific

A range with length zero is absent. A range must lie inside the scratchpad
(base plus length at most 7,168), or the instruction is illegal. When ``XUSE``
is set, the 128-bit parameter slot ``XSLOT`` is copied into the operation at
decode. Its bits [39:0] hold a system-memory base address and bits [71:40] a
length in bytes (zero for none), and bits [127:72] are class specific.
The opcodes are:

.. list-table::
   :header-rows: 1

   * - OPC
     - Class
     - Unit
     - System-memory range
   * - 0x01
     - CONV
     - MAC array
     - none
   * - 0x02
     - GEMM
     - MAC array
     - none
   * - 0x03
     - NORM
     - vector unit
     - none
   * - 0x04
     - ACTIVATION
     - vector unit
     - none
   * - 0x05
     - REDUCE
     - vector unit
     - none
   * - 0x06
     - BILINEAR
     - sampler
     - read (the sampled maps)
   * - 0x08
     - DMA load
     - DMA
     - read
   * - 0x09
     - DMA store
     - DMA
     - write
   * - 0x0C
     - FENCE
     - command processor
     - none
   * - 0x0D
     - SET
     - command processor
     - none
   * - 0x10 to 0x13
     - PATH.BEGIN, PATH.GATHER, PATH.DECIDE, PATH.EMIT
     - tile scheduler
     - EMIT writes (records and tables)

Any other opcode, a nonzero reserved field, a range outside the scratchpad, a
write range that overlaps a read range of the same operation, a
class-specific field outside its legal values, a BILINEAR that breaks the lag
rule or a REDUCE that breaks the commit rule is an illegal instruction. The
command processor checks the common fields, the opcode, the overlap, the lag
and commit rules and the DMA class's own fields at decode. The
class-specific fields are specified in the sections that follow this one, and
for every other class the unit that executes it checks them when the
operation starts. An operation found illegal there
has no effect and retires with the illegal-instruction fault, which is then
reported like any other fault of that operation.

SET and FENCE
~~~~~~~~~~~~~

SET writes half of a parameter slot: bits [9:6] name the slot, bit 10 selects
the low (0) or high (1) 64 bits, and bits [127:64] are the data. Bits [63:11]
are ignored. There are 16 slots, reset to zero at job start. An operation's
copy of its slot is taken at decode, so a later SET never changes an operation
already decoded.

FENCE waits until every earlier operation has retired, including every write
response. Bit 102 (END) ends the job. Bit 103 (FRAME) starts a new frame:
the depth cache is invalidated, queued depth commits are dropped and both pixel
sequence counters return to zero.

Ordering
--------

Instructions are decoded and issued in ring order. Up to 8 operations are in
flight. An operation is in flight from issue until its last effect is complete,
which for a DMA store or an EMIT is its last write response. An operation is
issued only when none of its resources conflicts with an operation in flight:

* it reads a scratchpad range that overlaps the write range of an operation in
  flight (read after write);
* its write range overlaps a read or write range of an operation in flight
  (write after read, write after write);
* the same three cases for system-memory ranges, where DMA loads and BILINEAR
  read and DMA stores and EMIT write;
* the same three cases for the pseudo-resources: the hyperplane table (written
  by a DMA load to the table, read by a BILINEAR with ``SEQF``), the tile path
  (written by PATH.BEGIN and PATH.DECIDE, read by PATH.GATHER, PATH.EMIT and
  every operation with a nonzero ``PMASK``) and the writer (written by
  PATH.EMIT).

Two ranges overlap when they share at least one byte (scratchpad) or one byte
(system memory). A blocked instruction stalls every younger one. Because every
address that a unit generates is checked against the ranges its instruction
declares, results do not depend on timing. An access outside the declared
ranges is suppressed (a read returns zero, a write is dropped) and reported as
a range violation.

An operation with a nonzero ``PMASK`` waits for the tile path. It runs when
the bit of the current path is set, and is otherwise skipped. A skipped
operation writes nothing, but a skipped BILINEAR still takes its sequence
numbers and a skipped REDUCE with ``SEQF`` still commits a null for each.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Where
     - Outcome
   * - two operations on overlapping ranges
     - issued in program order, the younger after the older retires
   * - two operations on disjoint ranges
     - order free, results identical
   * - one operation reading and writing overlapping scratchpad ranges
     - illegal instruction, except where a class section allows it (EMIT,
       whose ``W`` is only read)
   * - two requesters on one scratchpad bank
     - order free (aging arbitration), because they touch disjoint ranges
   * - APB write to a job register while a job runs
     - takes effect for the next job
   * - APB write to ``RING_TAIL`` while a job runs
     - entries up to the new tail become readable
   * - START while busy
     - ignored
   * - START, or a write to ``RING_HEAD``, in the cycle in which the job ends
     - taken or ignored (order free); a START that is taken runs its job whole
   * - W1C of a ``STATUS`` or ``IRQ_STATUS`` bit in the cycle in which the
       block sets the same bit
     - the bit stays set
   * - a depth commit and a lookup on one cache entry
     - resolved by sequence number (see the depth cache)

Faults
------

.. list-table::
   :header-rows: 1

   * - Code
     - Fault
     - Source
   * - 0
     - illegal instruction
     - decode, or job parameters at START
   * - 1
     - range violation
     - any unit
   * - 2
     - degenerate quaternion
     - Gaussian conversion
   * - 3
     - AXI DECERR
     - any burst, including instruction fetch
   * - 4
     - AXI SLVERR
     - any burst, including instruction fetch

Faults are precise in program order. Every operation carries its issue index.
An operation that faults runs to its end with illegal accesses suppressed and
collects every response, then reports the set of its faults. The reported
fault is the oldest faulting operation's lowest fault code. When it is known
(every older operation has retired), issue stops, younger operations are
discarded and the block drains: fetch stops, units drop their queued and
current work, every outstanding AXI burst completes and all responses are
taken, the depth cache is flushed and the scoreboard cleared. Then BUSY
clears, the fault bit is set in ``STATUS``, ``FAULT_INDEX`` holds the ring
index of the faulting instruction, and ``IRQ_STATUS[1]`` is set. An AXI error
on an instruction fetch belongs to the entries of that beat and is reported
only if one of them is decoded. Memory written by an aborted job is
unspecified. Software clears ``STATUS`` and starts a new job without a reset.

Reset
-----

While ``rst_n`` is low, ``apb_pready``, ``axi_rready`` and ``axi_bready`` are
low and every valid output is low. The three ready outputs are high from the
first rising edge of ``clk`` after ``rst_n`` rises. All registers return to their reset values.
The first APB access after ``rst_n`` rises completes normally. The block keeps
no record of AXI transactions cut by a reset, so the system must complete or
discard them in the fabric before releasing ``rst_n``: a write burst cut
short is completed by the interconnect, and responses to transactions issued
before reset are not delivered afterwards.

.. include:: isa/control.rst
.. include:: isa/dma.rst
.. include:: isa/scratchpad.rst
.. include:: isa/mx.rst
.. include:: isa/vec.rst
.. include:: isa/bilinear.rst
.. include:: isa/dcache.rst
.. include:: isa/path.rst
.. include:: isa/gaussian.rst
.. include:: isa/layouts.rst
