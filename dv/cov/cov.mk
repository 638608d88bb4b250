COV_BUILD := $(BUILD)/cov
COV_UNITS := $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk))
COV_TOP ?= top
COV_VL_FLAGS := $(VL_FLAGS) --coverage-line --coverage-user
COV_REPORT := python3 dv/cov/report.py
COV_REPORT_FLAGS := --exclusions dv/cov/exclusions.txt
# The tests of make test that the coverage runs do not repeat: the model's self-tests, the
# multiply-add vectors of the Gaussian unit and every top-level test in the team simulator.
COV_OTHER_TESTS = $(filter-out $(addprefix test-,$(COV_UNITS)),$(UNIT_TESTS) $(TOP_TESTS))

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
# test does not stop the flow, and its closing line goes into the report. It runs as one job (-j1),
# because a sub-make that shares the job slots took the slots that the longer top-level tests
# waited for.
coverage-run-%: $(PY)
	@rm -rf $(COV_BUILD)/dat/$* && mkdir -p $(COV_BUILD)/dat/$* $(COV_BUILD)/log
	@echo "coverage: running test-$* with coverage, log in $(COV_BUILD)/log/$*.log"
	@TIMEFORMAT="coverage: test-$* took %0R s, CPU %0U s user and %0S s system"; \
	  time ($(MAKE) --no-print-directory -j1 test-$* BUILD=$(COV_BUILD) PY=$(PY) \
	  'VL_FLAGS=$(COV_VL_FLAGS)' 'VL_RUN_FLAGS=$(call cov_run_flags,$*)' > $(COV_BUILD)/log/$*.log 2>&1 || true)
	@grep -E "^(test-)?$*: [0-9]+ passed, [0-9]+ failed" $(COV_BUILD)/log/$*.log | tail -1 > $(COV_BUILD)/dat/$*/status.txt; \
	  [ -s $(COV_BUILD)/dat/$*/status.txt ] || echo "test-$* did not finish" > $(COV_BUILD)/dat/$*/status.txt
	@$(call cov_merge,$(COV_BUILD)/$*.dat,$(COV_BUILD)/dat/$*/*.dat)

# TOP-LEVEL TESTS WITH COVERAGE
# The top level is built with Verilator here, because the team simulator counts no coverage. Only
# the default build is built, and it runs a short fixed list of fault and control cases at 60 cycles
# of latency, a few fault cases again at 400 cycles for the cover points of faults by latency, and
# the register test. Verilator runs the layout size at a few hundred cycles a second, so the encoder
# jobs and the minimal build stay out of the list. Every top-level test still runs whole in the
# team simulator through test-other.
COV_TOP_BIN := $(COV_BUILD)/top/vl_default/bw_tb
# Verilator writes the C++ and exits before make compiles it, because under --build its front end
# (4.0 GB) stayed resident beside the compilers. In 24 groups a compiler took at most 0.8 GB, where
# the two default groups had taken about 3.5 GB each.
COV_TOP_GROUPS ?= 24
COV_TOP_JOBS ?= 2
COV_TOP_SPLIT ?= 4000
COV_TOP_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_TOP_VL := verilator $(filter-out --binary,$(COV_VL_FLAGS)) --cc --exe --main -fno-inline \
  -Wno-lint -Wno-style --timescale 1ns/1ps -Idv/tb --top-module bw_tb --output-groups $(COV_TOP_GROUPS) \
  --output-split-cfuncs $(COV_TOP_SPLIT)

.PHONY: coverage-build-top
coverage-build-top: $(COV_TOP_BIN)
$(COV_TOP_BIN): $(TOP_DEPS)
	@rm -rf $(@D) && mkdir -p $(@D)
	@TIMEFORMAT="coverage: top-level Verilator front end took %0R s, CPU %0U s user and %0S s system"; \
	  time $(COV_TOP_VL) $(TOP_SIZE) -Mdir $(@D) -o bw_tb -f rtl/bw_default.f $(TOP_SVA) $(TOP_TB) > $(@D)/verilate.log 2>&1 \
	  || { grep -m20 -A3 "%Error" $(@D)/verilate.log; exit 1; }
	@echo "coverage: $$(cat $(@D)/*.cpp $(@D)/*.h | wc -c | awk '{printf "%.0f", $$1 / 1e6}') MB of C++"
	@TIMEFORMAT="coverage: top-level C++ compile took %0R s, CPU %0U s user and %0S s system"; \
	  time $(MAKE) --no-print-directory -C $(@D) -f Vbw_tb.mk -j $(COV_TOP_JOBS) $(COV_TOP_OPT) > $(@D)/compile.log 2>&1 \
	  || { grep -m20 -B2 -A3 "error" $(@D)/compile.log; exit 1; }

COV_TOP_CASES ?= fence_only ring_wrap dma_roundtrip store_then_load illegal_opcode bad_params \
  bad_params_lag lag_violation fetch_error_decoded fetch_error_after_end dma_read_decerr dma_write_slverr \
  dma_range_fault bilinear_range quat_zero quat_nan gaussian_directed decide_paths illegal_conv \
  illegal_path_emit gemm_range emit_range two_faults_one_op faults_adjacent_ops fill_slverr \
  emit_quat_slverr
COV_TOP_RUNS ?= 60:1 60:2
COV_TOP_SLOW_CASES ?= illegal_conv dma_read_decerr fetch_slverr_decoded dma_range_fault quat_nan
COV_TOP_SLOW_RUNS ?= 200:1 400:3
COV_TOP_META = $(foreach case,$(sort $(COV_TOP_CASES) $(COV_TOP_SLOW_CASES) dma_roundtrip),$(BUILD)/cases/$(case)/meta.txt)

# $(call cov_top_cases,PART,RUNS,CASES): one list of cases on the coverage build
cov_top_cases = EXPLAIN="$(TOP_EXPLAIN)" RUN_FLAGS="$(VL_RUN_FLAGS)" KNOWN=$(TOP_KNOWN) \
	COV_DIR=$(COV_BUILD)/dat/top JOBS=$(TOP_JOBS) dv/tb/run_cases.sh coverage-top-$(1) $(COV_TOP_BIN) $(COV_TOP_BIN) \
	$(BUILD)/cases $(COV_BUILD)/top/$(1) "$(2)" $(3) > $(COV_BUILD)/log/top_$(1).log 2>&1; \
	line=$$(grep -E "^coverage-top-$(1): [0-9]+ passed, [0-9]+ failed" $(COV_BUILD)/log/top_$(1).log | tail -1); \
	status="$$status$${status:+; }$${line:-coverage-top-$(1) did not finish}"

# $(call cov_top_reset,NAME,SEED,ARGS): one run of the reset test, as in test-top-reset
cov_top_reset = log=$(COV_BUILD)/log/top_reset_$(1).log; \
	if $(COV_TOP_BIN) $(VL_RUN_FLAGS) +verilator+coverage+file+$$(mktemp -p $(COV_BUILD)/dat/top --suffix=.dat reset.XXXXXX) \
	  +verilator+seed+$(2) +test=reset +seed=$(2) $(3) > $$log 2>&1 && grep -q "checks, 0 failed" $$log; \
	then reset_pass=$$((reset_pass + 1)); else reset_fail=$$((reset_fail + 1)); fi

coverage-run-top: $(PY) $(COV_TOP_META)
	@rm -rf $(COV_BUILD)/dat/top && mkdir -p $(COV_BUILD)/dat/top $(COV_BUILD)/log
	@echo "coverage: building the top level with coverage, log in $(COV_BUILD)/log/top_build.log"
	@$(MAKE) --no-print-directory $(COV_TOP_BIN) 2>&1 | tee $(COV_BUILD)/log/top_build.log; \
	  test $${PIPESTATUS[0]} -eq 0 || { echo "top-level build failed" > $(COV_BUILD)/dat/top/status.txt; exit 1; }
	@echo "coverage: running the top-level cases with coverage, logs in $(COV_BUILD)/log/top_*.log"
	@TIMEFORMAT="coverage: top-level runs took %0R s, CPU %0U s user and %0S s system"; time { \
	  status=""; log=$(COV_BUILD)/log/top_regs.log; \
	  if $(COV_TOP_BIN) $(VL_RUN_FLAGS) +verilator+coverage+file+$$(mktemp -p $(COV_BUILD)/dat/top --suffix=.dat regs.XXXXXX) \
	    +verilator+seed+1 +test=regs +seed=1 > $$log 2>&1 && grep -q "checks, 0 failed" $$log; \
	  then status="coverage-top-regs: 1 passed, 0 failed"; else status="coverage-top-regs: 0 passed, 1 failed"; fi; \
	  $(call cov_top_cases,cases,$(COV_TOP_RUNS),$(COV_TOP_CASES)); \
	  $(call cov_top_cases,slow,$(COV_TOP_SLOW_RUNS),$(COV_TOP_SLOW_CASES)); \
	  reset_pass=0; reset_fail=0; \
	  $(call cov_top_reset,fetch,1,+latency=400); \
	  $(call cov_top_reset,writes,2,+rd_latency=200 +wr_latency=400 +case=$(BUILD)/cases/$(TOP_RESET_CASE)); \
	  $(call cov_top_reset,load,3,+latency=200 +reset_at=load +case=$(BUILD)/cases/$(TOP_RESET_CASE)); \
	  $(call cov_top_reset,records,4,+latency=60 +reset_at=records +case=$(BUILD)/cases/$(TOP_RECORD_CASE)); \
	  $(call cov_top_reset,gaussians,5,+latency=60 +reset_at=gaussians +case=$(BUILD)/cases/$(TOP_RECORD_CASE)); \
	  status="$$status; coverage-top-reset: $$reset_pass passed, $$reset_fail failed"; \
	  echo "$$status" | tee $(COV_BUILD)/dat/top/status.txt; }
	@$(call cov_merge,$(COV_BUILD)/top.dat,$(COV_BUILD)/dat/top/*.dat)

# $(call cov_merge,OUT,INPUTS): merged data file, left out when no run wrote data
cov_merge = rm -f $(1); files=$$(ls $(2) 2>/dev/null); \
	if [ -n "$$files" ]; then verilator_coverage --write $(1) $$files; fi

# REPORTS
# The report is first given made-up data files with one flaw each, and must fail on every one.
.PHONY: test-coverage-report
test-coverage-report:
	@python3 dv/cov/test_report.py

# A unit's own figure counts its rtl/<unit> files over its own tests only.
coverage-%: coverage-run-%
	@$(COV_REPORT) $(COV_BUILD)/$*.dat $(COV_REPORT_FLAGS) --status-dir $(COV_BUILD)/dat --units $* --tests $*

# The merged report also lands in build/cov/report.txt. It fails when a figure is below 90%, a
# data file is missing or cannot be parsed, or a test run it needs failed or did not finish.
cov_report_all = $(call cov_merge,$(COV_BUILD)/all.dat,$(COV_BUILD)/dat/*/*.dat); \
	set -o pipefail; $(COV_REPORT) $(COV_BUILD)/all.dat $(COV_REPORT_FLAGS) --status-dir $(COV_BUILD)/dat \
	  --own-dir $(COV_BUILD) --detail 5 --tests $(COV_UNITS) $(COV_TOP) | tee $(COV_BUILD)/report.txt

coverage: $(addprefix coverage-run-,$(COV_UNITS) $(COV_TOP)) test-coverage-report
	@$(cov_report_all)

# Report over the data already in build/cov, without running the tests again
coverage-report: test-coverage-report
	@mkdir -p $(COV_BUILD)
	@$(cov_report_all)
