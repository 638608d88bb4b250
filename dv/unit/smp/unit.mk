UNIT_TESTS += test-smp

SMP_BUILD := $(BUILD)/smp
SMP_SOURCES := $(shell cat rtl/common/common.f rtl/smp/smp.f) dv/sva/bw_smp_chk.sv dv/unit/smp/tb_smp.sv
SMP_TB := $(SMP_BUILD)/obj/tb_smp

$(SMP_TB): $(SMP_SOURCES) rtl/include/bw_smp.vh
	@mkdir -p $(SMP_BUILD)
	verilator $(VL_FLAGS) -j 2 -Wno-lint -Wno-style --top-module tb_smp -Mdir $(SMP_BUILD)/obj $(SMP_SOURCES) \
	  -o tb_smp > $(SMP_BUILD)/build.log 2>&1 || (tail -30 $(SMP_BUILD)/build.log; exit 1)

SMP_HOMO_SOURCES := $(shell cat rtl/common/common.f) rtl/smp/bw_smp_delay.v rtl/smp/bw_smp_floor.v \
	rtl/smp/bw_smp_homo.v dv/unit/smp/tb_smp_homo.sv
SMP_HOMO_TB := $(SMP_BUILD)/homo_obj/tb_smp_homo

$(SMP_HOMO_TB): $(SMP_HOMO_SOURCES)
	@mkdir -p $(SMP_BUILD)
	verilator $(VL_FLAGS) -j 2 -Wno-lint -Wno-style --top-module tb_smp_homo -Mdir $(SMP_BUILD)/homo_obj \
	  $(SMP_HOMO_SOURCES) -o tb_smp_homo > $(SMP_BUILD)/homo_build.log 2>&1 || (tail -30 $(SMP_BUILD)/homo_build.log; exit 1)

# Groups of FAR_POSITIONS in gen_smp.py, two positions each.
SMP_FAR_GROUPS := 0 1 2 3 4 5 6 7 8 9

# Functional cases on three seeds, with lane, fill and stream backpressure of 20, 0 and 50 percent, the
# far and non-finite tap positions in both modes (at most the control view's four lines filled), the
# hashed stream of seed 3 under the measurement's settings, and one run in the team simulator from a
# random two-state start. The homography alone then takes 4,096 random operand sets over eight jobs, half
# of them plane sweeps and half random matrices.
.PHONY: test-smp
test-smp: $(PY) $(SMP_TB) $(SMP_HOMO_TB)
	@pass=0; fail=0; \
	for run in "1 20 40" "2 0 5" "3 50 120"; do set -- $$run; \
	  $(PY) dv/unit/smp/gen_smp.py --seed $$1 --out $(SMP_BUILD)/case$$1 || exit 1; \
	  if $(SMP_TB) $(VL_RUN_FLAGS) +dir=$(SMP_BUILD)/case$$1 +seed=$$1 +pressure=$$2 +latency=$$3 +min_overlap=1 +min_follow=1 > $(SMP_BUILD)/run$$1.log 2>&1 \
	     && grep -q " 0 mismatches" $(SMP_BUILD)/run$$1.log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "seed $$1 failed, see $(SMP_BUILD)/run$$1.log"; grep -m5 -E "FAIL|Error|Fatal" $(SMP_BUILD)/run$$1.log; fi; \
	done; \
	for group in $(SMP_FAR_GROUPS); do \
	  $(PY) dv/unit/smp/gen_smp.py --kind far --group $$group --out $(SMP_BUILD)/far$$group || exit 1; \
	  if $(SMP_TB) $(VL_RUN_FLAGS) +dir=$(SMP_BUILD)/far$$group +seed=1 +pressure=20 +max_fills=4 > $(SMP_BUILD)/run_far$$group.log 2>&1 \
	     && grep -q " 0 mismatches" $(SMP_BUILD)/run_far$$group.log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "far group $$group failed, see $(SMP_BUILD)/run_far$$group.log"; grep -m5 -E "FAIL|Error|Fatal" $(SMP_BUILD)/run_far$$group.log; fi; \
	done; \
	$(PY) dv/unit/smp/gen_smp.py --kind hashed --seed 3 --out $(SMP_BUILD)/hashed3 || exit 1; \
	if $(SMP_TB) $(VL_RUN_FLAGS) +dir=$(SMP_BUILD)/hashed3 +seed=3 +pressure=0 +latency=200 +jitter=0 +hash_k=32 \
	     > $(SMP_BUILD)/run_hashed3.log 2>&1 && grep -q " 0 mismatches" $(SMP_BUILD)/run_hashed3.log; then pass=$$((pass+1)); \
	else fail=$$((fail+1)); echo "hashed seed 3 failed, see $(SMP_BUILD)/run_hashed3.log"; grep -m5 -E "FAIL|Error|Fatal" $(SMP_BUILD)/run_hashed3.log; fi; \
	if $(call sim_run_rand,-Irtl/include $(SMP_SOURCES) +dir=$(SMP_BUILD)/case2 +seed=2 +pressure=20,tb_smp,2,bw_smp) \
	     > $(SMP_BUILD)/run_sim.log 2>&1 && grep -q " 0 mismatches" $(SMP_BUILD)/run_sim.log; then pass=$$((pass+1)); \
	else fail=$$((fail+1)); echo "simulator run failed, see $(SMP_BUILD)/run_sim.log"; fi; \
	if $(PY) dv/unit/smp/gen_homo.py --seed 7 --out $(SMP_BUILD)/homo \
	     && $(SMP_HOMO_TB) $(VL_RUN_FLAGS) +dir=$(SMP_BUILD)/homo +count=512 +gap=30 > $(SMP_BUILD)/homo.log 2>&1 \
	     && grep -q " 0 mismatches" $(SMP_BUILD)/homo.log; then pass=$$((pass+1)); \
	else fail=$$((fail+1)); echo "homography failed, see $(SMP_BUILD)/homo.log"; grep -m5 -E "FAIL|Error|Fatal" $(SMP_BUILD)/homo.log; fi; \
	echo "smp: $$pass passed, $$fail failed"; test $$fail -eq 0

# Throughput through the tap cache with fills at 200 cycles, one line every 16 cycles. Each row is
# kind, hash cycles per slice (0 without the depth cache), lowest rate, and whether it is a known issue.
# A known issue counts only when its results match and the rate alone is short.
# Full sweeps: one 8 by 8 batch, 128 hypotheses, 4 views, 128 channels. Hashed rows: four batches back
# to back with every lookup hitting, K = 32, R = 8 and 4 or 2 views, timed from the first retire.
# The 2-view row is held to 0.9 of the rate stated for the hash, (D / R)(V - 1) / K = 0.5. The sample
# row is sixteen sample operations of two hypotheses on one 8 by 8 batch, 4 views, 128 channels.
SMP_PERF_ROWS := throughput:0:0.9:0 vertical:0:0.9:0 hashed:32:0.9:0 hashed_v2:32:0.45:0 sample:0:0.9:0

.PHONY: perf-smp
perf-smp: $(PY) $(SMP_TB)
	@pass=0; fail=0; known=0; \
	for row in $(SMP_PERF_ROWS); do \
	  kind=$${row%%:*}; rest=$${row#*:}; hash=$${rest%%:*}; rest=$${rest#*:}; rate=$${rest%%:*}; listed=$${rest#*:}; \
	  $(PY) dv/unit/smp/gen_smp.py --kind $$kind --seed 5 --out $(SMP_BUILD)/$$kind || exit 1; \
	  if $(SMP_TB) $(VL_RUN_FLAGS) +dir=$(SMP_BUILD)/$$kind +seed=5 +perf +pressure=0 +latency=200 +jitter=0 \
	       +hash_k=$$hash +min_rate=$$rate > $(SMP_BUILD)/$$kind.log 2>&1 && grep -q " 0 mismatches" $(SMP_BUILD)/$$kind.log; then \
	    pass=$$((pass+1)); \
	    if [ $$listed = 1 ]; then echo "$$kind: listed as a known issue but passes"; fi; \
	  elif [ $$listed = 1 ] && grep -q " 1 mismatches" $(SMP_BUILD)/$$kind.log \
	       && grep -q "FAIL throughput below" $(SMP_BUILD)/$$kind.log; then \
	    known=$$((known+1)); echo "$$kind: known issue, results match but the rate is below $$rate"; \
	  else fail=$$((fail+1)); grep -m5 -E "FAIL|Error|Fatal" $(SMP_BUILD)/$$kind.log; fi; \
	  grep "throughput" $(SMP_BUILD)/$$kind.log | sed "s/^/$$kind: /"; \
	done; echo "perf-smp: $$pass passed, $$fail failed, $$known known issues"; test $$fail -eq 0
