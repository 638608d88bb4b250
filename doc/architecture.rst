Blackwater-3DGS architecture
============================

Blackwater-3DGS runs a depth-guided cost-volume Gaussian-splatting encoder
from an instruction stream and writes renderable 3D Gaussians to system
memory. The algorithm follows "SCARF: A Scene-Adaptive Accelerator for
Generalizable 3D Gaussian Splatting Encoders" (sections "SCARF Dataflow" and
"SCARF Architecture"). The block has one clock domain and one active-low
asynchronous reset.

Block diagram
-------------

::

            APB4                                   AXI4 256-bit master
              |                                              |
          +-------+  job, ring   +--------+  fetch    +-------------+
   irq <--| bw_reg|<------------>| bw_cmd |<--------->|   bw_dma    |<-- fills, records
          +-------+   status     +--------+           +-------------+
                                  | issue/retire          |  |   |
          +---------+---------+---+-----+---------+       |  |   | hyperplane table
          |         |         |         |         |       |  |   v
       +-----+   +------+  +------+  +-------+    |       |  | +-----------+
       |bw_mx|   |bw_vec|  |bw_smp|<>|bw_dcache    |       |  | | bw_dcache |
       +-----+   +------+  +------+  +-------+    |       |  | +-----------+
          |  |      |  |      |||| commits ^       |       |  |
          |  |      |  +------------------+        |       |  |
          |  |      |         ||||           +---------+   |  |
          |  |      |         ||||           | bw_tile |---+--+--> bw_wr --> records
          |  |      |         ||||           +---------+
          |  |      |         ||||             |     ^
          |  |      |         ||||          items  results
          |  |      |         ||||             v     |
          |  |      |         ||||           +---------+
          |  |      |         ||||           | bw_ggu  |
          |  |      |         ||||           +---------+
          v  v      v         vvvv              |   |
        +-------------------------------------------------+
        |  bw_spm: 448 KB, 28 banks, 13 lanes, aging arbiters  |
        +-------------------------------------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
   * - ``bw_reg``
     - APB4 registers, job shadow bank, status, interrupt, counters
   * - ``bw_cmd``
     - ring fetch, decode, parameter slots, scoreboard, in-order issue,
       path predicates, lag check, faults and abort
   * - ``bw_dma``
     - the only AXI master: instruction fetch, DMA operations, tap-cache
       fills, record writes, hyperplane-table loads
   * - ``bw_spm``
     - 28 banks of 512-bit words, a crossbar for 13 lanes and one aging
       arbiter per bank
   * - ``bw_mx``
     - 32x32 output-stationary MAC array (CONV, GEMM)
   * - ``bw_vec``
     - 32-lane FP32 SIMD with a reduction tree (NORM, ACTIVATION, REDUCE)
   * - ``bw_smp``
     - homography, tap cache, bilinear taps, matching cost (BILINEAR)
   * - ``bw_dcache``
     - signature hash, 64-entry CAM, lagged commits
   * - ``bw_tile``
     - tile geometry, probes, gather, path decision, EMIT
   * - ``bw_ggu``
     - 32 Gaussian conversion pipelines behind a two-wide dispatcher
   * - ``bw_wr``
     - record packing, per-tile and per-pixel tables

Internal interfaces
-------------------

Every stream is valid/ready: a beat moves in a cycle where both are high, and
valid never drops and data never changes until the beat moves. Widths and
field positions are in ``rtl/include/bw_defs.vh`` and ``bw_job.vh``.

Issue and retire
~~~~~~~~~~~~~~~~

The command processor has one issue port for each of ``bw_dma``, ``bw_mx``,
``bw_vec``, ``bw_smp`` and ``bw_tile``. On the unit side the ports are:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``op_valid``, ``op_ready``
     - in, out
     - 1
     - issue handshake
   * - ``op_desc``
     - in
     - 256
     - ``{ext, instr}``, the instruction and its parameter-slot copy
   * - ``op_tag``
     - in
     - 3
     - in-flight slot, returned at retire
   * - ``op_skip``
     - in
     - 1
     - the predicate is false: write nothing, keep sequence numbers
   * - ``op_seq``
     - in
     - 17
     - first pixel sequence number when ``SEQF`` is set
   * - ``ret_valid``
     - out
     - 1
     - one cycle per retired operation, always accepted
   * - ``ret_tag``
     - out
     - 3
     - tag of the retired operation
   * - ``ret_fault``
     - out
     - 5
     - fault bits of the operation, zero when clean
   * - ``abort``
     - in
     - 1
     - level: drop queued and current work at a safe boundary
   * - ``idle``
     - out
     - 1
     - nothing queued, running or outstanding

A unit accepts the next operation while finishing the last and retires its own
operations in issue order. ``bw_dma`` retires in order per DMA stream only.
During ``abort`` a unit accepts no operation and, from the second cycle on,
returns no retire. A retire in the first cycle was decided before the abort,
and the command processor ignores it. A unit raises ``idle`` once every
request it has made elsewhere (scratchpad reads, AXI bursts, fills, record
writes) has completed.

The command processor also drives ``job_start`` (one cycle, after the shadow
copy), ``frame_start`` (one cycle at a FENCE with FRAME, after the drain) and a
write notice to the sampler (``wnote_valid``, ``wnote_spm_base``,
``wnote_spm_len``, ``wnote_dram_base``, ``wnote_dram_bytes``) for each issued
operation that writes the scratchpad or system memory. ``bw_tile`` drives
``path`` (2 bits), which is valid once a PATH.DECIDE has retired.

Scratchpad lanes
~~~~~~~~~~~~~~~~

Each lane is ``spm_req_valid``, ``spm_req_ready``, ``spm_req_write``,
``spm_req_addr`` (13-bit word), ``spm_req_wdata`` (512), ``spm_req_wstrb``
(64), and ``spm_rsp_valid``, ``spm_rsp_data`` (512). Read data returns exactly
``BW_SPM_RD_LAT`` cycles after the request is accepted and cannot be refused.
A write with a partial strobe is a read-modify-write inside the bank. Lanes:
0 ``bw_dma``, 1 and 2 ``bw_mx`` (activations, weights), 3 ``bw_vec``, 4 to 7
``bw_smp``, 8 ``bw_tile``, 9 to 12
``bw_ggu``. ``bw_spm`` takes the thirteen lanes as packed vectors.

DMA streams
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stream
     - Ports on ``bw_dma``
     - Rules
   * - instruction fetch
     - ``fetch_req_valid/ready``, ``fetch_req_addr`` (40),
       ``fetch_req_beats`` (5, 1 to 16); ``fetch_rsp_valid/ready``,
       ``fetch_rsp_data`` (256), ``fetch_rsp_resp`` (2), ``fetch_rsp_last``
     - one burst per request, beats in order
   * - tap-cache fill
     - ``fill_req_valid/ready``, ``fill_req_addr`` (40, 512-byte aligned),
       ``fill_req_spm`` (13, first of 8 words); ``fill_done_valid``,
       ``fill_done_resp`` (2)
     - 16-beat read written to 8 consecutive scratchpad words; completions in
       request order
   * - record write
     - ``wr_aw_valid/ready``, ``wr_aw_addr`` (40), ``wr_aw_len`` (4, beats
       minus one); ``wr_w_valid/ready``, ``wr_w_data`` (256), ``wr_w_strb``
       (32), ``wr_w_last``; ``wr_b_valid``, ``wr_b_resp`` (2)
     - bursts never cross 4 KB; responses in address order
   * - hyperplane table
     - ``hyp_wr_valid``, ``hyp_wr_addr`` (9), ``hyp_wr_data`` (256)
     - 32-byte table words, no backpressure

Depth cache streams
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stream
     - Ports on ``bw_dcache``
     - Rules
   * - reference slices (from ``bw_smp``)
     - ``slice_valid/ready``, ``slice_data`` (512, 32 FP16),
       ``slice_last``, ``slice_seq`` (17), ``slice_null``
     - one pixel is C/32 slices ending with ``slice_last``; a null lookup is
       one beat with ``slice_null`` and ``slice_last`` set
   * - window (to ``bw_smp``)
     - ``win_valid/ready``, ``win_hit``, ``win_start`` (8)
     - one per lookup, in lookup order
   * - commits (from ``bw_vec``)
     - ``commit_valid/ready``, ``commit_seq`` (17), ``commit_depth`` (32,
       FP32), ``commit_null``
     - in sequence order

Gaussian path
~~~~~~~~~~~~~

``bw_tile`` sends work items to ``bw_ggu`` (``gin_valid/ready``, ``gin_item``
with the fields ``BW_GITEM_*``). ``bw_ggu`` reads the raw attribute row from
the scratchpad and returns results in item order (``gout_valid/ready``,
``gout_rec`` with the fields ``BW_GREC_*``, ``gout_pix``, ``gout_fault``
for a degenerate quaternion). Both streams of ``bw_ggu`` are two items wide,
with lane 0 the older item: lane 1 is valid only with lane 0, and a lane is
taken when its valid and ready are high and lane 0 is taken too. ``bw_tile``
sends and takes one item a cycle, so the top level ties lane 1 off.

``bw_ggu`` registers the camera, threshold and degree fields of ``job_cfg``
as they enter, and a change of ``job_cfg`` reaches its pipelines three
cycles later (the view rotation is converted to fixed point in two stages).
``job_cfg`` must therefore hold from three cycles
before the first item of a job reaches a pipeline, which the row read of
that item already ensures (the request queue, the scratchpad and the word
queue lie between ``gin_item`` and the dispatcher). A pair of items accepted
by the dispatcher waits one enabled cycle in a dispatch register, one copy
per group of eight pipelines, before its pipeline takes it.

``bw_tile`` forwards records to ``bw_wr``
(``wr_in_valid/ready``, ``wr_in_kind``, ``wr_in_rec``, ``wr_in_pix``,
``wr_in_aux`` of 32 bits). ``bw_wr`` answers each FLUSH with
``wr_flush_done`` and the OR of the write responses since the last flush
(``wr_flush_resp``).

Job parameters
~~~~~~~~~~~~~~

``bw_reg`` drives ``job_cfg`` (the shadow bank, ``BW_JOB_W`` bits, stable for
the whole job), ``job_start``, and the ring registers to ``bw_cmd``. Every unit
reports counter events on ``perf_inc`` (2 bits per event, ``BW_PERF_*``).
