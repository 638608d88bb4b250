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
  quarter-pixel lines in four bank groups (16 sets of 8 ways each, exact
  LRU), and matching-cost dot products. Operations on one cache sweep their
  hypotheses in alternate directions, so each batch starts on the lines the
  one before read last.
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
| `make gate-reset`, `make gate-reset-<unit>` | the synthesized (and, where laid out, routed) netlists of `bw_reg`, `bw_cmd`, `bw_wr`, `bw_dma` and `bw_spm` leaving reset from unknown values |
| `make test-top-long` | the long top-level cases (`e2e_medium`, `t32_c256_d256`, `big_map`), one simulation and one cycle budget a run |

CI runs `.ci/run`, which installs what is missing and calls `make ci-cases`
(the cases that the top-level tests read), `make ci-checks` and then `make
coverage-report`, with as many jobs as the cores the run may use. `make ci-checks` runs `make lint`, `make elab`, `make formal`, `make
mutants-proof`, every unit test once with coverage (`make coverage-units`),
the rest of `make test` (`make test-other`: the model's self-tests and every
top-level test in the team simulator), the top level in Verilator with
coverage on a short list of fault and control cases (`make coverage-top`) and
`make mutants-ci`, and prints the wall and CPU time of each part. The
top-level cases of CI are the short list of `dv/top/top.mk` at two latencies
and two backpressure seeds. CI leaves out `make accuracy`, the top-level
throughput targets, `make test-top-sweep` (every case at three latencies and
three seeds, including the sweep-only cases), `make test-top-full`, `make
test-top-long`, `make synth`, `make pnr` and the gate-level tests. The
commands that name the team's simulator, synthesis, layout and equivalence
tools are kept in `tools/` (see `tools/README.rst`).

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
Synthesis aims at 0.88 of the clock period (`SYN_AIM` in `tools/`), and
every slack is reported against the full 2,604 ps; rows taken before that
aim say so.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| MAC array active fraction, 3x3 FP16 128 to 128, 32x32 outputs | at least 0.90 at 200 cycles of memory latency | 0.924 (294,912 active of 319,202 cycles) at full size, input rows and weights streamed into the scratchpad by DMA at 200 cycles of latency, weights of each output-channel group loaded once | `make perf-mx-top` |
| Same layer, one CONV per four-row band over all output groups with the weights streaming through the weight ring | at least 0.90 | 0.915 (147,456 active of 161,183 cycles, cold ring start) | `make perf-mx-ring-top` |
| Same layer at unit level | | 0.969 with the data resident in a scratchpad model, on the RTL before the fused multiply-add | `make perf-mx` |
| One-word GEMM passes at `MX_DIM=8` | | 0.979 | `make perf-mx-gemm` |
| Sampler slices per cycle, 128 hypotheses, 4 views, 128 channels | at least 0.9 | 0.959 (row sweep) and 0.958 (column sweep) at unit level with line fills at 200 cycles of latency; 0.912 with the depth cache on and hitting (K = 32, R = 8); 0.982 in sample mode | `make perf-smp` |
| Same, through the top level | at least 0.9 | 0.935 at full size with line fills served by the AXI memory model at 200 cycles of latency (0.967 before the eight-way tap-cache tags) | `make perf-smp-top` |
| Sampler outside the hash condition (K = 32, V = 2, D = 128, R = 8) | the specification's (D/R)(V-1)/K = 0.5 | 0.499 | `make perf-smp` |
| Gaussians per cycle at SH degree 3, no output backpressure | at least 1.8 at the unit's ports | 2.001 at the unit's ports with a scratchpad model behind its four attribute lanes; 2.000 with the core fed directly | `make perf-ggu` |
| Vector passes per cycle, 64 pixels: softmax with expectation at D = 128 and 256, LayerNorm at 256 channels | at least 0.8 | 0.730, 0.833 and 0.817 | `make perf-vec` |
| EMIT cycles per pixel on L0 and L1 tiles | the rate of a Full tile (3.0 measured) or better | 14.6 (L0) and 14.1 (L1) at 32 channels, 23.8 (L0, 64 channels), 35.6 (L1, 128 channels); the Full tile now takes 3.1 | `make perf-tile` |
| Position error against float64 | within 2^-18 relative | 5.7e-8 largest over 16,488 Gaussian conversions and 1.3e-6 over 801 L0 and L1 representatives, every record of the cases | `make accuracy` |
| SH error against float64 | within 4 FP16 ulp | 0.50 ulp largest over the conversions for coefficient magnitudes up to 2^8 and over the directed near-zero set; 0.63 ulp on the representatives of the cases; up to 63.7 ulp on the directed representatives whose SH cancel at magnitudes of 2^8, within the specification's bound (see known issues) | `make accuracy` |
| DMA read streaming | 32 B per cycle up to 400 cycles of latency | 1.00 beat per cycle from 60 to 400 cycles, in order, in random order and interleaved by ID; 0.847 at 400 cycles with every beat interleaved | `make test-dma` |
| DMA loads on two streams | no head-of-line blocking | four 1 KB loads on one stream retire by cycle 705 (60 cycles of latency) and 1,126 (400) while a 64 KB load on another stream runs to 2,734 and 3,165 | `make test-dma` |
| Record write rate against min(32, 4096 / (latency + 16)) B per cycle | reported against the bound | 15.26, 11.53 and 6.65 B per cycle at 60, 200 and 400 cycles (48, 61 and 68 percent of the bound) | `make perf-records-top` |
| Scratchpad grant bound | stated bound | 23 cycles with fifteen lanes on one bank; proved at 4 lanes and 2 banks | `make test-spm`, `make formal-spm` |
| FP operators alone at 384 MHz | no negative register-to-register slack | every operator met, before the synthesis aim: fused multiply-add +307 ps, multiplier +890, adder +558, FP16 multiply-add +109, reciprocal +424, root +45, exponential +176, integer conversion +422 ps | `make synth-fp32-fma`, `make synth-fp`, `make synth-fp-mac` |
| Units at 384 MHz | no negative register-to-register slack | met with the synthesis aim by `bw_tile` +95 ps, `bw_ggu_pipe` +165, `bw_smp` +61 and `bw_dcache` +139, and by `bw_vec` at the full period (+54); missed by `bw_mx` at `MX_DIM=8` (-172 ps, and -72 ps in a run before the FP32 operator changes with the same multiply-add, see known issues) | `make synth-<unit>` and the rows of `doc/implementation.rst` |
| One Gaussian pipeline | at most 300,000 cells | 381,217 | `make synth-ggu-pipe` |
| Layout at `MX_DIM=8`, `GGU_PIPES=8`, unit by unit | routed, no DRC violation, no negative slack at WC and BC, proved equal to the RTL | `bw_reg` (+148 ps setup at WC, +22 ps hold at BC), `bw_wr` (+77, +20) and `bw_dma` (+28, +13) routed with no DRC violation and proved equal; the other units not laid out on this RTL | `make pnr-<unit>` |
| RTL line and branch coverage | 90% | every unit on its own tests, lowest `bw_mx` with 92.9% of lines and 91.6% of branches (the same figures for `bw_ggu`, `bw_mx`, `bw_smp` and `common` in the two-core CI run); the top level, the merged figure and the cover points not measured on this RTL (see known issues) | `make coverage-units`, `make coverage` |
| Whole block at full size | no negative register-to-register slack at 384 MHz | 21.0 million cells; missed by -558 ps in `bw_ggu` (one dispatcher register broadcast to 32 pipelines), -294 ps in `bw_mx` and -27 ps in `bw_smp` (both in the third stage of `bw_fp16_mac`); the other units met | `make synth` |

The accuracy figures are taken on the reference model's records. The RTL
writes the same bytes wherever its top-level case passes (`make
test-top-cases`). Synthesis results per unit are in `doc/implementation.rst`,
proofs in `doc/formal.rst`, coverage in `doc/coverage.rst` and the error,
reset and counter tests in `doc/verification.rst`.

## Known issues

Each line is a feature not yet built, a missed target or a failing test,
with its reason. Failing top-level cases stay in the suite and are listed in
`dv/top/known_failures.txt`, where they are reported without failing the run.

- In unit synthesis, register-to-register slack is still negative in
  `bw_mx` alone. At `MX_DIM=8` it misses by 172 ps (`make synth-mx-dim8`, 43 endpoints; 72 ps in a run
  before the FP32 operator changes, with the same `bw_fp16_mac`) in the third stage of
  `bw_fp16_mac` in the elements, from the normalizing count to the result, which holds the normalizing shift and the rounding
  increment, because three stages leave no room for a rounding stage of its
  own. Two attempts at a stage 3 with copies of the count per quarter of
  the shifter did no better (-352 ps at the full period). With synthesis aiming at 0.88 of the period, `bw_tile`, `bw_dcache`,
  `bw_smp` and `bw_ggu_pipe` meet the clock, and `bw_vec` met it at the full
  period (+54 ps, `make synth-vec`), a margin inside the spread of up to
  180 ps between runs on the same RTL. `bw_ggu_backproj` and
  `bw_ggu_extrinsic` miss by 83 and 30 ps alone at the full period (`make
  synth-ggu-chain`), in the 130-bit add of the multiply-add's stage 3, and
  were not run with the aim.
- `make synth` of the whole block at full size (21.0 million cells) misses
  by 558 ps in `bw_ggu`, from the dispatcher's record head
  (`u_core.meta_head`) into the first stage of every pipeline, a broadcast to
  32 pipelines that the pipeline alone does not see, and by 294 ps in `bw_mx`
  and 27 ps in `bw_smp` in the third stage of `bw_fp16_mac`, and by 274 ps
  in the drain of `bw_mx` at `MX_DIM=32`. The broadcast
  needs registered copies per group of pipelines, which were not built. A
  flat run of the whole block does not finish, so no stitched full-size
  netlist is written.
- One Gaussian pipeline is 381,217 cells against a budget of 300,000 (`make
  synth-ggu-pipe`). It needs 46 wide multipliers at the widths of the SH
  target, and merging those of bands 2 and 3 needs a joint schedule of the
  two bands that was not built. The fan-out copies that close its timing
  added about 20,000 cells.
- Some FP stages still hold more than one reduction, add or shift: the third
  stage of `bw_fp16_mac` (shift and rounding increment), the first stage of
  the reciprocal and the root (leading zeros, normalizing shift and seed
  table), and the add-then-select of the reciprocal's last stage and of the
  integer conversion. The first stages of `bw_fp16_mac`, `bw_fp32_recip`,
  `bw_fp32_rsqrt`, `bw_fp32_fma` and `bw_fp32_mul` miss from an input by up
  to 144 ps when synthesized alone, under the 40 percent port budget, and
  every user feeds them from a register.
- `bw_smp` misses from an input by 70 ps (`job_cfg` into its output RAM's
  write data) and `bw_spm` by 68 ps from `lane_req_addr` and by 52 ps from
  input to `lane_req_ready`, before repair and under the unit-alone port
  budget. The layout estimate of each meets the clock.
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
  no younger group to fill the waits. The unit is 1.32 million cells
  (`make synth-vec`).
- An L0 or L1 EMIT at 32 channels takes 14.6 (L0) and 14.1 (L1) cycles
  per absorbed pixel against 3.1 on the Full path (`make perf-tile`). The
  two probe scans and the nine moment products set the frame, each batch
  waits about 190 cycles for its last alias, and the moment spacing follows
  the multiplier's latency (10 cycles at least with its four stages).
- A Full EMIT takes 3.1 cycles per pixel, against 3.0 before the tile's
  scratchpad requests left from registers, because each depth read now waits
  one cycle in the lane's output register and the next depth word is not
  fetched ahead.
- The sampler meets 0.9 slices per cycle with the depth cache hitting by a
  small margin (0.912, `make perf-smp`), because the 512-line region holds
  fewer lines than one batch uses. Hashed cases generated with seeds 1 and 2
  run at 0.892 and 0.870, and the case of seed 3 stalled its testbench before
  the first operation issued, which was not looked into.
- `make perf-smp-top` fell from 0.967 to 0.935 with the eight-way tap-cache
  tags (0.972 with the alternating sweep direction alone). The tags cut the
  stream's read bursts from 1,454 to 1,169, and the lost cycles are not yet
  explained.
- `make perf-mx` at full size was not run again after the drain became
  fused and `bw_fp16_mac` was restructured. Its figure is from the RTL
  before.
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
- `e2e_medium`, `t32_c256_d256` and `big_map` at 200 and 400 cycles of
  latency have not completed on this RTL (`make test-top-long`), so no
  release is claimed. The simulator restarted each run from cycle 0 after an
  internal fault of its own, and a second `t32_c256_d256` run restarted
  after 1,000,000 cycles at a moderate load. `big_map` completed at 60 cycles
  on an earlier RTL in 7,758,541 cycles with every byte equal to the model.
- `make test-top-sweep` ran on this RTL only at 200 cycles of latency with
  seed 1, in parts: every short-list case and ten of the sweep-only cases
  pass. The other eight latency and seed pairs and five sweep-only cases
  (`e2e_t16_predicated`, `e2e_t32`, `e2e_medium_part`, `grid_t4_c256`,
  `grid_v3_c128_d128`) were not run.
- Coverage runs in CI (`make ci-checks`, then `make coverage-report`), but
  no complete report exists on this RTL. In the two-core run every unit
  test ran once with coverage, while the top-level Verilator build with
  coverage and the lints were stopped by a lack of memory on the shared
  machine, so the top level, the merged figure and the cover points were
  not measured (see `doc/coverage.rst`).
- No clean Verilator run of `e2e_small` exists on this RTL, because its
  build was stopped by a lack of memory on the shared machine. The `bw_mx`
  checker `a_idle_quiet`, which fired once in an earlier Verilator run of
  `e2e_small` with an unrecorded seed, did not fire in three later runs (one
  complete, two stopped), so its first report stays unexplained.
- The stall counter is checked exactly only as zero on `fence_only` and
  `stall_free`, and otherwise against lower bounds, because its count
  depends on timing. The busy-cycle counter is checked against the cycles
  seen from START.
- Mutant M32 (`bw_tile`) cannot be proved by eqy, which has no way to take
  the induction invariant it needs. It is proved by the miter of `make
  formal-tile` instead and is the only waived row. The `bw_tile` rows run
  the two simulator runs of the tile testbench (`make test-tile-quick`),
  which kill each of them, and were not run against the whole `make
  test-tile` after the sequencer split. Fifteen rows of `bw_cmd`, `bw_reg`,
  `bw_dcache`, `bw_smp`, `bw_ggu`, `common` and `bw_wr` run only the
  simulator runs of their unit's test (`dv/mutants/quick.mk`), each seen to
  kill its row, and were not run again against the whole unit test. M03 left the table because its line
  is gone. Rows of code rewritten in earlier releases that left the table
  were not replaced by new draws.
- `.ci/run` restricted to two cores has not been shown to finish within 90
  minutes. The run of this release (`taskset -c 0,1`, clean clone, empty
  HOME) shared the machine at a load average of 25 to 33 on eight cores, and
  its whole-design Verilator lint was killed by the kernel for lack of
  memory, so only the CPU time of its parts is known (`doc/coverage.rst`,
  section "Cost in CI").
- Layout (`make pnr`) covers three units on this RTL. `bw_reg`, `bw_wr` and
  `bw_dma` meet every target and are proved equal to their RTL. `bw_cmd` was
  laid out and proved only on the previous RTL. `bw_spm`, `bw_dcache`,
  `bw_smp`, `bw_tile`, `bw_vec`, `bw_mx_pe` and `bw_ggu_pipe` have no
  layout, because their RTL was being retimed and a `bw_spm` trial spent 30
  minutes in macro placement on the loaded machine, so `make pnr` and `make
  pnr-report` fail. The rest of `bw_mx` and `bw_ggu` around the repeated
  element has no target, because it needs an abstract of the element. The
  layouts were synthesized at the full period, before the aim.
- The equivalence checks treat an unknown value of the RTL as don't-care.
  `bw_dma` needs it because its reorder buffer reads a six-entry array with
  the three-bit `rd_pick`, which can point past the end, and with those
  values left free its proof stays undecided at 30 minutes. The read past
  the end is not yet removed from the RTL.
- No stitched netlist of the layout build exists, so no top-level test has
  run at gate level. Reset from unknown values is simulated for `bw_reg`,
  `bw_cmd`, `bw_wr`, `bw_dma` and `bw_spm` (`make gate-reset`).
- Hold repair adds 4,000 to 17,500 buffers per laid-out unit (up to about
  8 percent of its area), because short register-to-register paths need
  40 ps beyond the hold time (20 ps of uncertainty and a 20 ps margin).
- `bw_ggu_position` repeats the operand formation and the multiply-add
  instances of `bw_ggu_backproj` and `bw_ggu_extrinsic`, which `bw_tile`
  still uses, because moving the tile onto the shared chain changes its
  frame and was not verified in time. The rounding that both had copied is
  now one module (`bw_ggu_e48_round`).
- Proof depths: the command-processor proof reaches depth 8 (3 operations in
  flight), the DMA proof about four delivered beats, the depth-cache
  lag-order proof 30 cycles, and the T = 8 tile-order proof needs over
  20 minutes, so it runs on its own target (`make formal-tile-t8`).
