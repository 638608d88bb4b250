TOP_BUILD := $(BUILD)/tb
TOP_TB := dv/tb/bw_tb_if.sv dv/tb/bw_tb_pkg.sv dv/tb/bw_tb_axi_mem.sv dv/tb/bw_tb.sv
TOP_SVA := $(wildcard dv/sva/*.sv)
TOP_DEPS := $(TOP_TB) $(wildcard dv/tb/*.svh) $(TOP_SVA) rtl/bw_default.f rtl/bw_minimal.f \
  $(wildcard rtl/*/*.v rtl/*/*.f rtl/include/*.vh)
# Modules are not inlined, so that repeated instances such as the Gaussian pipelines and the
# processing elements share one copy of their C++. Flattened, the top level gave about 150 MB of
# C++ at the layout size, which did not compile in an hour on two cores.
# Verilator writes the C++ and exits before make compiles it. Under --build its front end (3.9 GB)
# stayed resident beside two compilers of about 3.5 GB each, so the build needed about 11 GB.
TOP_VL := verilator $(filter-out --binary,$(VL_FLAGS)) --cc --exe --main -j 2 -fno-inline -Wno-lint \
  -Wno-style --timescale 1ns/1ps -Idv/tb --top-module bw_tb
TOP_VL_JOBS ?= 1
TOP_VL_MAKE = $(MAKE) --no-print-directory -C $(1) -f Vbw_tb.mk -j $(TOP_VL_JOBS) \
  OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 >> $(1)/build.log 2>&1 || (grep -m20 -B2 -A3 "error" $(1)/build.log; exit 1)

# The regression runs at the layout size, whose results must equal the full size's.
TOP_SIZE := -GMX_DIM=8 -GGGU_PIPES=8
# TOP_ENGINE=sim runs the regression in the team simulator, which compiles the top in seconds.
# TOP_ENGINE=vl builds it with Verilator for coverage, which took 13 minutes a build on two cores.
TOP_ENGINE ?= sim
TOP_DEFAULT := $(TOP_BUILD)/$(TOP_ENGINE)_default/bw_tb
TOP_MINIMAL := $(TOP_BUILD)/$(TOP_ENGINE)_minimal/bw_tb
TOP_FULL := $(TOP_BUILD)/$(TOP_ENGINE)_full/bw_tb
TOP_SIM_SRC := -Irtl/include -Idv/tb

TOP_KNOWN := dv/top/known_failures.txt
TOP_ERROR_CASES := illegal_conv illegal_gemm illegal_norm illegal_activation illegal_reduce \
  illegal_bilinear illegal_dma_load illegal_dma_store illegal_path_begin illegal_path_gather \
  illegal_path_decide illegal_path_emit gemm_range activation_range emit_range two_faults_one_op \
  faults_adjacent_ops faults_adjacent_range_first fetch_slverr_decoded fill_slverr fill_decerr \
  minimal_rejects_sh3 two_faults_range_axi two_faults_one_store faults_store_then_load \
  faults_adjacent_bilinear_first mx_wsync_load_decerr mx_wsync_cut_load mx_wsync_cut_opcode \
  mx_wsync_cut_parts mx_wsync_cut_before mx_wsync_cold_decerr mx_wsync_reject_cold quat_inf \
  quat_neg_inf gather_range gather_batch_range illegal_fence illegal_npix illegal_range_end \
  emit_quat_slverr emit_range_decerr quat_at_thresh abort_smp_retire
TOP_MODE_CASES := sh_near_zero sh_near_zero_camera sh_near_zero_d1 sh_near_zero_d2 sparse_l0 sparse_l1 \
  sparse_l1_border sparse_l0_t32 mx_deconv_k2 mx_deconv_k3 mx_deconv_k4 mx_deconv_int8 mx_weight_ring \
  mx_int8_gemm_layouts mx_scores_h1 mx_scores_h3 mx_scores_h8 mx_context_h3 mx_context_h8 mx_context_int8 \
  mx_int8_conv_edge mx_int8_conv_edge_sb mx_wsync_128 mx_wsync_parts mx_wsync_cold
TOP_EDGE_CASES := smp_outside_pow2 smp_outside_step smp_outside_sweep_b smp_outside_behind smp_outside_inf \
  smp_outside_far_minimal smp_outside_sweep_a_minimal smp_outside_sweep_c_minimal smp_outside_overflow_minimal \
  smp_outside_nan_minimal tile_cut tile_cut_minimal tile_emit_twice tile_emit_twice_minimal tile_begin_skipped
TOP_OVERLAP_CASES := overlap_conv_w_eq_ra overlap_conv_w_low_end overlap_conv_w_high_end \
  overlap_conv_adjacent overlap_conv_w_eq_ra_minimal overlap_gemm_w_eq_ra overlap_gemm_w_low_end \
  overlap_gemm_w_high_end overlap_gemm_adjacent overlap_gemm_w_eq_ra_minimal overlap_norm_w_eq_ra \
  overlap_norm_w_low_end overlap_norm_w_high_end overlap_norm_adjacent \
  overlap_norm_w_eq_ra_minimal overlap_activation_w_eq_ra overlap_activation_w_low_end \
  overlap_activation_w_high_end overlap_activation_adjacent overlap_activation_w_eq_ra_minimal \
  overlap_reduce_w_eq_ra overlap_reduce_w_low_end overlap_reduce_w_high_end \
  overlap_reduce_adjacent overlap_reduce_w_eq_ra_minimal overlap_bilinear_w_eq_ra \
  overlap_bilinear_w_low_end overlap_bilinear_w_high_end overlap_bilinear_adjacent \
  overlap_bilinear_w_eq_ra_minimal overlap_gather_w_eq_ra overlap_gather_w_low_end \
  overlap_gather_w_high_end overlap_gather_adjacent overlap_gather_w_eq_ra_minimal \
  overlap_norm_w_in_rb overlap_gemm_w_in_rb overlap_gemm_w_past_ra overlap_conv_w_in_rb \
  overlap_reduce_sum_word overlap_activation_skipped overlap_activation_w_len_zero \
  overlap_activation_w_len_zero_runs overlap_bilinear_ra_len_zero overlap_decide_w_on_ra
TOP_COMMIT_CASES := commit_queue_full commit_queue_full_lag1 commit_queue_full_lag128 \
  commit_queue_full_frame commit_frame_restart commit_over_257 commit_over_320_lag1 commit_over_lookups \
  commit_over_opcode commit_over_activation commit_over_skipped commit_ahead_lag1 \
  commit_ahead_lag1_minimal commit_ahead_lag64 commit_ahead_lag128 commit_ahead_over_lag1 \
  commit_ahead_over_lag1_minimal commit_queued_opcode commit_queue_full_opcode commit_queue_255 \
  commit_queue_255_opcode commit_queue_full_minimal commit_over_320_minimal commit_dropped_lookups \
  commit_dropped_lookups_shared commit_dropped_lookups_scores commit_dropped_lookups_lag64 \
  commit_dropped_lookups_minimal commit_fault_bilinear_lag8 commit_fault_reduce_lag1 \
  commit_fault_overlap_lag8 commit_fault_slverr_lag1 commit_fault_decerr_sample commit_fault_opcode_lag128 \
  commit_fault_queue_full_lag128 commit_fault_queued_lag1 restart_dropped_lag1 restart_dropped_lag64 \
  restart_dropped_frame restart_two_faults
TOP_STRESS_SHORT := stress_spm_a stress_vec_now stress_smp_block stress_tile_t8
TOP_SHORT_CASES := fence_only ring_wrap dma_roundtrip store_then_load illegal_opcode bad_params \
  bad_params_lag lag_violation fetch_error_decoded fetch_error_after_end dma_read_decerr \
  dma_read_slverr dma_write_decerr dma_write_slverr dma_range_fault dma_spm_range_fault \
  bilinear_range quat_zero quat_zero_thresh0 quat_nan emit_write_error hazard_mix_1 compute_mix \
  decide_paths decide_paths_minimal gaussian_directed minimal_rejects_sh2 e2e_small \
  $(TOP_ERROR_CASES) $(TOP_MODE_CASES) emit_write_decerr grid_small_k24 grid_minimal_sh0 \
  grid_minimal_t16 grid_minimal_t32 frame_twice frame_twice_lag stall_free fence_fields_ignored \
  mx_drain_ties mx_int8_drain_ties stats_equal_probes vec_fused_random bilinear_projective_cost \
  grid_small_tau_d_met $(TOP_EDGE_CASES) $(TOP_OVERLAP_CASES) $(TOP_COMMIT_CASES) $(TOP_STRESS_SHORT)
TOP_SHORT_RUNS := 60:2 400:3
# The measurement cases run in their own targets.
TOP_SWEEP_CASES = $(filter-out perf_%,$(CASE_NAMES))
TOP_SWEEP_RUNS := $(foreach latency,60 200 400,$(foreach seed,1 2 3,$(latency):$(seed)))
TOP_CASES ?=
TOP_RESET_CASE := dma_roundtrip
TOP_RECORD_CASE := gaussian_directed
TOP_SHADOW_CASE := decide_paths
TOP_FULL_CASE := e2e_small
TOP_EXPLAIN := env PYTHONPATH=dv/model $(abspath $(PY)) -m bwmodel.explain
# The case folders that a target reads, so that CI makes only the cases it runs. A faulted case
# is followed by dma_roundtrip, unless it has a follow-up job of its own, which its folder holds.
top_case_meta = $(foreach case,$(sort $(1)),$(BUILD)/cases/$(case)/meta.txt)

TOP_TESTS += test-top-regs test-top-jobs test-top-reset test-top-cases

.PHONY: test-top-regs test-top-jobs test-top-reset test-top-cases test-top-sweep test-top-full
.PHONY: perf-mx-top perf-mx-ring-top perf-smp-top perf-records-top

ifeq ($(TOP_ENGINE),vl)
$(TOP_DEFAULT): $(TOP_DEPS)
	@mkdir -p $(@D)
	$(TOP_VL) $(TOP_SIZE) -Mdir $(@D) -o bw_tb -f rtl/bw_default.f $(TOP_SVA) $(TOP_TB) \
	  > $(@D)/build.log 2>&1 || (grep -m20 -A3 "%Error" $(@D)/build.log; exit 1)
	$(call TOP_VL_MAKE,$(@D))

$(TOP_MINIMAL): $(TOP_DEPS)
	@mkdir -p $(@D)
	$(TOP_VL) $(TOP_SIZE) -Mdir $(@D) -o bw_tb -f rtl/bw_minimal.f $(TOP_SVA) $(TOP_TB) \
	  > $(@D)/build.log 2>&1 || (grep -m20 -A3 "%Error" $(@D)/build.log; exit 1)
	$(call TOP_VL_MAKE,$(@D))

$(TOP_FULL): $(TOP_DEPS)
	@mkdir -p $(@D)
	$(TOP_VL) -Mdir $(@D) -o bw_tb -f rtl/bw_default.f $(TOP_SVA) $(TOP_TB) \
	  > $(@D)/build.log 2>&1 || (grep -m20 -A3 "%Error" $(@D)/build.log; exit 1)
	$(call TOP_VL_MAKE,$(@D))
else
$(TOP_DEFAULT): $(TOP_DEPS)
	@mkdir -p $(@D)
	@$(call sim_launcher,$(TOP_SIM_SRC) $(TOP_SIZE) -f rtl/bw_default.f $(TOP_SVA) $(TOP_TB),bw_tb,bw_top,$@)

$(TOP_MINIMAL): $(TOP_DEPS)
	@mkdir -p $(@D)
	@$(call sim_launcher,$(TOP_SIM_SRC) $(TOP_SIZE) -f rtl/bw_minimal.f $(TOP_SVA) $(TOP_TB),bw_tb,bw_top,$@)

$(TOP_FULL): $(TOP_DEPS)
	@mkdir -p $(@D)
	@$(call sim_launcher,$(TOP_SIM_SRC) -f rtl/bw_default.f $(TOP_SVA) $(TOP_TB),bw_tb,bw_top,$@)
endif

# Shell function run NAME COMMAND..., which counts a run as passed when it exits 0 and
# reports no failed check. A failing run listed in the known failures counts as a known issue.
define top_run_def
pass=0; fail=0; known=0; \
run() { name=$$1; shift; log=$(TOP_BUILD)/$$name.log; \
  if "$$@" > $$log 2>&1 && grep -q "checks, 0 failed" $$log; then pass=$$((pass+1)); \
    if grep -q "^$$name\b" $(TOP_KNOWN); then echo "$$name: listed as a known issue but passes"; fi; \
  elif grep -q "^$$name\b" $(TOP_KNOWN); then known=$$((known+1)); \
    echo "$$name: known issue, see $$log"; grep -m3 -E "FAIL|Error|Assertion" $$log; \
  else fail=$$((fail+1)); echo "$$name failed, see $$log"; grep -m8 -E "FAIL|Error|Assertion" $$log; fi; }; \
summary() { if [ $$known -gt 0 ]; then echo "$$1: $$pass passed, $$fail failed, $$known known issues"; \
  else echo "$$1: $$pass passed, $$fail failed"; fi; test $$fail -eq 0; }
endef

test-top-regs: $(TOP_DEFAULT) $(TOP_MINIMAL)
	@$(top_run_def); \
	run regs_default $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+1 +test=regs +seed=1; \
	run regs_minimal $(TOP_MINIMAL) $(VL_RUN_FLAGS) +verilator+seed+2 +test=regs +seed=2; \
	run regs_sim $(call sim_run_rand,-Irtl/include -Idv/tb $(TOP_SIZE) dv/tb/bw_tb_timescale.sv -f rtl/bw_default.f $(TOP_SVA) $(TOP_TB) +test=regs +seed=3,bw_tb,3,bw_top); \
	summary test-top-regs

test-top-jobs: $(TOP_DEFAULT) $(TOP_MINIMAL) $(call top_case_meta,$(TOP_SHADOW_CASE))
	@$(top_run_def); \
	run jobs_default $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+1 +test=jobs +seed=1 +latency=60; \
	run jobs_slow $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+2 +test=jobs +seed=2 +latency=400; \
	run jobs_minimal $(TOP_MINIMAL) $(VL_RUN_FLAGS) +verilator+seed+3 +test=jobs +seed=3 +latency=200; \
	run status_default $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+5 +test=status +seed=5 +latency=60; \
	run status_minimal $(TOP_MINIMAL) $(VL_RUN_FLAGS) +verilator+seed+6 +test=status +seed=6 +latency=100; \
	run shadow $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+4 +test=case +seed=4 +latency=200 \
	  +case=$(BUILD)/cases/$(TOP_SHADOW_CASE) +scribble=1; \
	summary test-top-jobs

test-top-reset: $(TOP_DEFAULT) $(call top_case_meta,$(TOP_RESET_CASE) $(TOP_RECORD_CASE))
	@$(top_run_def); \
	run reset_fetch $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+1 +test=reset +seed=1 +latency=400; \
	run reset_writes $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+2 +test=reset +seed=2 \
	  +rd_latency=200 +wr_latency=400 +case=$(BUILD)/cases/$(TOP_RESET_CASE); \
	run reset_load $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+3 +test=reset +seed=3 +latency=200 \
	  +reset_at=load +case=$(BUILD)/cases/$(TOP_RESET_CASE); \
	run reset_records $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+4 +test=reset +seed=4 +latency=60 \
	  +reset_at=records +case=$(BUILD)/cases/$(TOP_RECORD_CASE); \
	run reset_gaussians $(TOP_DEFAULT) $(VL_RUN_FLAGS) +verilator+seed+5 +test=reset +seed=5 +latency=60 \
	  +reset_at=gaussians +case=$(BUILD)/cases/$(TOP_RECORD_CASE); \
	summary test-top-reset

TOP_RUN_FLAGS ?=
TOP_COV_DIR ?=
# Simulations at once, about 1 GB each
TOP_JOBS ?= 2
TOP_CASE_RUN = EXPLAIN="$(TOP_EXPLAIN)" RUN_FLAGS="$(VL_RUN_FLAGS) $(TOP_RUN_FLAGS)" KNOWN=$(TOP_KNOWN) \
  COV_DIR="$(TOP_COV_DIR)" JOBS=$(TOP_JOBS) dv/tb/run_cases.sh

test-top-cases: $(TOP_DEFAULT) $(TOP_MINIMAL) $(call top_case_meta,$(or $(TOP_CASES),$(TOP_SHORT_CASES)) dma_roundtrip)
	@$(TOP_CASE_RUN) test-top-cases $(TOP_DEFAULT) $(TOP_MINIMAL) $(BUILD)/cases \
	  $(TOP_BUILD)/cases "$(TOP_SHORT_RUNS)" $(or $(TOP_CASES),$(TOP_SHORT_CASES))

# Every case at three latencies and three backpressure patterns, outside CI. The grid check
# fails when a value of a run-time parameter has no encoder case. A progress line every million
# cycles shows how far a run got when the wall-clock limit stops it.
# Each run and build is split into TOP_SWEEP_LISTS simulations, taken in turn by TOP_JOBS at once.
TOP_SWEEP_LISTS ?= 8
test-top-sweep: TOP_RUN_FLAGS += +heartbeat=1000000
test-top-sweep: $(TOP_DEFAULT) $(TOP_MINIMAL) cases
	@python3 dv/tb/grid_check.py dv/tests/cases
	@JOB_TIMEOUT=100000000 RUN_TIMEOUT=86400 LISTS=$(TOP_SWEEP_LISTS) $(TOP_CASE_RUN) test-top-sweep $(TOP_DEFAULT) $(TOP_MINIMAL) $(BUILD)/cases \
	  $(TOP_BUILD)/sweep "$(TOP_SWEEP_RUNS)" $(or $(TOP_CASES),$(TOP_SWEEP_CASES))

test-top-full: $(TOP_FULL) cases
	@$(TOP_CASE_RUN) test-top-full $(TOP_FULL) $(TOP_FULL) $(BUILD)/cases $(TOP_BUILD)/full \
	  200:2 $(TOP_FULL_CASE)

# CONCURRENCY STRESS (outside CI)
# Units meeting on the scratchpad banks, the tile probe read-out under side traffic, the vector
# chain kept full and the sampler with the depth cache hitting and missing. The cases of the CI
# short list run here too, at other latencies and seeds.
TOP_STRESS_CASES := stress_spm_a stress_spm_b stress_vec_now stress_vec_full stress_smp_block \
  stress_smp_lag64 stress_smp_overlap stress_tile_t8 stress_tile_t4 stress_tile_t16 stress_tile_t32
TOP_STRESS_RUNS ?= 60:1 200:2 400:3

.PHONY: test-top-stress
test-top-stress: TOP_RUN_FLAGS += +heartbeat=1000000
test-top-stress: $(TOP_DEFAULT) $(TOP_MINIMAL) $(call top_case_meta,$(TOP_STRESS_CASES))
	@JOB_TIMEOUT=20000000 $(TOP_CASE_RUN) test-top-stress $(TOP_DEFAULT) $(TOP_MINIMAL) $(BUILD)/cases \
	  $(TOP_BUILD)/stress "$(TOP_STRESS_RUNS)" $(or $(TOP_CASES),$(TOP_STRESS_CASES))

# LONG CASES (outside CI)
# Each run is CASE:LATENCY:SEED:BUDGET and gets a simulation of its own, because one case can take
# hours. The budgets are far above the model's MAC-active counts (10.7 million cycles for
# e2e_medium, 3.9 million for big_map), so a run that reaches one is stuck rather than slow. A run
# counts only when it passes, so a long case listed as a known issue still fails this target.
TOP_LONG_RUNS ?= e2e_medium:200:2:200000000 e2e_medium:400:3:200000000 \
  t32_c256_d256:200:2:200000000 t32_c256_d256:400:3:200000000 \
  big_map:200:1:40000000 big_map:400:3:40000000
TOP_LONG_RUN = EXPLAIN="$(TOP_EXPLAIN)" RUN_FLAGS="$(VL_RUN_FLAGS) +heartbeat=1000000" \
  KNOWN=$(TOP_KNOWN) RUN_TIMEOUT=86400 JOBS=1 dv/tb/run_cases.sh

.PHONY: test-top-long
test-top-long: $(TOP_DEFAULT) $(TOP_MINIMAL) cases
	@mkdir -p $(TOP_BUILD)/long; \
	for run in $(TOP_LONG_RUNS); do \
	  IFS=: read -r name latency seed budget <<< "$$run"; \
	  rm -f $(TOP_BUILD)/long/$${name}_$$latency.summary; \
	  while [ "$$(jobs -rp | wc -l)" -ge $(TOP_JOBS) ]; do wait -n; done; \
	  JOB_TIMEOUT=$$budget $(TOP_LONG_RUN) test-top-long-$$name $(TOP_DEFAULT) $(TOP_MINIMAL) \
	    $(BUILD)/cases $(TOP_BUILD)/long/$${name}_$$latency "$$latency:$$seed" $$name \
	    > $(TOP_BUILD)/long/$${name}_$$latency.summary 2>&1 & \
	done; wait; \
	status=0; for run in $(TOP_LONG_RUNS); do \
	  IFS=: read -r name latency seed budget <<< "$$run"; \
	  summary=$(TOP_BUILD)/long/$${name}_$$latency.summary; cat $$summary; \
	  grep -q -E "^test-top-long-$$name: [1-9][0-9]* passed, 0 failed$$" $$summary || status=1; \
	done; exit $$status

# MEASUREMENTS THROUGH THE TOP LEVEL (outside CI)
# Full size, no backpressure, figures from the counters read over APB after the job.
TOP_PERF_BIN ?= $(TOP_FULL)
TOP_PERF = dv/tb/perf.sh
top_perf_run = $(TOP_PERF_BIN) $(VL_RUN_FLAGS) +verilator+seed+1 +test=case +seed=1 +stall=0 \
  +case=$(BUILD)/cases/$(1) +latency=$(2) +perf=$(3)

perf-mx-top: $(TOP_PERF_BIN) cases
	@$(TOP_PERF) perf-mx-top $(TOP_BUILD)/perf/mx_200.log mx_active busy_cycles 0.90 \
	  $(call top_perf_run,perf_mx,200,1)

perf-mx-ring-top: $(TOP_PERF_BIN) cases
	@$(TOP_PERF) perf-mx-ring-top $(TOP_BUILD)/perf/mx_ring_200.log mx_active busy_cycles 0.90 \
	  $(call top_perf_run,perf_mx_ring,200,1)

perf-smp-top: $(TOP_PERF_BIN) cases
	@$(TOP_PERF) perf-smp-top $(TOP_BUILD)/perf/smp_200.log smp_slices busy_cycles 0.90 \
	  $(call top_perf_run,perf_smp,200,1)

perf-records-top: $(TOP_PERF_BIN) cases
	@status=0; for latency in 60 200 400; do \
	  $(TOP_PERF) perf-records-top $(TOP_BUILD)/perf/records_$$latency.log record_bytes record_cycles \
	    bound:$$latency $(call top_perf_run,perf_records,$$latency,records) || status=1; \
	done; exit $$status
