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
      bw_spm: 448 KB scratchpad, 28 banks, 15 lanes, aging arbiters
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
- 448 KB scratchpad in 28 banks with fifteen lanes and one aging arbiter per
  bank.
- 32x32 output-stationary MAC array, FP16 with FP32 accumulation and INT8
  with INT32 accumulation in every mode: implicit im2col for kernels 1x1 to
  7x7 at stride 1 or 2 with a weight-ring address rule, deconvolution at
  stride 2 with kernels 2x2 to 4x4 walked without a zero-inserted copy, GEMM
  plain, A-transposed and B-transposed, and attention scores (Q K^T with the
  1/sqrt(d) scale in the drain) and context over 1 to 8 heads with per-head
  strides. Activations and weights are held in two RAM banks each that
  alternate between fill and read, behind a skewed transpose. Weights stream
  through a four-slot ring while one CONV runs over every output-channel
  group, from a cold start or preloaded.
- 32-lane FP32 vector unit built as a streaming pipeline: LayerNorm, folded
  BatchNorm, ReLU, GELU, sigmoid, windowed softmax, sum, max, mean, depth
  expectation with depth-cache commits and per-tile statistics.
- Bilinear sampler with per-plane FP32 homographies, a tap cache of 4x2
  quarter-pixel lines in four bank groups, and matching-cost dot products.
  The next BILINEAR is loaded and its pixels hashed while the current one
  runs, and its taps follow the current one's into the pipeline when mode,
  cache region and map range match.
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
  absorbed pixel. Representatives mix the probes' SH as FP32 values and
  round once to FP16.
- 32 Gaussian pipelines behind a two-wide dispatcher: extended-precision
  back-projection, quaternion normalisation by one reciprocal and a Newton
  step, covariance as an exactly symmetric upper triangle, fixed-point
  Wigner-D rotation of SH bands 1 to 3 (R, D2 and D3 at 39, 38 and 37
  fraction bits) with each recurrence product formed once and shared by the
  lanes, sigmoid opacity.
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
| `make mutants-proof` | equivalence proofs of the surviving deliberate test bugs listed in `dv/mutants/proofs.txt` |
| `make test-top-sweep` | every top-level case at 60, 200 and 400 cycles of latency with three backpressure seeds (outside CI) |
| `make accuracy` | position and SH errors of the model against float64 |
| `make perf-mx`, `perf-smp`, `perf-ggu`, `perf-vec`, `perf-tile` | unit-level throughput measurements |
| `make perf-mx-top`, `perf-mx-ring-top`, `perf-smp-top`, `perf-records-top` | throughput through the top level, from the performance counters |
| `make formal` | proofs at small sizes |
| `make coverage` | line and branch coverage (outside CI) |
| `make synth`, `make synth-<unit>` | synthesis of the whole block at full size (bottom-up, by unit) or of one unit (outside CI) |

CI runs `.ci/run`, which installs what is missing and calls `make lint`,
`make test`, `make formal`, `make mutants-proof`, `make elab` and
`make mutants-ci`. The commands that name the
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
| MAC array active fraction, 3x3 FP16 128 to 128, 32x32 outputs | at least 0.90 at 200 cycles of memory latency | 0.924 at full size, input rows and weights streamed into the scratchpad by DMA at 200 cycles of latency, weights of each output-channel group loaded once | `make perf-mx-top` |
| Same layer, one CONV per four-row band over all output groups with the weights streaming through the weight ring | at least 0.90 | 0.915 (cold ring start) | `make perf-mx-ring-top` |
| Same layer at unit level | | 0.969 with the data resident in a scratchpad model (memory latency not part of the run) | `make perf-mx` |
| One-word GEMM passes at `MX_DIM=8` | | 0.979 | `make perf-mx-gemm` |
| Sampler slices per cycle, 128 hypotheses, 4 views, 128 channels | at least 0.9 | 0.959 (row sweep) and 0.958 (column sweep) at unit level with line fills at 200 cycles of latency; 0.776 with the depth cache on and hitting (K = 32, R = 8); 0.962 in sample mode | `make perf-smp` |
| Same, through the top level | at least 0.9 | 0.967 at full size with line fills served by the AXI memory model at 200 cycles of latency (4,096-word tap-cache region, 393,216 slices in 406,728 busy cycles) | `make perf-smp-top` |
| Sampler outside the hash condition (K = 32, V = 2, D = 128, R = 8) | the specification's (D/R)(V-1)/K = 0.5 | 0.499 | `make perf-smp` |
| Gaussians per cycle at SH degree 3, no output backpressure | at least 1.8 at the unit's ports | 2.001 at the unit's ports with a scratchpad model behind its four attribute lanes; 2.000 with the core fed directly | `make perf-ggu` |
| Vector passes per cycle, 64 pixels: softmax with expectation at D = 128 and 256, LayerNorm at 256 channels | at least 0.8 | 0.725, 0.820 and 0.808 | `make perf-vec` |
| EMIT cycles per pixel on L0 and L1 tiles | the rate of a Full tile (3.1 measured) or better | 14.7 (L0) and 14.2 (L1) at 32 channels, 23.9 (L0, 64 channels), 35.8 (L1, 128 channels) | `make perf-tile` |
| Position error against float64 | within 2^-18 relative | 5.6e-8 largest over 16,488 Gaussian conversions and 1.6e-6 over 801 L0 and L1 representatives, every record of the cases | `make accuracy` |
| SH error against float64 | within 4 FP16 ulp | 0.50 ulp largest over the conversions for coefficient magnitudes up to 2^8 and over the directed near-zero set; 0.63 ulp on the representatives (none of 21,300 outputs above 4 ulp) | `make accuracy` |
| DMA read streaming | 32 B per cycle up to 400 cycles of latency | 1.00 beat per cycle from 60 to 400 cycles, in order, in random order and interleaved by ID; 0.847 at 400 cycles with every beat interleaved | `make test-dma` |
| DMA loads on two streams | no head-of-line blocking | four 1 KB loads on one stream retire by cycle 705 (60 cycles of latency) and 1,126 (400) while a 64 KB load on another stream runs to 2,734 and 3,165 | `make test-dma` |
| Record write rate against min(32, 4096 / (latency + 16)) B per cycle | reported against the bound | 15.3, 11.5 and 6.65 B per cycle at 60, 200 and 400 cycles (48, 61 and 68 percent of the bound), on the RTL this release started from | `make perf-records-top` |
| Scratchpad grant bound | stated bound | 23 cycles with fifteen lanes on one bank; proved at 4 lanes and 2 banks | `make test-spm`, `make formal-spm` |
| RTL line and branch coverage | 90% | 98.9% of lines and 97.4% of branches merged over the unit tests of eleven units (lowest `bw_mx`, 93.8% and 91.2%), on the RTL this release started from; `bw_vec` and the top level not measured (see known issues) | `make coverage-<unit>`, merged as by `make coverage-report` |
| Whole block at full size | no negative register-to-register slack at 384 MHz | 18.5 million cells, 2.99 mm2, worst register to register -599 ps (inside a Gaussian pipeline), layout estimate -457 ps (`bw_tile`), timed part by part | `make synth` |

The accuracy figures are taken on the reference model's records. The RTL
writes the same bytes wherever its top-level case passes (`make
test-top-cases`). Synthesis results per unit are in `doc/implementation.rst`,
proofs in `doc/formal.rst`, coverage in `doc/coverage.rst` and the error,
reset and counter tests in `doc/verification.rst`.

## Known issues

Each line is a feature not yet built, a missed target or a failing test,
with its reason. Failing top-level cases stay in the suite and are listed in
`dv/top/known_failures.txt`, where they are reported without failing the run.

- One Gaussian pipeline is 353,766 cells against a budget of 150,000
  (`make synth-ggu-pipe`). The recurrence products are now formed once per
  phase and shared by the lanes, but the recurrence constants are still
  general products (eleven of 41x48 bits), and position, Sigma and the
  sigmoid keep operators of their own. Applying the constants by shifts and
  adds needs the specification to move the truncation of U, V' and W'
  behind the constant, which changes every D entry and the reference model.
- Unit synthesis misses 384 MHz register to register in `bw_ggu_pipe`
  (381 ps, in the split-product adders and the covariance's squared-scale
  fan-out), `bw_tile` (493 ps inside the position chain's multiply-add,
  418 and 381 ps inside the library exponential and reciprocal, 172 ps on
  the BEGIN tile index), `bw_mx` (257 ps at `MX_DIM=8`, 364 ps at full size,
  inside `bw_fp16_mac` and `bw_fp32_mul`), `bw_vec` (313 ps, inside the
  shared reciprocal and exponential and the operand selects ahead of them),
  `bw_smp` (234 ps) and `bw_dcache` (202 ps), see `doc/implementation.rst`.
  The shared FP stages each hold one product or one add, and synthesis's own
  layout estimate meets the clock on most of them, but its report times the
  same ripple chains about 10 percent slower. A trial with the synthesis
  target set 12 percent inside the clock met every path of `bw_dcache`
  (+13 ps) for 0.25 percent more area, and is not adopted yet.
- `make synth` runs the block part by part at full size and misses 384 MHz
  by 599 ps register to register, on the phase decode inside a Gaussian
  pipeline (`doc/implementation.rst`). A flat run of the whole block does
  not finish, so no stitched full-size netlist is written.
- The FP32 multiply-add takes seven stages (multiply 3, add 4) against the
  four of the requirements, because a stage holds at most one 24x24 product
  or one 32-bit add at 384 MHz. The exponential takes 9 stages and the root
  8 for the same reason.
- `bw_vec` reaches 0.725 vector passes per cycle on softmax with expectation
  at D = 128 against 0.8 (`make perf-vec`). The 64 pixels make one group per
  context, so nothing hides the last waits, and softmax's 512 result words
  share one write lane. The unit is 1.08 million cells (`make synth-vec`).
- An L0 or L1 EMIT at 32 channels takes 14.7 (L0) and 14.2 (L1) cycles per
  absorbed pixel against 3.1 on the Full path (`make perf-tile`). The frame
  is set by the two scans over the probes (|P| + 2 cycles) or the nine
  moment products (10 cycles), and each batch waits about 200 cycles for its
  last alias, mostly in the serial sums whose order the specification fixes.
- The sampler reaches 0.776 slices per cycle against 0.9 with the depth
  cache hitting (`make perf-smp`), because the fill stream limits it: over
  four batches 2,832 lines are filled but only 1,620 are distinct, as the
  512-line region evicts lines a later batch needs again.
- One-word GEMM passes at `MX_DIM=32` stall on the drain of the previous
  pass, because its 128 entries take about as long as the pass. A
  deconvolution runs one output row of one parity class at a time and uses
  few rows of the array (there is no target for it).
- In the weight-ring program (`make perf-mx-ring-top`, 0.915) the array
  still waits about 2,400 cycles at the start and about 900 cycles per band
  on weights, activation fill and drain, because the next CONV's activation
  fill does not start during the current drain and a weight chunk can land
  after the group that needs it starts, so the array is not yet free of
  waits on a weight switch.
- `bw_tile` sends and takes one Gaussian a cycle, so lane 1 of the two-wide
  `bw_ggu` ports is tied off at the top. The 1.8 target is met at the
  unit's own ports.
- Record writes reach 48, 61 and 68 percent of the write bound at 60, 200
  and 400 cycles of latency (`make perf-records-top`). Write streaming at
  400 cycles is about 0.32 beats per cycle with 8 writes outstanding.
- Read streaming at a fixed 400 cycles with every beat interleaved among the
  bursts due is 0.847 beats per cycle (`make test-dma`, listed there as
  known), because 32 outstanding reads cannot cover the latency plus the
  spread.
- `e2e_medium` and `t32_c256_d256` have not completed on the RTL.
  `e2e_medium` passed 1,500,000 cycles at 60 cycles of latency with no
  failed check before it was stopped, so neither case has a measured cycle
  budget. `big_map` is slow, not stuck (7,758,541 cycles at 60 cycles of
  latency, past the budget of the short runs), and has not run at 200 and
  400 cycles. `grid_v3_c128_d128` passes at 60, 200 and 400 cycles with
  identical outputs (`make test-top-cases`, outside CI).
- `make test-top-sweep` has run only at 200 cycles of latency with seeds 1
  and 2 (89 passing runs of 53 cases), on the RTL this release started
  from.
- The top-level case runner aborted in Verilator because a conditional
  string argument to a waiting task was freed twice. The testbench is fixed,
  but no top-level case has yet run to its end in Verilator, so top-level
  coverage is unmeasured and the `bw_mx` checker `a_idle_quiet`, which fired
  once in a Verilator run of `e2e_small` with an unrecorded seed, is not
  shown to be gone. `bw_vec` has no coverage figure, and the other units'
  figures predate this release's changes. Coverage is therefore not part of
  CI.
- The stall counter is checked exactly only as zero on `fence_only` and
  `stall_free`, and otherwise against lower bounds, because its count
  depends on timing. The busy-cycle counter is checked against the cycles
  seen from START.
- Mutant M32 (`bw_tile`) cannot be proved by eqy, which has no way to take
  the induction invariant it needs. It is proved by the miter of `make
  formal-tile` instead and is the only waived row. `make mutants-proof`
  takes about 24 minutes at two jobs on a loaded machine, because eqy splits
  `bw_vec_chain` into 1,440 partitions. Rows of code rewritten in earlier
  releases that left the table were not replaced by new draws.
- Above coefficient magnitudes of about 2^8 the SH bound of the
  specification grows as 0.5 + 0.0129 M ulp in band 3 (8.1 ulp measured at
  M near 57,000), so the 4-ulp target is not held there. The bound is taken
  against the view rotation as given in FP32, which is about 2^-24 from
  orthogonal.
- `.ci/run` took 31.6 minutes on 8 cores with an empty HOME in a clean
  clone (lint 4.3, tests with the proofs and the mutant equivalence jobs
  16.2, mutants 10.5), against an aim of half an hour.
- `make pnr` has not been run on the block, and no gate-level simulation or
  equivalence result exists yet.
- Proof depths: the command-processor proof reaches depth 8 (3 operations in
  flight), the DMA proof about four delivered beats, the depth-cache
  lag-order proof 30 cycles, and the T = 8 tile-order proof needs over
  20 minutes, so it runs on its own target (`make formal-tile-t8`).
