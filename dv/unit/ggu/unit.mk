UNIT_TESTS += test-ggu

GGU_DIR := $(BUILD)/ggu
GGU_RTL := $(wildcard rtl/common/*.v rtl/ggu/*.v)
GGU_SRC := -f rtl/common/common.f -f rtl/ggu/ggu.f
GGU_PY := dv/unit/ggu/ggu_ref.py dv/unit/ggu/gen_ggu_vectors.py

.PHONY: test-ggu perf-ggu

$(GGU_DIR)/core/tb: $(GGU_RTL) dv/unit/ggu/tb_ggu_core.sv
	mkdir -p $(GGU_DIR)
	verilator $(VL_FLAGS) -Mdir $(GGU_DIR)/core -GPIPES=4 $(GGU_SRC) \
	  dv/unit/ggu/tb_ggu_core.sv --top-module tb_ggu_core -o tb > $(GGU_DIR)/core.log 2>&1

$(GGU_DIR)/unit/tb: $(GGU_RTL) dv/unit/ggu/tb_ggu.sv dv/sva/bw_ggu_chk.sv
	mkdir -p $(GGU_DIR)
	verilator $(VL_FLAGS) -Mdir $(GGU_DIR)/unit -GPIPES=2 $(GGU_SRC) \
	  dv/unit/ggu/tb_ggu.sv dv/sva/bw_ggu_chk.sv --top-module tb_ggu -o tb > $(GGU_DIR)/unit.log 2>&1

$(GGU_DIR)/vectors.txt: $(GGU_PY) | venv
	mkdir -p $(GGU_DIR)
	$(PY) dv/unit/ggu/gen_ggu_vectors.py --seed 1 --out $@

$(GGU_DIR)/minimal.txt: $(GGU_PY) | venv
	mkdir -p $(GGU_DIR)
	$(PY) dv/unit/ggu/gen_ggu_vectors.py --seed 2 --no-sh23 --out $@

test-ggu: $(GGU_DIR)/vectors.txt $(GGU_DIR)/minimal.txt $(GGU_DIR)/core/tb $(GGU_DIR)/unit/tb
	@set -o pipefail; status=0; rm -f $(GGU_DIR)/results.txt; \
	for run in "core/tb +vectors=$(GGU_DIR)/vectors.txt +dump=$(GGU_DIR)/dump1.txt +seed=1" \
	           "core/tb +vectors=$(GGU_DIR)/vectors.txt +seed=2 +ready=40 +gap=30" \
	           "core/tb +vectors=$(GGU_DIR)/vectors.txt +seed=3 +ready=85 +gap=5" \
	           "unit/tb +vectors=$(GGU_DIR)/vectors.txt +seed=5 +ready=70" \
	           "unit/tb +vectors=$(GGU_DIR)/vectors.txt +seed=6 +ready=100"; do \
	  $(GGU_DIR)/$$run $(VL_RUN_FLAGS) | tee -a $(GGU_DIR)/results.txt | grep -E "FAIL|passed" || status=1; \
	done; \
	$(call sim_run,$(GGU_SRC) -Irtl/include dv/unit/ggu/tb_ggu_core.sv +vectors=$(GGU_DIR)/vectors.txt \
	  +seed=7 +ready=50 +gap=10,tb_ggu_core,7) 2>&1 | tee -a $(GGU_DIR)/results.txt | grep -E "FAIL|passed|ERROR" || status=1; \
	$(call sim_run,$(GGU_SRC) -Irtl/include dv/unit/ggu/tb_ggu_core.sv -GPIPES=2 -GHAS_SH23=0 \
	  +vectors=$(GGU_DIR)/minimal.txt +seed=4 +ready=60 +gap=20,tb_ggu_core,4) 2>&1 \
	  | tee -a $(GGU_DIR)/results.txt | grep -E "FAIL|passed|ERROR" || status=1; \
	$(call sim_run,$(GGU_SRC) -Irtl/include dv/unit/ggu/tb_ggu.sv dv/sva/bw_ggu_chk.sv +vectors=$(GGU_DIR)/vectors.txt \
	  +seed=8 +ready=60,tb_ggu,8) 2>&1 | tee -a $(GGU_DIR)/results.txt | grep -E "FAIL|passed|ERROR" || status=1; \
	$(PY) dv/unit/ggu/check_f64.py --vectors $(GGU_DIR)/vectors.txt --dump $(GGU_DIR)/dump1.txt \
	  | tee -a $(GGU_DIR)/results.txt | grep -E "FAIL|worst|passed" || status=1; \
	awk -v status=$$status '/: [0-9]+ passed, [0-9]+ failed/ {p += $$(NF-3); f += $$(NF-1); n++} \
	  /^ERROR|Assertion failed/ {f++} \
	  END {if (n != 9) f++; printf "test-ggu: %d passed, %d failed\n", p, f; exit (f > 0 || status != 0)}' \
	  $(GGU_DIR)/results.txt

# The rate is measured with 32 pipelines in the simulator, which builds them in
# seconds where the Verilator build takes about twenty minutes: once at the
# core fed directly and once at the unit's own ports behind the scratchpad model.
perf-ggu: | venv
	mkdir -p $(GGU_DIR)
	$(PY) dv/unit/ggu/gen_ggu_vectors.py --seed 9 --perf 4000 --out $(GGU_DIR)/perf.txt
	@set -o pipefail; rm -f $(GGU_DIR)/perf.log; \
	$(call sim_run,$(GGU_SRC) -Irtl/include dv/unit/ggu/tb_ggu_core.sv \
	  +vectors=$(GGU_DIR)/perf.txt +perf,tb_ggu_core,1) 2>&1 | tee -a $(GGU_DIR)/perf.log | grep -E "FAIL|rate|passed|ERROR"; \
	$(call sim_run,$(GGU_SRC) -Irtl/include dv/unit/ggu/tb_ggu.sv dv/sva/bw_ggu_chk.sv -GPIPES=32 \
	  +vectors=$(GGU_DIR)/perf.txt +perf,tb_ggu,1) 2>&1 | tee -a $(GGU_DIR)/perf.log | grep -E "FAIL|rate|passed|ERROR"; \
	awk '/: [0-9]+ passed, [0-9]+ failed/ {p += $$(NF-3); f += $$(NF-1); n++} /^ERROR/ {f++} \
	  END {if (n != 2) f++; printf "perf-ggu: %d passed, %d failed\n", p, f; exit (f > 0 || p == 0)}' $(GGU_DIR)/perf.log

# One conversion pipeline on its own, with the constraints of the full build
.PHONY: synth-ggu-pipe
synth-ggu-pipe:
	$(call synth_run,rtl/common/common.f rtl/ggu/ggu.f,bw_ggu_pipe,,$(BUILD)/syn/ggu_pipe,syn/bw_top.sdc,include=rtl/include)
