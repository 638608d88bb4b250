UNIT_TESTS += test-common

COMMON_RTL := $(shell cat rtl/common/common.f)
COMMON_MACROS := rtl/common/macros_sim/fakeram7_256x256.v
COMMON_BUILD := $(BUILD)/common
COMMON_SEEDS := 1 2
COMMON_VECTORS := 50000

.PHONY: test-common
test-common: $(PY)
	@mkdir -p $(COMMON_BUILD)
	verilator $(VL_FLAGS) -j 2 -Wno-lint -Wno-style --top-module tb_fp -Mdir $(COMMON_BUILD)/obj_fp \
	  $(COMMON_RTL) dv/unit/common/tb_fp.sv -o tb_fp > $(COMMON_BUILD)/build_fp.log 2>&1 || (cat $(COMMON_BUILD)/build_fp.log; exit 1)
	verilator $(VL_FLAGS) -j 2 -Wno-lint -Wno-style --top-module tb_lib -Mdir $(COMMON_BUILD)/obj_lib \
	  $(COMMON_RTL) dv/sva/bw_common_chk.sv dv/unit/common/tb_lib.sv -o tb_lib > $(COMMON_BUILD)/build_lib.log 2>&1 || (cat $(COMMON_BUILD)/build_lib.log; exit 1)
	verilator $(VL_FLAGS) -j 2 -DBW_USE_MACROS -Wno-lint -Wno-style --top-module tb_lib -Mdir $(COMMON_BUILD)/obj_macro \
	  $(COMMON_RTL) $(COMMON_MACROS) dv/sva/bw_common_chk.sv dv/unit/common/tb_lib.sv -o tb_lib > $(COMMON_BUILD)/build_macro.log 2>&1 || (cat $(COMMON_BUILD)/build_macro.log; exit 1)
	@pass=0; fail=0; \
	run() { name=$$1; shift; if "$$@" > $(COMMON_BUILD)/$$name.log 2>&1 && grep -q " passed, 0 failed" $(COMMON_BUILD)/$$name.log; \
	  then pass=$$((pass+1)); else fail=$$((fail+1)); echo "$$name failed, see $(COMMON_BUILD)/$$name.log"; \
	  grep -m8 -E "MISMATCH|FAIL|Error" $(COMMON_BUILD)/$$name.log; fi; }; \
	run vectors $(PY) dv/unit/common/gen_vectors.py $(COMMON_BUILD)/vec $(COMMON_VECTORS); \
	run sweep $(PY) dv/unit/common/fp_sweep.py; \
	for s in $(COMMON_SEEDS); do \
	  run fp_seed$$s $(COMMON_BUILD)/obj_fp/tb_fp $(VL_RUN_FLAGS) +verilator+seed+$$s +vecdir=$(COMMON_BUILD)/vec; \
	  run lib_seed$$s $(COMMON_BUILD)/obj_lib/tb_lib $(VL_RUN_FLAGS) +verilator+seed+$$s; \
	  run macro_seed$$s $(COMMON_BUILD)/obj_macro/tb_lib $(VL_RUN_FLAGS) +verilator+seed+$$s; \
	done; \
	run fp_sim $(call sim_run,-Irtl/include $(COMMON_RTL) dv/unit/common/tb_fp.sv +vecdir=$(COMMON_BUILD)/vec,tb_fp,3); \
	run lib_sim $(call sim_run_rand,-Irtl/include $(COMMON_RTL) dv/sva/bw_common_chk.sv dv/unit/common/tb_lib.sv,tb_lib,4,bw_fifo); \
	echo "common: $$pass passed, $$fail failed"; test $$fail -eq 0

# SYNTHESIS OF THE FP OPERATORS
# Each operator alone with the common library, against the block's constraints.
FP_SYN_OPS := mul add mac recip rsqrt exp i2f
FP_SYN_TOP_mul := bw_fp32_mul
FP_SYN_TOP_add := bw_fp32_add
FP_SYN_TOP_mac := bw_fp16_mac
FP_SYN_TOP_recip := bw_fp32_recip
FP_SYN_TOP_rsqrt := bw_fp32_rsqrt
FP_SYN_TOP_exp := bw_fp32_exp
FP_SYN_TOP_i2f := bw_int32_to_fp32

.PHONY: synth-fp $(addprefix synth-fp-,$(FP_SYN_OPS))
synth-fp: $(addprefix synth-fp-,$(FP_SYN_OPS))
$(addprefix synth-fp-,$(FP_SYN_OPS)): synth-fp-%:
	$(call synth_run,rtl/common/common.f,$(FP_SYN_TOP_$*),,$(BUILD)/syn/fp_$*,syn/bw_top.sdc,include=rtl/include)
