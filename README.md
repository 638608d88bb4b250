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
- FP16 and FP32 arithmetic from one library of pipelined operators. Every
  FP32 multiply that feeds an add is one fused multiply-add, rounded once,
  in four stages (the MAC-array drain, the homography, the depth-cache
  position, the tile lanes and the vector chain), and every operator meets
  384 MHz when synthesized alone.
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
| `make formal` | proofs at small sizes |
| `make mutants-ci` | the deliberate test bugs of the units listed in `dv/mutants/ci_units.txt` |
| `make mutants-proof` | equivalence proofs of the surviving deliberate test bugs listed in `dv/mutants/proofs.txt` |
| `make test-top-sweep` | every top-level case at 60, 200 and 400 cycles of latency with three backpressure seeds |
| `make accuracy` | position and SH errors of the model against float64 |
| `make perf-mx`, `perf-smp`, `perf-ggu`, `perf-vec`, `perf-tile` | unit-level throughput measurements |
| `make perf-mx-top`, `perf-mx-ring-top`, `perf-smp-top`, `perf-records-top` | throughput through the top level, from the performance counters |
| `make coverage` | line and branch coverage of the unit and top-level tests in Verilator, and the test plan's cover points |
| `make synth`, `make synth-<unit>`, `make synth-fp` | synthesis of the whole block at full size (bottom-up, by unit), of one unit, or of each FP operator alone |
| `make pnr`, `make pnr-<unit>` | layout of each unit at `MX_DIM=8`, `GGU_PIPES=8`, with the equivalence check of the routed netlist, and the layout table (`make pnr-report`) |
| `make gate-reset-reg` | the synthesized and routed `bw_reg` netlist leaving reset from unknown values |

CI runs `.ci/run`, which installs what is missing and calls `make lint`,
`make test`, `make formal`, `make mutants-proof`, `make elab` and
`make mutants-ci`, each with as many jobs as the cores the run may use. CI
leaves out `make coverage`, `make accuracy`, the top-level throughput
targets, `make test-top-sweep` and the long top-level cases, `make synth`,
`make pnr` and the gate-level test. The commands that name the team's
simulator, synthesis, layout and equivalence tools are kept in `tools/` (see
`tools/README.rst`).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, file lists `bw_default.f` and `bw_minimal.f` |
| `rtl/include/` | shared localparam include files |
| `sw/` | C register header |
| `dv/` | unit testbenches, top-level testbench, bound assertion checkers, reference model, mutants |
| `doc/` | architecture, interface specification, arithmetic, design review |
| `syn/` | synthesis constraints, layout configuration and the layout report scripts |
| `tools/` | make include for the team's tools |

## Measured results

Figures are from the make target named in each row. The unit-level
measurements drive the unit alone, not the whole block. Rows that say "on
the RTL before the fused multiply-add" were not measured again on this RTL.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| MAC array active fraction, 3x3 FP16 128 to 128, 32x32 outputs | at least 0.90 at 200 cycles of memory latency | 0.924 at full size, input rows and weights streamed into the scratchpad by DMA at 200 cycles of latency, weights of each output-channel group loaded once, on the RTL before the fused multiply-add | `make perf-mx-top` |
| Same layer, one CONV per four-row band over all output groups with the weights streaming through the weight ring | at least 0.90 | 0.915 (cold ring start), on the RTL before the fused multiply-add | `make perf-mx-ring-top` |
| Same layer at unit level | | 0.969 with the data resident in a scratchpad model, on the RTL before the fused multiply-add | `make perf-mx` |
| One-word GEMM passes at `MX_DIM=8` | | 0.979 | `make perf-mx-gemm` |
| Sampler slices per cycle, 128 hypotheses, 4 views, 128 channels | at least 0.9 | 0.959 (row sweep) and 0.958 (column sweep) at unit level with line fills at 200 cycles of latency; 0.776 with the depth cache on and hitting (K = 32, R = 8); 0.962 in sample mode | `make perf-smp` |
| Same, through the top level | at least 0.9 | 0.967 at full size with line fills served by the AXI memory model at 200 cycles of latency, on the RTL before the fused multiply-add | `make perf-smp-top` |
| Sampler outside the hash condition (K = 32, V = 2, D = 128, R = 8) | the specification's (D/R)(V-1)/K = 0.5 | 0.499 | `make perf-smp` |
| Gaussians per cycle at SH degree 3, no output backpressure | at least 1.8 at the unit's ports | 2.001 at the unit's ports with a scratchpad model behind its four attribute lanes; 2.000 with the core fed directly | `make perf-ggu` |
| Vector passes per cycle, 64 pixels: softmax with expectation at D = 128 and 256, LayerNorm at 256 channels | at least 0.8 | 0.730, 0.833 and 0.817 | `make perf-vec` |
| EMIT cycles per pixel on L0 and L1 tiles | the rate of a Full tile (3.0 measured) or better | 14.6 (L0) and 14.1 (L1) at 32 channels, 23.7 (L0, 64 channels), 35.6 (L1, 128 channels) | `make perf-tile` |
| Position error against float64 | within 2^-18 relative | 5.7e-8 largest over 16,488 Gaussian conversions and 1.3e-6 over 801 L0 and L1 representatives, every record of the cases | `make accuracy` |
| SH error against float64 | within 4 FP16 ulp | 0.50 ulp largest over the conversions for coefficient magnitudes up to 2^8 and over the directed near-zero set; 0.63 ulp on the representatives of the cases; up to 63.7 ulp on the directed representatives whose SH cancel at magnitudes of 2^8, within the specification's bound (see known issues) | `make accuracy` |
| DMA read streaming | 32 B per cycle up to 400 cycles of latency | 1.00 beat per cycle from 60 to 400 cycles, in order, in random order and interleaved by ID; 0.847 at 400 cycles with every beat interleaved | `make test-dma` |
| DMA loads on two streams | no head-of-line blocking | four 1 KB loads on one stream retire by cycle 705 (60 cycles of latency) and 1,126 (400) while a 64 KB load on another stream runs to 2,734 and 3,165 | `make test-dma` |
| Record write rate against min(32, 4096 / (latency + 16)) B per cycle | reported against the bound | 15.3, 11.5 and 6.65 B per cycle at 60, 200 and 400 cycles (48, 61 and 68 percent of the bound), on an earlier RTL | `make perf-records-top` |
| Scratchpad grant bound | stated bound | 23 cycles with fifteen lanes on one bank; proved at 4 lanes and 2 banks | `make test-spm`, `make formal-spm` |
| FP operators alone at 384 MHz | no negative register-to-register slack | every operator met: fused multiply-add +133 ps, multiplier +148, adder +458, FP16 multiply-add +209, reciprocal +33, root +53, exponential +89, integer conversion +422 ps | `make synth-fp32-fma`, `make synth-fp` |
| Units at 384 MHz | no negative register-to-register slack | missed inside the shared operators (see known issues): `bw_vec` -200 ps, `bw_ggu_pipe` -200 ps, `bw_tile` -412 ps, `bw_mx` -535 ps at `MX_DIM=8`, `bw_smp` -223 ps, `bw_dcache` -177 ps | `make synth-<unit>` and the rows of `doc/implementation.rst` |
| One Gaussian pipeline | at most 300,000 cells | 354,905 | `make synth-ggu-pipe` |
| Layout at `MX_DIM=8`, `GGU_PIPES=8`, unit by unit | routed, no DRC violation, no negative slack at WC and BC, proved equal to the RTL | `bw_reg` and `bw_cmd` met and proved; `bw_wr` -9 ps setup at WC on an input path; `bw_dma` met, equivalence undecided; the other units not laid out | `make pnr-<unit>` |
| RTL line and branch coverage | 90% | measured on an intermediate RTL of this release for seven units (`bw_mx` lowest, 93.4% of lines and 92.4% of branches); the other units and the top level not measured (see known issues) | `make coverage` |
| Whole block at full size | no negative register-to-register slack at 384 MHz | not run on this RTL; on the RTL before the fused multiply-add 18.5 million cells and -599 ps | `make synth` |

The accuracy figures are taken on the reference model's records. The RTL
writes the same bytes wherever its top-level case passes (`make
test-top-cases`). Synthesis results per unit are in `doc/implementation.rst`,
proofs in `doc/formal.rst`, coverage in `doc/coverage.rst` and the error,
reset and counter tests in `doc/verification.rst`.

## Known issues

Each line is a feature not yet built, a missed target or a failing test,
with its reason. Failing top-level cases stay in the suite and are listed in
`dv/top/known_failures.txt`, where they are reported without failing the run.

- Register-to-register slack is still negative in unit synthesis, now only
  inside the shared FP operators where a unit places many of them: `bw_vec`
  -200 ps (multiplier, exponential, root, fused multiply-add and reciprocal
  stages), `bw_ggu_pipe` -200 ps, `bw_tile` -412 ps (inside the extended
  multiply-add of a position chain's extrinsic half),
  `bw_mx` -535 ps at `MX_DIM=8` (the first stage of the retimed
  `bw_fp16_mac` in the elements, where the operand shift and the start of
  the reduction share a stage), `bw_smp` -223 ps (an FP16
  multiply-add of the matching cost) and `bw_dcache` -177 ps (`doc/implementation.rst`). Each operator meets the clock alone
  (`make synth-fp`, `make synth-fp32-fma`), and the units' own logic meets
  it. In a unit, the subtract flag of the fused multiply-add's first stage
  fans out to the whole second stage and misses by up to 177 ps, which
  calls for copies of that flag. The `bw_ggu_pipe` row was taken before
  the retimed FP16 multiply-add and the last library changes were merged,
  and figures of one unit move by up to 180 ps between runs
  on the same RTL.
- `make synth` of the whole block was not run on this RTL, so its table in
  `doc/implementation.rst` (-599 ps, 18.5 million cells) predates the fused
  multiply-add, the retimed operators and the shared position chain. A flat
  run of the whole block does not finish, so no stitched full-size netlist
  is written.
- One Gaussian pipeline is 354,905 cells against a budget of 300,000 and
  misses by 200 ps register to register (`make synth-ggu-pipe`). Its 48 wide
  multipliers take 160,584 cells. Sigma and the sigmoid keep operators of
  their own, because Sigma rounds once from an exact sum that a multiply-add
  rounding every step cannot give, and the SH rotation's 41 by 12 product,
  the covariance's shift and sum and the lane sums each need one more stage,
  which moves the SH schedule of the specification.
- Some FP stages still hold more than one reduction, add or shift: the first
  stage of the reciprocal and the root (leading zeros, normalizing shift and
  seed table), the FP16 multiply-add's operand shift ahead of its reduction,
  and the add-then-select of the reciprocal's last stage and of the integer
  conversion. Each meets the clock alone. The first stages of `bw_fp16_mac`,
  `bw_fp32_recip`, `bw_fp32_rsqrt` and `bw_fp32_fma` miss from an input by
  up to 193 ps when synthesized alone, under the 40 percent port budget, and
  every user feeds them from a register.
- `bw_fp32_fma` has no bound assertion checker. Its valid pipe and stall
  behaviour are checked by its unit testbench only.
- `make accuracy` fails on its directed set of L0 and L1 representatives
  whose absorbed SH cancel: up to 63.7 FP16 ulp at coefficient magnitudes of
  2^8 (2.83 ulp at 2^4 and below), every output within the bound the
  specification states. The FP32 mix rounds at an ulp of about 2^-15 of such
  terms while the result sits near zero, where the FP16 ulp is 2^-24. The
  representatives of the top-level cases miss nowhere.
- Above coefficient magnitudes of about 2^8 the SH bound of the
  specification grows as 0.5 + 0.0129 M ulp in band 3 (8.1 ulp measured at
  M near 57,000), so the 4-ulp target is not held there. The bound is taken
  against the view rotation as given in FP32, which is about 2^-24 from
  orthogonal.
- `mx_int8_drain_ties` tells a drain that rounds straight to FP16 from one
  that rounds to FP32 first, not a fused from an unfused drain, and the
  fused homography changes only 7 of 1,024 scores of
  `bilinear_projective_cost`. The unit tests of the drain (`make test-mx`)
  and of the homography alone (`make test-smp`) are the cover of those two
  changes.
- `bw_vec` reaches 0.730 vector passes per cycle on softmax with expectation
  at D = 128 against 0.8 (`make perf-vec`), because the eight groups leave
  no younger group to fill the waits. The unit is 1.31 million cells
  (`make synth-vec`).
- An L0 or L1 EMIT at 32 channels takes 14.6 (L0) and 14.1 (L1) cycles
  per absorbed pixel against 3.0 on the Full path (`make perf-tile`). The
  two probe scans and the nine moment products set the frame, each batch
  waits about 190 cycles for its last alias, and the moment spacing follows
  the multiplier's latency (10 cycles at least with its four stages).
- `rtl/tile/bw_tile.v` holds about 700 lines of logic, above the split
  limit of about 600, because the sequencer of the four PATH operations is
  not divided further.
- The sampler reaches 0.776 slices per cycle against 0.9 with the depth
  cache hitting (`make perf-smp`), because the fill stream limits it: over
  four batches 2,832 lines are filled but only 1,620 are distinct, as the
  512-line region evicts lines a later batch needs again. A second attempt
  was not made.
- `make perf-mx` at full size, `make perf-mx-top`, `make perf-mx-ring-top`,
  `make perf-smp-top` and `make perf-records-top` were not run again after
  the drain and the homography became fused; their figures are from the RTL
  before this change.
- One-word GEMM passes at `MX_DIM=32` stall on the drain of the previous
  pass, because its 128 entries take about as long as the pass. A
  deconvolution runs one output row of one parity class at a time and uses
  few rows of the array (there is no target for it).
- In the weight-ring program (`make perf-mx-ring-top`, 0.915) the array
  still waits about 2,400 cycles at the start and about 900 cycles per band
  on weights, activation fill and drain, because the next CONV's activation
  fill does not start during the current drain and a weight chunk can land
  after the group that needs it starts.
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
- `e2e_medium` and `t32_c256_d256` have not completed on the RTL, so
  neither has a measured cycle budget. `big_map` is slow, not stuck
  (7,758,541 cycles at 60 cycles of latency on an earlier RTL, past the
  budget of the short runs), and has not run at 200 and 400 cycles.
- `make test-top-sweep` has not run on this RTL. Its last run (at 200 cycles
  of latency with seeds 1 and 2, 89 passing runs of 53 cases) was on the RTL
  before the fused multiply-add.
- Coverage is not part of CI. Its flow now fails on a figure below 90
  percent, a missing or unparsed data file and a test that did not finish,
  and the test plan's cover points are covergroups in the top-level
  testbench (74 bins). On an intermediate RTL of this release seven units
  were measured (`bw_mx` lowest, 93.4 percent of lines and 92.4 percent of
  branches), while `bw_smp`, `bw_spm`, `bw_tile`, `bw_vec`, `bw_wr` and the
  top level were not, because their runs were stopped on a loaded machine.
- The top-level testbench runs in Verilator: `fence_only` passes and
  `e2e_small` ran to its end bit-exact at 60 cycles of latency (seed 2), on
  a build from before a fix to its counter-file parsing, so no clean
  Verilator run of `e2e_small` exists yet. The `bw_mx` checker
  `a_idle_quiet`, which fired once in an earlier Verilator run of
  `e2e_small` with an unrecorded seed, did not fire in three runs (one
  complete, two stopped past 200,000 and 600,000 cycles), so its first
  report stays unexplained.
- The stall counter is checked exactly only as zero on `fence_only` and
  `stall_free`, and otherwise against lower bounds, because its count
  depends on timing. The busy-cycle counter is checked against the cycles
  seen from START.
- Mutant M32 (`bw_tile`) cannot be proved by eqy, which has no way to take
  the induction invariant it needs. It is proved by the miter of `make
  formal-tile` instead and is the only waived row. Rows of code rewritten in
  earlier releases that left the table were not replaced by new draws.
- `.ci/run` passed in 41.6 minutes on 8 cores in a clean clone with an
  empty HOME (lint 8.0, tests with the proofs and the mutant equivalence
  jobs 17.1, elaboration 0.3, mutants 15.9 minutes), against an aim of half
  an hour. It used 220 minutes of CPU time, so restricted to two cores it
  needs at least 110 minutes against the 90 allowed. The mutant rows of
  `bw_tile` (nine runs of about ten minutes each) and the top-level cases
  take most of it. The two-core run itself was not made.
- Layout (`make pnr`) covers four units so far. `bw_reg` and `bw_cmd` meet
  every target and are proved equal to their RTL. `bw_wr` misses setup at
  WC by 9 ps from the input `wr_in_aux[0]`, under the unit-alone port
  budget. `bw_dma` is routed clean with positive slack, but its equivalence
  check ended undecided at its time budget, with 4,654 registers paired to
  none. `bw_dcache`, `bw_spm`, `bw_smp`, `bw_tile`,
  `bw_vec`, `bw_mx_pe` and `bw_ggu_pipe` were not laid out, because their
  RTL was being retimed, and the rest of `bw_mx` and `bw_ggu` around the
  repeated element has no target, because it needs an abstract of the
  element. So `make pnr` and `make pnr-report` fail.
- No stitched netlist of the layout build exists, so no top-level test has
  run at gate level. Only the reset of `bw_reg` was simulated from unknown
  values (`make gate-reset-reg`).
- Hold repair adds 4,000 to 17,500 buffers per laid-out unit (up to about
  8 percent of its area), because short register-to-register paths need
  40 ps beyond the hold time (20 ps of uncertainty and a 20 ps margin).
- Proof depths: the command-processor proof reaches depth 8 (3 operations in
  flight), the DMA proof about four delivered beats, the depth-cache
  lag-order proof 30 cycles, and the T = 8 tile-order proof needs over
  20 minutes, so it runs on its own target (`make formal-tile-t8`).
