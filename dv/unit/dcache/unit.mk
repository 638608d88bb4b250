UNIT_TESTS += test-dcache

DCACHE_BUILD := $(BUILD)/dcache
DCACHE_SEEDS := 1 2 3
DCACHE_SOURCES := $(shell cat rtl/common/common.f rtl/dcache/dcache.f) dv/sva/bw_dcache_chk.sv dv/sva/bw_dcache_formal_chk.sv \
  dv/unit/dcache/tb_dcache.sv
DCACHE_VL := verilator $(VL_FLAGS) -j 2 -Wno-lint -Wno-style --top-module tb_dcache

$(DCACHE_BUILD)/obj/tb_dcache: $(DCACHE_SOURCES)
	@mkdir -p $(DCACHE_BUILD)
	$(DCACHE_VL) -Mdir $(DCACHE_BUILD)/obj $(DCACHE_SOURCES) -o tb_dcache > $(DCACHE_BUILD)/build.log 2>&1 || (tail -30 $(DCACHE_BUILD)/build.log; exit 1)

$(DCACHE_BUILD)/obj_min/tb_dcache: $(DCACHE_SOURCES)
	@mkdir -p $(DCACHE_BUILD)
	$(DCACHE_VL) -DBW_NO_DCACHE -Mdir $(DCACHE_BUILD)/obj_min $(DCACHE_SOURCES) -o tb_dcache > $(DCACHE_BUILD)/build_min.log 2>&1 || (tail -30 $(DCACHE_BUILD)/build_min.log; exit 1)

# Three seeds with stream backpressure of 30, 0 and 60 percent, the minimal build, and one run in the team simulator
.PHONY: test-dcache
test-dcache: $(PY) $(DCACHE_BUILD)/obj/tb_dcache $(DCACHE_BUILD)/obj_min/tb_dcache
	@for s in $(DCACHE_SEEDS); do $(PY) dv/unit/dcache/gen_dcache.py --seed $$s --out $(DCACHE_BUILD)/case$$s || exit 1; done
	@pass=0; fail=0; \
	for run in "1 30" "2 0" "3 60"; do set -- $$run; \
	  if $(DCACHE_BUILD)/obj/tb_dcache $(VL_RUN_FLAGS) +dir=$(DCACHE_BUILD)/case$$1 +seed=$$1 +pressure=$$2 > $(DCACHE_BUILD)/run$$1.log 2>&1 \
	     && grep -q " 0 mismatches" $(DCACHE_BUILD)/run$$1.log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "seed $$1 failed, see $(DCACHE_BUILD)/run$$1.log"; grep -m5 -E "FAIL|Error|Fatal" $(DCACHE_BUILD)/run$$1.log; fi; \
	done; \
	if $(DCACHE_BUILD)/obj_min/tb_dcache $(VL_RUN_FLAGS) +dir=$(DCACHE_BUILD)/case1 +seed=4 +nocache > $(DCACHE_BUILD)/run_min.log 2>&1 \
	   && grep -q " 0 mismatches" $(DCACHE_BUILD)/run_min.log; then pass=$$((pass+1)); \
	else fail=$$((fail+1)); echo "minimal build failed, see $(DCACHE_BUILD)/run_min.log"; fi; \
	if $(call sim_run_rand,-Irtl/include $(DCACHE_SOURCES) +dir=$(DCACHE_BUILD)/case2 +seed=2,tb_dcache,2,bw_dcache) \
	     > $(DCACHE_BUILD)/run_sim.log 2>&1 && grep -q " 0 mismatches" $(DCACHE_BUILD)/run_sim.log; then pass=$$((pass+1)); \
	else fail=$$((fail+1)); echo "simulator run failed, see $(DCACHE_BUILD)/run_sim.log"; fi; \
	echo "dcache: $$pass passed, $$fail failed"; test $$fail -eq 0

# Bounded proof at four entries and a lag of 2: minimum-distance result, lowest index on ties,
# commit n - L applied exactly before lookup n, window inside the hypothesis range (depth 20)
.PHONY: formal-dcache
formal-dcache:
	@mkdir -p $(DCACHE_BUILD)
	cd formal/dcache && sby -f -d $(abspath $(DCACHE_BUILD))/formal dcache_cam.sby > $(abspath $(DCACHE_BUILD))/formal.log 2>&1; \
	  rc=$$?; tail -3 $(abspath $(DCACHE_BUILD))/formal.log; \
	  if [ $$rc -eq 0 ]; then echo "formal-dcache: 1 passed, 0 failed"; else echo "formal-dcache: 0 passed, 1 failed"; exit 1; fi
