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

# The last core run has 32 pipelines, the only size with more than one
# group behind the dispatch register.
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
	$(call sim_run,$(GGU_SRC) -Irtl/include dv/unit/ggu/tb_ggu_core.sv -GPIPES=32 +vectors=$(GGU_DIR)/vectors.txt \
	  +seed=9 +ready=70 +gap=10,tb_ggu_core,9) 2>&1 | tee -a $(GGU_DIR)/results.txt | grep -E "FAIL|passed|ERROR" || status=1; \
	$(PY) dv/unit/ggu/check_f64.py --vectors $(GGU_DIR)/vectors.txt --dump $(GGU_DIR)/dump1.txt \
	  | tee -a $(GGU_DIR)/results.txt | grep -E "FAIL|worst|passed" || status=1; \
	awk -v status=$$status '/: [0-9]+ passed, [0-9]+ failed/ {p += $$(NF-3); f += $$(NF-1); n++} \
	  /^ERROR|Assertion failed/ {f++} \
	  END {if (n != 10) f++; printf "test-ggu: %d passed, %d failed\n", p, f; exit (f > 0 || status != 0)}' \
	  $(GGU_DIR)/results.txt

# Extended multiply-add of the position chain against exactly rounded results,
# with random stalls of its stage enable
UNIT_TESTS += test-ggu-efma

.PHONY: test-ggu-efma

GGU_EFMA_RTL := rtl/common/bw_lzc.v rtl/common/bw_csa_tree.v rtl/common/bw_mul_csa.v rtl/ggu/bw_ggu_efma.v

$(GGU_DIR)/efma/tb: $(GGU_EFMA_RTL) rtl/include/bw_ggu.vh dv/unit/ggu/tb_ggu_efma.sv
	mkdir -p $(GGU_DIR)
	verilator $(VL_FLAGS) -Mdir $(GGU_DIR)/efma $(GGU_EFMA_RTL) \
	  dv/unit/ggu/tb_ggu_efma.sv --top-module tb_ggu_efma -o tb > $(GGU_DIR)/efma.log 2>&1

$(GGU_DIR)/efma_%.txt: dv/unit/ggu/gen_efma_vectors.py dv/unit/ggu/ggu_ref.py | venv
	mkdir -p $(GGU_DIR)
	$(PY) dv/unit/ggu/gen_efma_vectors.py --seed $* --count 20000 --out $@

test-ggu-efma: $(GGU_DIR)/efma/tb $(GGU_DIR)/efma_1.txt $(GGU_DIR)/efma_2.txt
	@set -o pipefail; status=0; rm -f $(GGU_DIR)/efma_results.txt; \
	for run in "+vectors=$(GGU_DIR)/efma_1.txt +seed=1" "+vectors=$(GGU_DIR)/efma_2.txt +seed=2 +stall=30"; do \
	  $(GGU_DIR)/efma/tb $$run $(VL_RUN_FLAGS) | tee -a $(GGU_DIR)/efma_results.txt | grep -E "FAIL|passed" || status=1; \
	done; \
	$(call sim_run,$(GGU_EFMA_RTL) -Irtl/include dv/unit/ggu/tb_ggu_efma.sv \
	  +vectors=$(GGU_DIR)/efma_2.txt +stall=10,tb_ggu_efma,3) 2>&1 | tee -a $(GGU_DIR)/efma_results.txt \
	  | grep -E "FAIL|passed|ERROR" || status=1; \
	awk -v status=$$status '/: [0-9]+ passed, [0-9]+ failed/ {p += $$(NF-3); f += $$(NF-1); n++} /^ERROR/ {f++} \
	  END {if (n != 3) f++; printf "test-ggu-efma: %d passed, %d failed\n", p, f; exit (f > 0 || status != 0)}' \
	  $(GGU_DIR)/efma_results.txt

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

# The band 3 recurrence and the SH rotation alone, so that their timing is not
# hidden behind the worst path of the whole pipeline
.PHONY: synth-ggu-band3 synth-ggu-shrot
synth-ggu-band3:
	$(call synth_run,rtl/common/common.f rtl/ggu/ggu.f,bw_ggu_wigner,BAND=3,$(BUILD)/syn/ggu_band3,syn/bw_top.sdc,include=rtl/include)
synth-ggu-shrot:
	$(call synth_run,rtl/common/common.f rtl/ggu/ggu.f,bw_ggu_shrot,,$(BUILD)/syn/ggu_shrot,syn/bw_top.sdc,include=rtl/include)

# The extended-precision position chain on its own, each half with its own
# multiply-add
.PHONY: synth-ggu-chain
synth-ggu-chain:
	$(call synth_run,rtl/common/common.f rtl/ggu/ggu.f,bw_ggu_backproj,,$(BUILD)/syn/ggu_backproj,syn/bw_top.sdc,include=rtl/include) && \
	$(call synth_run,rtl/common/common.f rtl/ggu/ggu.f,bw_ggu_extrinsic,,$(BUILD)/syn/ggu_extrinsic,syn/bw_top.sdc,include=rtl/include)
