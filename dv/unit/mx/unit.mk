UNIT_TESTS += test-mx

MX_SOURCES := $(shell cat rtl/common/common.f rtl/mx/mx.f) dv/sva/bw_mx_chk.sv \
	dv/unit/mx/spm_model.sv dv/unit/mx/tb_mx.sv
MX_BUILD := $(BUILD)/mx
MX_VL := verilator $(VL_FLAGS) -Wno-lint -Wno-style --build-jobs 4 --top-module tb_mx
# seed : kind : operations : scratchpad stall percent : issue gap percent : abort cycle (-1 none)
MX_RUNS := 1:mixed:4:0:0:-1 2:mixed:4:30:20:-1 3:mixed:4:60:0:-1 4:conv:3:20:50:-1 \
	5:gemm:6:40:10:-1 6:fault:6:20:10:-1 7:fault:6:50:30:-1 8:mixed:3:20:0:150 9:mixed:3:0:0:40 \
	10:attn:4:0:0:-1 11:attn:4:30:20:-1 12:attn:4:50:0:-1 13:deconv:4:0:0:-1 14:deconv:4:30:0:-1 \
	15:deconv:4:60:20:-1 16:deconv:3:20:0:120 17:edge:4:20:0:-1 18:ring:3:0:0:-1 19:ring:3:40:20:-1 \
	20:ring:4:60:0:-1 21:ring:2:20:50:-1 22:ring:4:30:0:-1 23:cold:3:0:0:-1 24:cold:4:40:20:-1 \
	25:cold:2:20:0:-1 26:drain:2:0:0:-1 27:drain:2:40:20:-1

.PHONY: test-mx perf-mx
$(MX_BUILD)/dim8/tb_mx: $(MX_SOURCES)
	@mkdir -p $(MX_BUILD)/dim8
	$(MX_VL) -GDIM=8 -Mdir $(MX_BUILD)/dim8 $(MX_SOURCES) -o tb_mx > $(MX_BUILD)/dim8.log 2>&1 || (tail -30 $(MX_BUILD)/dim8.log; exit 1)

$(MX_BUILD)/dim32/tb_mx: $(MX_SOURCES)
	@mkdir -p $(MX_BUILD)/dim32
	$(MX_VL) -GDIM=32 -Mdir $(MX_BUILD)/dim32 $(MX_SOURCES) -o tb_mx > $(MX_BUILD)/dim32.log 2>&1 || (tail -30 $(MX_BUILD)/dim32.log; exit 1)

test-mx: $(PY) $(MX_BUILD)/dim8/tb_mx
	@pass=0; fail=0; for r in $(MX_RUNS); do \
	  set -- $$(echo $$r | tr ':' ' '); c=$(MX_BUILD)/case$$1; ab=""; [ $$6 -ge 0 ] && ab="--aborted"; \
	  if $(PY) dv/unit/mx/mx_ref.py gen --out $$c --seed $$1 --dim 8 --kind $$2 --ops $$3 > $$c.gen.log 2>&1 \
	     && $(MX_BUILD)/dim8/tb_mx $(VL_RUN_FLAGS) +case=$$c +mem_in=$$c/mem_in.hex +seed=$$1 +stall=$$4 \
	        +gap=$$5 +abort_at=$$6 +timeout=4000000 > $$c.log 2>&1 \
	     && $(PY) dv/unit/mx/mx_ref.py check --out $$c $$ab >> $$c.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "run $$r failed, see $$c.log"; grep -m6 -E "ERROR|Error|differ|mismatch|expected|got" $$c.log; fi; \
	done; echo "mx: $$pass passed, $$fail failed"; test $$fail -eq 0

# Active MAC cycles over the span from first issue to last retire, four output groups back to back.
perf-mx: $(PY) $(MX_BUILD)/dim32/tb_mx
	@c=$(MX_BUILD)/perf; $(PY) dv/unit/mx/mx_ref.py gen --out $$c --seed 11 --dim 32 --kind perf --ops 4 > /dev/null \
	  && $(MX_BUILD)/dim32/tb_mx $(VL_RUN_FLAGS) +case=$$c +mem_in=$$c/mem_in.hex +seed=11 +stall=0 +timeout=400000 > $$c.log 2>&1 \
	  && $(PY) dv/unit/mx/mx_ref.py check --out $$c >> $$c.log 2>&1 \
	  && awk '/^active/ { f = $$2 / $$4; printf "perf-mx: active fraction %.4f (%d of %d cycles)\n", f, $$2, $$4; exit !(f >= 0.90) }' $$c.log \
	  && echo "perf-mx: 1 passed, 0 failed" || { grep -m6 -E "ERROR|differ|mismatch|active" $$c.log; echo "perf-mx: 0 passed, 1 failed"; exit 1; }

# The layout-size array and one processing element on their own, with the constraints of the
# full build (outside CI)
.PHONY: synth-mx-dim8 synth-mx-pe
synth-mx-dim8:
	$(call synth_run,rtl/common/common.f rtl/mx/mx.f,bw_mx,DIM=8,$(BUILD)/syn/mx_dim8,syn/bw_top.sdc,include=rtl/include)
synth-mx-pe:
	$(call synth_run,rtl/common/common.f rtl/mx/mx.f,bw_mx_pe,,$(BUILD)/syn/mx_pe,syn/bw_top.sdc,include=rtl/include)

# Active MAC cycles on one-word GEMM passes at the layout size, where the drain of a pass and the
# next pass of one group meet (a figure, no target)
.PHONY: perf-mx-gemm
perf-mx-gemm: $(PY) $(MX_BUILD)/dim8/tb_mx
	@c=$(MX_BUILD)/perf_gemm; $(PY) dv/unit/mx/mx_ref.py gen --out $$c --seed 12 --dim 8 --kind gemm1 --ops 2 > /dev/null \
	  && $(MX_BUILD)/dim8/tb_mx $(VL_RUN_FLAGS) +case=$$c +mem_in=$$c/mem_in.hex +seed=12 +stall=0 +timeout=400000 > $$c.log 2>&1 \
	  && $(PY) dv/unit/mx/mx_ref.py check --out $$c >> $$c.log 2>&1 \
	  && awk '/^active/ { printf "perf-mx-gemm: active fraction %.4f (%d of %d cycles)\n", $$2 / $$4, $$2, $$4 }' $$c.log \
	  && echo "perf-mx-gemm: 1 passed, 0 failed" || { grep -m6 -E "ERROR|differ|mismatch|active" $$c.log; echo "perf-mx-gemm: 0 passed, 1 failed"; exit 1; }
