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
  DMA streams with a load engine each (1D to 3D, any DRAM byte alignment,
  parity split on the scratchpad side, in order within a stream and with no
  head-of-line blocking across streams), read data accepted in any return
  order and interleaved by ID, tap-cache fills, record writes and
  hyperplane-table loads.
- 448 KB scratchpad in 28 banks with ten lanes and one aging arbiter per bank.
- 32x32 output-stationary MAC array, FP16 with FP32 accumulation and INT8
  with INT32 accumulation in every mode: implicit im2col for kernels 1x1 to
  7x7 at stride 1 or 2 with a weight-ring address rule, deconvolution at
  stride 2 with kernels 2x2 to 4x4 walked without a zero-inserted copy, GEMM
  plain, A-transposed and B-transposed, and attention scores (Q K^T with the
  1/sqrt(d) scale in the drain) and context over 1 to 8 heads with per-head
  strides. Activations and weights are held in two RAM banks each that
  alternate between fill and read, behind a skewed transpose.
- 32-lane FP32 vector unit built as a streaming pipeline: LayerNorm, folded
  BatchNorm, ReLU, GELU, sigmoid, windowed softmax, sum, max, mean, depth
  expectation with depth-cache commits and per-tile statistics.
- Bilinear sampler with per-plane FP32 homographies, a tap cache of 4x2
  quarter-pixel lines in four bank groups, and matching-cost dot products.
  The next BILINEAR is loaded and its pixels hashed while the current one
  runs.
- Depth-reuse cache: hyperplane signatures of 8 to 32 bits, a 64-entry CAM
  with XOR-popcount and a pipelined minimum tree, exact LRU, windows of D/R
  hypotheses clamped to the range, and commits applied exactly L lookups late.
- Tile scheduler: border clipping, probes first by the probe-count formula of
  "SCARF: A Scene-Adaptive Accelerator for Generalizable 3D Gaussian Splatting
  Encoders" (section "Stage 3: SAES Adaptive Materialization"), gather in
  batches of up to 64 pixels, strict L0/L1/Full decision, and EMIT on every
  path. On L0 and L1 the tile keeps the probe results, computes the
  soft-assignment weights on its own 32-lane distance datapath (with the
  depth reliability factor on L1), interpolates depth and position through
  the same extended-precision chain as the Gaussian unit, and writes one
  moment-matched representative per probe with an alias entry for every
  absorbed pixel.
- 32 Gaussian pipelines behind a two-wide dispatcher: extended-precision
  back-projection, quaternion normalisation by one reciprocal and a Newton
  step, covariance as an exactly symmetric upper triangle, fixed-point
  Wigner-D rotation of SH bands 1 to 3 (R, D2 and D3 at 39, 38 and 37
  fraction bits), sigmoid opacity.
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
| `make mutants-ci` | the deliberate test bugs of the units listed in `dv/mutants/ci_units.txt` |
| `make test-top-sweep` | every top-level case at 60, 200 and 400 cycles of latency with three backpressure seeds (outside CI) |
| `make accuracy` | position and SH errors of the model against float64 |
| `make perf-mx`, `perf-smp`, `perf-ggu`, `perf-vec`, `perf-tile` | unit-level throughput measurements |
| `make perf-mx-top`, `perf-smp-top`, `perf-records-top` | throughput through the top level, from the performance counters |
| `make formal`, `make coverage` | proofs at small sizes, line and branch coverage (outside CI) |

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
| MAC array active fraction, 3x3 FP16 128 to 128, 32x32 outputs | at least 0.90 at 200 cycles of memory latency | 0.911 at full size, input rows and weights streamed into the scratchpad by DMA at 200 cycles of latency (CONV without the weight ring, weights loaded once) | `make perf-mx-top` |
| Same layer at unit level | | 0.975 with the data resident in a scratchpad model (memory latency not part of the run) | `make perf-mx` |
| Sampler slices per cycle, 128 hypotheses, 4 views, 128 channels | at least 0.9 | 0.960 (row sweep) and 0.953 (column sweep) at unit level with line fills at 200 cycles of latency; 0.738 with the depth cache on and hitting (K = 32, R = 8); 0.689 in sample mode | `make perf-smp` |
| Same, through the top level | at least 0.9 | 0.325 at 200 cycles of latency | `make perf-smp-top` |
| Sampler outside the hash condition (K = 32, V = 2, D = 128, R = 8) | the specification's 0.5 | 0.503 | `make perf-smp` |
| Gaussians per cycle at SH degree 3, no output backpressure | at least 1.8 at the unit's ports | 2.000 with the core fed directly; 0.333 at the unit's ports | `make perf-ggu` |
| Vector passes per cycle, 64 pixels: softmax with expectation at D = 128 and 256, LayerNorm at 256 channels | at least 0.8 | 0.151, 0.193 and 0.269 | `make perf-vec` |
| EMIT cycles per pixel on L0 and L1 tiles | the rate of a Full tile (3.0) or better | 159.8 (L0) and 155.9 (L1) | `make perf-tile` |
| Position error against float64 | within 2^-18 relative | 5.6e-8 largest over every record of the cases | `make accuracy` |
| SH error against float64 | within 4 FP16 ulp | 0.50 ulp largest for coefficient magnitudes up to 2^8, over every record and the directed near-zero set | `make accuracy` |
| DMA read streaming | 32 B per cycle up to 400 cycles of latency | 1.00 beat per cycle from 60 to 400 cycles, in order, in random order and interleaved by ID; 0.847 at 400 cycles with every beat interleaved | `make test-dma` |
| DMA loads on two streams | no head-of-line blocking | four 1 KB loads on one stream retire by cycle 705 (60 cycles of latency) and 1,126 (400) while a 64 KB load on another stream runs to 2,734 and 3,165 | `make test-dma` |
| Record write rate against min(32, 4096 / (latency + 16)) B per cycle | reported against the bound | 15.8, 11.8 and 6.75 B per cycle at 60, 200 and 400 cycles (49, 62 and 69 percent of the bound) | `make perf-records-top` |
| Scratchpad grant bound | stated bound | 19 cycles with ten lanes on one bank; proved at 4 lanes and 2 banks | `make test-spm`, `make formal-spm` |
| RTL line and branch coverage | 90% | not measured on this release (see known issues) | `make coverage` |

The accuracy figures are taken on the reference model's records. The RTL
writes the same bytes wherever its top-level case passes (`make
test-top-cases`). Synthesis results per unit are in `doc/implementation.rst`,
proofs in `doc/formal.rst` and coverage in `doc/coverage.rst`.

## Known issues

Each line is a feature not yet built, a missed target or a failing test,
with its reason. Failing top-level cases stay in the suite and are listed in
`dv/top/known_failures.txt`, where they are reported without failing the run.

- One Gaussian pipeline is 403,982 cells against a budget of 150,000 and
  misses 384 MHz by about 7.6 ns (`make synth-ggu-pipe`), because its stages
  still hold whole wide products and sums in one cycle. The products are not
  yet split into 24x24 steps over the 16 phases, the D3 recurrence terms are
  not computed once and reused, its constants still come from a ROM into
  general multipliers, and position and Sigma have operators of their own.
- The Gaussian unit reads attributes on one scratchpad lane and its ports are
  one Gaussian wide, so it passes 0.333 Gaussians per cycle at its ports
  against 1.8 (`make perf-ggu`). The four attribute lanes are not built.
- Full-size synthesis of the whole block (`make synth`) was not run. Per-unit
  synthesis misses 384 MHz register to register in `bw_ggu_pipe` (7.6 ns),
  `bw_tile` (3,331 ps in its copy of the extended position chain, about
  1,850 ps on the lane command path), `bw_smp` (460 ps), `bw_vec` (412 ps),
  `bw_mx` at `MX_DIM=8` (355 ps), `bw_dcache` (290 ps) and `bw_mx_pe`
  (61 ps), and `bw_dma` by 6 ps on one input path (`make synth-<unit>`,
  `doc/implementation.rst`). Most of the smp, dcache and mx paths lie inside
  the shared FP32 add, multiply, multiply-add and FP16 multiply-add blocks.
  Full-size `make synth-mx` did not finish.
- `bw_vec` uses its own deeper-pipelined copies of the FP32 adder,
  multiplier, exponential, reciprocal and root, compared bit for bit with
  the shared blocks by `make test-vec`. The shared library has not been
  retimed to them, so the other units keep the shorter pipelines.
- `bw_vec` reaches 0.151 and 0.193 vector passes per cycle on softmax with
  expectation and 0.269 on LayerNorm (`make perf-vec`) against 0.8. Its one
  scratchpad lane caps these at 0.4 and 0.75, and the drains between the
  dependent steps of a pixel group cost the rest. It is about 998,000 cells,
  twice the unit it replaced, because every chain stage carries 1,024 bits.
- An L0 or L1 EMIT takes about 160 cycles per absorbed pixel against 3.0 on
  the Full path (`make perf-tile`), because the probe lanes take one pixel at
  a time.
- A CONV cannot stream its weights through the weight ring, because the
  scoreboard holds a DMA load into a range that a CONV reads until the CONV
  retires. `make perf-mx-top` therefore loads the weights of each
  output-channel group once, and a 3x3 128 to 128 layer takes one CONV per
  group.
- A deconvolution runs one output row of one parity class at a time and uses
  few rows of the array (there is no target for it). One-word GEMM passes
  drain at about three cycles in four, because the drain's write queue is
  shorter than its pipeline.
- The sampler misses 0.9 slices per cycle with the depth cache hitting
  (0.738) and in sample mode (0.689) at unit level, because each hitting
  batch waits for about 290 new lines from the fill stream and each sample
  operation starts its fills only after the previous one drains. Through the
  top level it reaches 0.325, with the AXI read channel 97 percent busy with
  fills.
- Record writes reach 49, 62 and 69 percent of the write bound at 60, 200
  and 400 cycles of latency (`make perf-records-top`). Write streaming at
  400 cycles is about 0.32 beats per cycle with 8 writes outstanding.
- Read streaming at a fixed 400 cycles with every beat interleaved among the
  bursts due is 0.847 beats per cycle (`make test-dma`, listed there as
  known), because 32 outstanding reads cannot cover the latency plus the
  spread.
- Top-level case `big_map` is slow, not stuck: at the layout size it needs
  7,758,541 cycles at 60 cycles of latency with every byte equal to the
  model, past the 5,000,000-cycle budget of the short runs. It runs in `make
  test-top-sweep` with a raised budget, but its runs at 200 and 400 cycles
  were not completed.
- `make test-top-sweep` was not run in full. `e2e_medium`, `t32_c256_d256`,
  `grid_v3_c128_d128`, `grid_v4_c64_d64` and `grid_wide_d256` have not run
  on the RTL.
- The Verilator build of the top-level testbench (`TOP_ENGINE=vl`, about
  157 MB of C++) has not finished compiling, so the top-level tests have no
  coverage and the `bw_mx` checker `a_idle_quiet`, which fired once in a
  Verilator run of `e2e_small`, was not re-run there. An abort fault that
  let the MAC array's walks issue reads while idle was found and fixed in
  `make test-mx`, and is the likely cause.
- `make coverage` was not re-run after the changes to `bw_ggu`, `bw_mx`,
  `bw_tile`, `bw_vec`, `bw_smp` and `bw_dma`, and coverage and formal are not
  part of CI. `bw_vec` alone gave 99.5% of lines and 98.4% of branches in a
  build by hand with the coverage flags.
- Mutants M40 and M41 (`bw_vec`) and M32 (`bw_tile`) survive, and M04 and
  M38 (`bw_tile`) were not run, so vec and tile are not in the CI mutant
  list. M40 only zero-extends a reset value and M32 writes probe-table
  entries past the probe count that are never read, but neither is proved
  equivalent. The two waived rows (M17 and M20) were shown equivalent with
  Yosys's `equiv_simple` by hand, not by a committed eqy run.
- Above coefficient magnitudes of about 2^8 the SH bound of the
  specification grows as 0.5 + 0.0129 M ulp in band 3 (8.1 ulp measured at
  M near 57,000), so the 4-ulp target is not held there. The bound is taken
  against the view rotation as given in FP32, which is about 2^-24 from
  orthogonal.
- The model does not count busy, MAC-active or stall cycles, so those
  counters are checked at the top level only within a window (busy) or not
  at all (MAC-active and stall).
- `make pnr` has not been run on the block, and no gate-level simulation or
  equivalence result exists yet. `bw_tile` laid out alone earlier showed
  setup and hold violations on the reset paths.
- Proof depths: the command-processor proof reaches depth 8 (3 operations in
  flight), the DMA proof about four delivered beats (not re-measured after
  the read channel gained a register), the depth-cache lag-order proof 30
  cycles, and the T = 8 tile-order proof needs over 20 minutes, so it runs
  on its own target (`make formal-tile-t8`).
- `bw_mx.v` (721 lines) and `bw_vec.v` (881 lines) are over the 600-line
  guide for one file.
