# Blackwater-3DGS

Blackwater-3DGS is a feed-forward Gaussian-splatting encoder accelerator for a
mixed-reality headset SoC. It runs a depth-guided cost-volume encoder from an
instruction ring in system memory and writes renderable 3D Gaussians back to
memory. The RTL is Verilog-2005 with one clock domain, an APB4 register slave,
a 256-bit AXI4 master and one interrupt.

```
        APB4 ──► bw_reg ──► bw_cmd ◄──────── fetch ────────┐
         irq ◄──┘  (regs,    (decode, scoreboard,           │
                   shadow)    issue, faults)                │
                               │ issue / retire             │
        ┌──────────┬───────────┼───────────┬────────────┐   │
        ▼          ▼           ▼           ▼            ▼   │
      bw_mx      bw_vec      bw_smp ◄──► bw_dcache    bw_tile ──► bw_ggu
   (32x32 MAC)  (32-lane   (homography,  (signature,   (probes,     (32 Gaussian
                 FP32 SIMD)  tap cache)    CAM, LRU)     path, EMIT)  pipelines)
        │          │  commits ──►│            ▲            │  ▲          │
        │          │             │ fills      │ table      ▼  └── results┘
        │          │             ▼            │          bw_wr (records, tables)
        │          │          bw_dma ─────────┴──────────────┘
        │          │       (AXI4 master, 4 DMA streams)
        ▼          ▼             ▼
      bw_spm: 448 KB scratchpad, 28 banks, 10 lanes, aging arbiters
```

## Features

- Instruction ring in system memory, fetched in bursts of up to 16 beats into
  a 64-entry buffer, decoded in order, with 16 parameter slots loaded by SET.
- Up to 8 operations in flight, issued in order behind a scoreboard that
  tracks read-after-write, write-after-read and write-after-write on
  scratchpad ranges, system-memory ranges and the hyperplane-table, tile-path
  and writer resources. Path predicates issue an operation or its skip.
- Precise faults (illegal instruction, range violation, degenerate quaternion,
  AXI DECERR and SLVERR), the oldest reported, with an abort and drain after
  which a new job starts without a reset.
- AXI4 master with 32 reads and 8 writes outstanding: instruction fetch, four
  in-order DMA streams (1D to 3D, any DRAM byte alignment, parity split on the
  scratchpad side), tap-cache fills, record writes and hyperplane-table loads.
- 448 KB scratchpad in 28 banks with ten lanes and one aging arbiter per bank.
- 32x32 output-stationary MAC array (FP16 with FP32 accumulation, INT8 with
  INT32), implicit im2col for kernels 1x1 to 7x7 at stride 1 or 2, GEMM plain,
  A-transposed and B-transposed.
- 32-lane FP32 vector unit: LayerNorm, folded BatchNorm, ReLU, GELU, sigmoid,
  windowed softmax, sum, max, mean, depth expectation with depth-cache commits
  and per-tile statistics.
- Bilinear sampler with per-plane FP32 homographies, a tap cache of 4x2
  quarter-pixel lines in four bank groups, and matching-cost dot products.
- Depth-reuse cache: hyperplane signatures of 8 to 32 bits, a 64-entry CAM
  with XOR-popcount and a pipelined minimum tree, exact LRU, windows of D/R
  hypotheses clamped to the range, and commits applied exactly L lookups late.
- Tile scheduler: border clipping, probes first by the probe-count formula of
  "SCARF: A Scene-Adaptive Accelerator for Generalizable 3D Gaussian Splatting
  Encoders" (section "Stage 3: SAES Adaptive Materialization"), gather in
  batches of up to 64 pixels, strict L0/L1/Full decision, EMIT.
- 32 Gaussian pipelines behind a two-wide dispatcher: extended-precision
  back-projection, covariance as an exactly symmetric upper triangle,
  fixed-point Wigner-D rotation of SH bands 1 to 3, sigmoid opacity.
- Record writer: 64-byte record lines by SH degree, per-tile and per-pixel
  tables, coalesced into aligned 512-byte bursts.
- Build options: the default build has the depth cache, sparsification and
  SH degrees 2 and 3; the minimal build (`rtl/bw_minimal.f`) leaves all three
  out. `MX_DIM` and `GGU_PIPES` set the array side and the pipeline count.

## Using it

| Command | What it does |
| --- | --- |
| `make venv` | Python environment for the reference model (NumPy, ml-dtypes, SciPy, softfloatpy) |
| `make lint` | Verilator `-Wall` and slang on the default and the minimal build |
| `make test` | unit tests, reference-model self-tests and top-level tests |
| `make elab` | synthesis read of both builds, refusing latches, loops and undriven or multiply driven nets |
| `make mutants-ci` | the deliberate test bugs of the units that have passing tests |

CI runs `.ci/run`, which installs what is missing and calls `make lint`,
`make test`, `make elab` and `make mutants-ci`. The commands that name the
team's simulator and synthesis tools are kept in `tools/` (see
`tools/README.rst`).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, file lists `bw_default.f` and `bw_minimal.f` |
| `rtl/include/` | shared localparam include files |
| `sw/` | C register header |
| `dv/` | unit testbenches, top-level testbench, bound assertion checkers, reference model, mutants |
| `doc/` | architecture, interface specification, arithmetic, design review |
| `tools/` | make include for the team's tools |

## Measured results

Figures are from the make target named in each row. The unit-level
measurements drive the unit alone, not the whole block.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| MAC array active fraction, 3x3 FP16 128 to 128, 32x32 outputs | at least 0.90 at 200 cycles of memory latency | 0.956 at unit level with the data resident in the scratchpad model (memory latency not part of the run) | `make perf-mx` |
| Sampler slices per cycle, 128 hypotheses, 4 views, 128 channels | at least 0.9 | 0.959 (row sweep) and 0.952 (column sweep) at unit level, line fills at 200 cycles of latency | `make perf-smp` |
| Gaussians per cycle at SH degree 3, no output backpressure | at least 1.8 | 2.000 on the 32-pipeline core | `make perf-ggu` |
| Position error against float64 | within 2^-18 relative | 5.6e-8 largest, over the 9 job cases with records | `make accuracy` |
| SH error against float64 | within 4 FP16 ulp | 0.5 ulp largest, same cases | `make accuracy` |
| DMA read streaming | 32 B per cycle up to 400 cycles of latency | 1.00 beat per cycle at 400 cycles | `make test-dma` |
| Scratchpad grant bound | stated bound | 19 cycles with ten lanes on one bank; proved at 4 lanes and 2 banks | `make test-spm`, `make formal-spm` |
| RTL line and branch coverage | 90% | 95.2% of lines and 90.8% of branches over 11 units by their own tests | `make coverage` |

The accuracy figures are taken on the reference model's records. The RTL
writes the same bytes wherever its top-level case passes (`make
test-top-cases`). Synthesis results per unit are in `doc/implementation.rst`,
proofs in `doc/formal.rst` and coverage in `doc/coverage.rst`.

## Known issues

Each line is a feature not yet built, a missed target or a failing test,
with its reason. Failing top-level cases stay in the suite and are listed in
`dv/top/known_failures.txt`, where they are reported without failing the run.

- The L0 and L1 emission (soft assignment, depth reliability factor, moment
  matching, representative records and alias entries) is not built. DECIDE
  chooses the path and predicated operations follow it, but EMIT converts
  every row as on the Full path.
- Full-size synthesis of the whole block did not finish (out of time or
  memory). Per-unit synthesis at the slow corner misses 384 MHz in
  `bw_ggu_pipe` by 7.6 ns (the quaternion stage is one cycle), `bw_smp` by
  604 ps, `bw_vec` by 485 ps, `bw_cmd` by 249 ps, `bw_dcache` by 225 ps and
  `bw_mx_pe` by 20 ps (`make synth-<unit>`, `doc/implementation.rst`).
- `make pnr` has not been run on the block: at the layout size it is still far
  above the size the flow takes whole, and `bw_spm` has no size parameter.
  `bw_tile` laid out alone shows setup and hold violations on the reset paths.
  No gate-level simulation or equivalence result exists yet.
- `bw_mx_abuf` (131,072 bits) and `bw_ggu_queue` (4,424 bits) are flop arrays
  instead of RAM wrappers, and synthesis accepts them only with a raised
  memory limit.
- The MAC-array target is measured at unit level with resident data, not at
  200 cycles of memory latency with DMA streaming. CONV has no weight ring, so
  a 3x3 128 to 128 layer takes four operations.
- With the depth cache on, the sampler hashes each pixel (K x C/32 cycles)
  without overlapping the search, so cached batches run below the measured
  rate. Sample mode shares lanes with tap reads and is expected near 0.8
  slices per cycle (not measured).
- `bw_vec` runs one micro-operation at a time (a 64-pixel softmax over 256
  hypotheses takes about 60k cycles), and its branch coverage is 61.7%
  because most reciprocal-table entries are never reached.
- Coverage of `bw_ggu` and of the top-level tests was not measured, so
  `make coverage` fails and is not part of CI.
- The top-level regression runs in the team simulator. The Verilator build of
  the top-level testbench (`TOP_ENGINE=vl`) was not run end to end.
- The `bw_mx` checker `a_idle_quiet` fired once in a Verilator run of
  `e2e_small` and has not been reproduced or explained.
- A bound checker of the DMA reorder buffer fires on `compute_mix` when read
  data of different IDs is interleaved and the memory model accepts 64 reads.
- Read streaming drops to about 0.85 beats per cycle when the memory returns
  read bursts in random order, and a long load delays loads of other streams.
- Deconvolution and the GEMM attention modes are reserved encodings (illegal
  instruction). INT8 GEMM is plain only.
- Proof depths: the command-processor proof reaches depth 8 (3 operations in
  flight), the DMA proof about four delivered beats, the depth-cache lag-order
  proof 30 cycles, and the T = 8 tile-order proof needs over 20 minutes, so
  it runs on its own target (`make formal-tile-t8`).
- `make mutants-ci` runs the 16 rows of common, spm, reg, dma, wr, smp and
  dcache, all killed. The 14 rows of cmd, mx, vec, tile and ggu have not
  finished a run: in the first attempt a mutated `bw_cmd` kept its testbench
  running past the runner's time-out, so those units stay out of
  `dv/mutants/ci_units.txt` until their rows have been run.
- Two FRAME fences in a row pulse `frame_start` on two consecutive cycles.
- The review cases that need top-level runs at two memory latencies (two
  faults in adjacent operations, two faults in one EMIT) and the record-rate
  measurement against the write bound are not run yet.
- Top-level case `hazard_mix_1` fails on a bound checker of the DMA reorder
  buffer (read client 2), although every byte it writes matches the model.
  It is not yet known whether the checker or the RTL is wrong.
- Top-level case `big_map` (a sampled map three times the feature region)
  reaches the 5,000,000-cycle watchdog without the done interrupt, with the
  same checker firing. `e2e_medium`, `t32_c256_d256` and the full sweep
  (`make test-top-sweep`) were not run.
