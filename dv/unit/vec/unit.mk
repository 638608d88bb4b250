UNIT_TESTS += test-vec

VEC_SOURCES := $(shell cat rtl/common/common.f rtl/vec/vec.f) dv/sva/bw_vec_chk.sv \
	dv/unit/mx/spm_model.sv dv/unit/vec/tb_vec.sv
VEC_BUILD := $(BUILD)/vec
# seed : kind : operations : scratchpad stall percent : issue gap percent : commit stall percent : abort cycle
# The inverse runs take means over 1 to 256 pixels (by seed) to read every entry of the 1/n table.
# The fused runs hold LayerNorm over equal channels and the sums of products on random operands.
VEC_RUNS := 1:mixed:8:0:0:0:-1 2:mixed:8:30:20:30:-1 3:norm:5:50:0:0:-1 4:act:6:20:10:0:-1 \
	5:reduce:8:30:0:60:-1 6:fault:9:20:20:20:-1 7:fault:9:40:0:40:-1 8:mixed:4:10:0:10:120 \
	9:reduce:4:20:0:80:120 10:reduce:4:20:0:80:100 12:inverse:0:0:0:0:-1 13:inverse:0:10:0:0:-1 \
	14:inverse:0:0:0:0:-1 15:inverse:0:10:0:0:-1 16:fused:0:0:0:0:-1 17:fused:0:20:10:20:-1

# The unit tests run in the team simulator, which compiles the unit in seconds. Coverage needs
# Verilator, so a build with coverage flags (or VEC_ENGINE=vl) takes that path.
VEC_ENGINE ?= $(if $(findstring --coverage,$(VL_FLAGS)),vl,sim)

.PHONY: test-vec
ifeq ($(VEC_ENGINE),vl)
$(VEC_BUILD)/tb_vec: $(VEC_SOURCES)
	@mkdir -p $(VEC_BUILD)
	verilator $(VL_FLAGS) -Wno-lint -Wno-style --build-jobs 2 --top-module tb_vec -Mdir $(VEC_BUILD)/obj \
	  $(VEC_SOURCES) -o tb_vec > $(VEC_BUILD)/build.log 2>&1 || (tail -30 $(VEC_BUILD)/build.log; exit 1)
	cp $(VEC_BUILD)/obj/tb_vec $@
else
$(VEC_BUILD)/tb_vec: $(VEC_SOURCES)
	@mkdir -p $(VEC_BUILD)
	@$(call sim_launcher,-Irtl/include $(VEC_SOURCES),tb_vec,bw_vec,$@)
endif

test-vec: $(PY) $(VEC_BUILD)/tb_vec
	@pass=0; fail=0; \
	for r in $(VEC_RUNS); do \
	  set -- $$(echo $$r | tr ':' ' '); c=$(VEC_BUILD)/case$$1; ab=""; [ $$7 -ge 0 ] && ab="--aborted"; \
	  if $(PY) dv/unit/vec/vec_ref.py gen --out $$c --seed $$1 --kind $$2 --ops $$3 > $$c.gen.log 2>&1 \
	     && $(VEC_BUILD)/tb_vec $(VL_RUN_FLAGS) +case=$$c +mem_in=$$c/mem_in.hex +seed=$$1 +stall=$$4 \
	        +gap=$$5 +commit_stall=$$6 +abort_at=$$7 > $$c.log 2>&1 \
	     && $(PY) dv/unit/vec/vec_ref.py check --out $$c $$ab >> $$c.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "run $$r failed, see $$c.log"; grep -m6 -E "ERROR|Error|differ|mismatch|expected|got" $$c.log; fi; \
	done; echo "vec: $$pass passed, $$fail failed"; test $$fail -eq 0

.PHONY: perf-vec
perf-vec: $(PY) $(VEC_BUILD)/tb_vec
	@c=$(VEC_BUILD)/perf; \
	if $(PY) dv/unit/vec/vec_ref.py gen --out $$c --seed 1 --kind perf > $$c.gen.log 2>&1 \
	   && $(VEC_BUILD)/tb_vec $(VL_RUN_FLAGS) +case=$$c +mem_in=$$c/mem_in.hex +seed=1 > $$c.log 2>&1 \
	   && $(PY) dv/unit/vec/vec_ref.py check --out $$c >> $$c.log 2>&1; then \
	  $(PY) dv/unit/vec/perf_vec.py $$c.log && echo "perf-vec: 1 passed, 0 failed" \
	    || { echo "perf-vec: 0 passed, 1 failed"; exit 1; }; \
	else grep -m6 -E "ERROR|differ|mismatch|expected|got" $$c.log; echo "perf-vec: 0 passed, 1 failed"; exit 1; fi
