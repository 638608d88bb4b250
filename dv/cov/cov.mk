COV_BUILD := $(BUILD)/cov
COV_UNITS := $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk))
COV_TOP ?= top
COV_TOP_TESTS = $(filter test-top-%,$(TOP_TESTS))
COV_VL_FLAGS := $(VL_FLAGS) --coverage-line --coverage-user
COV_REPORT := python3 dv/cov/report.py
COV_REPORT_FLAGS := --exclusions dv/cov/exclusions.txt
# The tests of make test that the coverage runs do not repeat. The top-level tests other than
# the cases run whole in the Verilator build of coverage-top, and only a part of the cases does.
COV_TOP_WHOLE := test-top-regs test-top-jobs test-top-reset
COV_OTHER_TESTS = $(filter-out $(addprefix test-,$(COV_UNITS)) $(COV_TOP_WHOLE),$(UNIT_TESTS) $(TOP_TESTS))

# Every run names its own data file when it starts. Verilator writes coverage.dat in the working
# directory by default, so runs of one test target would overwrite each other.
cov_run_flags = $(VL_RUN_FLAGS) +verilator+coverage+file+$$$$(mktemp -p $(COV_BUILD)/dat/$(1) --suffix=.dat run.XXXXXX)

.PHONY: coverage coverage-units coverage-top coverage-report coverage-run-top test-other

# CI runs the unit tests once, with coverage, through coverage-units, and the rest of make test
# through test-other. The report fails when any of these unit tests failed or did not finish.
coverage-units: $(addprefix coverage-run-,$(COV_UNITS))
coverage-top: coverage-run-$(COV_TOP)
test-other: $(COV_OTHER_TESTS)

# UNIT TESTS WITH COVERAGE
# The unit's own test target runs unchanged with the build folder moved under build/cov. A failing
# test does not stop the flow, and its closing line goes into the report.
coverage-run-%: $(PY)
	@rm -rf $(COV_BUILD)/dat/$* && mkdir -p $(COV_BUILD)/dat/$* $(COV_BUILD)/log
	@echo "coverage: running test-$* with coverage, log in $(COV_BUILD)/log/$*.log"
	@TIMEFORMAT="coverage: test-$* took %0R s, CPU %0U s user and %0S s system"; \
	  time ($(MAKE) --no-print-directory test-$* BUILD=$(COV_BUILD) PY=$(PY) \
	  'VL_FLAGS=$(COV_VL_FLAGS)' 'VL_RUN_FLAGS=$(call cov_run_flags,$*)' > $(COV_BUILD)/log/$*.log 2>&1 || true)
	@grep -E "^(test-)?$*: [0-9]+ passed, [0-9]+ failed" $(COV_BUILD)/log/$*.log | tail -1 > $(COV_BUILD)/dat/$*/status.txt; \
	  [ -s $(COV_BUILD)/dat/$*/status.txt ] || echo "test-$* did not finish" > $(COV_BUILD)/dat/$*/status.txt
	@$(call cov_merge,$(COV_BUILD)/$*.dat,$(COV_BUILD)/dat/$*/*.dat)

# TOP-LEVEL TESTS WITH COVERAGE
# Only the top-level build folder moves, so the generated cases under build/cases are shared.
# The top level is built with Verilator here, because the team simulator counts no coverage.
# Verilator runs the layout size at a few hundred cycles a second, so the cases run once each
# at 60 cycles, and a few fault cases run again at 400 cycles for the cover points of faults
# by latency. The encoder jobs stay out of the list, because e2e_small alone takes over half an
# hour there.
COV_TOP_CASES ?= $(TOP_ERROR_CASES) fence_only ring_wrap dma_roundtrip store_then_load illegal_opcode \
  bad_params bad_params_lag lag_violation fetch_error_decoded fetch_error_after_end dma_read_decerr \
  dma_write_slverr dma_range_fault bilinear_range quat_zero quat_nan emit_write_error hazard_mix_1 \
  compute_mix decide_paths decide_paths_minimal gaussian_directed minimal_rejects_sh2 sh_near_zero \
  sparse_l0 sparse_l1 mx_deconv_k3 mx_scores_h3 mx_weight_ring
COV_TOP_RUNS ?= 60:2
COV_TOP_SLOW_CASES ?= illegal_conv gemm_range quat_zero dma_read_decerr fetch_slverr_decoded
COV_TOP_SLOW_RUNS ?= 400:3
cov_top_make = TIMEFORMAT="coverage: top level, $(4), took %0R s, CPU %0U s user and %0S s system"; \
	time ($(MAKE) --no-print-directory $(1) TOP_ENGINE=vl TOP_BUILD=$(COV_BUILD)/top PY=$(PY) \
	'TOP_CASES=$(2)' 'TOP_SHORT_RUNS=$(3)' 'VL_FLAGS=$(COV_VL_FLAGS)' \
	'VL_RUN_FLAGS=$(call cov_run_flags,top)' TOP_COV_DIR=$(COV_BUILD)/dat/top > $(COV_BUILD)/log/top_$(4).log 2>&1)
cov_top_status = line=$$(grep -E "^$(1): [0-9]+ passed, [0-9]+ failed" $(COV_BUILD)/log/top_$(2).log | tail -1); \
	status="$$status$${status:+; }$${line:-$(1) did not finish}"
# The cases are made here, so that the top-level runs of test-other do not make them at the same time.
# The two top-level builds run one after the other, because each takes several gigabytes.
coverage-run-top: $(PY) cases
	@rm -rf $(COV_BUILD)/dat/top && mkdir -p $(COV_BUILD)/dat/top $(COV_BUILD)/log
	@rm -f $(COV_BUILD)/log/top_*.log
	@echo "coverage: running $(COV_TOP_TESTS) with coverage, logs in $(COV_BUILD)/log/top_*.log"
	@$(call cov_top_make,-j1 $(COV_BUILD)/top/vl_default/bw_tb $(COV_BUILD)/top/vl_minimal/bw_tb,,,build) \
	  || { grep -m20 -A3 "%Error" $(COV_BUILD)/log/top_build.log; echo "top-level build failed" > $(COV_BUILD)/dat/top/status.txt; exit 1; }
	@status=""; for t in $(COV_TOP_TESTS); do \
	  $(call cov_top_make,$$t,$(COV_TOP_CASES),$(COV_TOP_RUNS),$$t); \
	  $(call cov_top_status,$$t,$$t); \
	done; \
	$(call cov_top_make,test-top-cases,$(COV_TOP_SLOW_CASES),$(COV_TOP_SLOW_RUNS),slow); \
	$(call cov_top_status,test-top-cases,slow); \
	echo "$$status" > $(COV_BUILD)/dat/top/status.txt
	@$(call cov_merge,$(COV_BUILD)/top.dat,$(COV_BUILD)/dat/top/*.dat)

# $(call cov_merge,OUT,INPUTS): merged data file, left out when no run wrote data
cov_merge = rm -f $(1); files=$$(ls $(2) 2>/dev/null); \
	if [ -n "$$files" ]; then verilator_coverage --write $(1) $$files; fi

# REPORTS
# A unit's own figure counts its rtl/<unit> files over its own tests only.
coverage-%: coverage-run-%
	@$(COV_REPORT) $(COV_BUILD)/$*.dat $(COV_REPORT_FLAGS) --status-dir $(COV_BUILD)/dat --units $* --tests $*

# The merged report also lands in build/cov/report.txt. It fails when a figure is below 90%, a
# data file is missing or cannot be parsed, or a test run it needs failed or did not finish.
cov_report_all = $(call cov_merge,$(COV_BUILD)/all.dat,$(COV_BUILD)/dat/*/*.dat); \
	set -o pipefail; $(COV_REPORT) $(COV_BUILD)/all.dat $(COV_REPORT_FLAGS) --status-dir $(COV_BUILD)/dat \
	  --own-dir $(COV_BUILD) --detail 5 --tests $(COV_UNITS) $(COV_TOP) | tee $(COV_BUILD)/report.txt

coverage: $(addprefix coverage-run-,$(COV_UNITS) $(COV_TOP))
	@$(cov_report_all)

# Report over the data already in build/cov, without running the tests again
coverage-report:
	@mkdir -p $(COV_BUILD)
	@$(cov_report_all)
