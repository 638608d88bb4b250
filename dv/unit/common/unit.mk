UNIT_TESTS += test-common

COMMON_RTL := $(shell cat rtl/common/common.f)
COMMON_MACROS := rtl/common/macros_sim/fakeram7_256x256.v
COMMON_BUILD := $(BUILD)/common
COMMON_SEEDS := 1 2
COMMON_VECTORS := 50000
COMMON_FMA_VECTORS := $(COMMON_BUILD)/fma/fma.hex

# One million FMA triples, made once per build folder
$(COMMON_FMA_VECTORS): dv/unit/common/gen_fma_vectors.py $(PY)
	@mkdir -p $(@D)
	$(PY) dv/unit/common/gen_fma_vectors.py $@ > $(@D)/fma.log 2>&1 || (cat $(@D)/fma.log; exit 1)

# The fused multiply-add synthesized alone, against the block's constraints
.PHONY: synth-fp32-fma
synth-fp32-fma:
	$(call synth_run,rtl/common/common.f,bw_fp32_fma,,$(BUILD)/syn/fp32_fma,syn/bw_top.sdc,include=rtl/include)

.PHONY: test-common
test-common: $(PY) $(COMMON_FMA_VECTORS)
	@mkdir -p $(COMMON_BUILD)
	verilator $(VL_FLAGS) -j 2 -Wno-lint -Wno-style --top-module tb_fp -Mdir $(COMMON_BUILD)/obj_fp \
	  $(COMMON_RTL) dv/unit/common/tb_fp.sv -o tb_fp > $(COMMON_BUILD)/build_fp.log 2>&1 || (cat $(COMMON_BUILD)/build_fp.log; exit 1)
	verilator $(VL_FLAGS) -j 2 -Wno-lint -Wno-style --top-module tb_fma -Mdir $(COMMON_BUILD)/obj_fma \
	  $(COMMON_RTL) dv/sva/bw_fp32_chk.sv dv/unit/common/tb_fma.sv -o tb_fma > $(COMMON_BUILD)/build_fma.log 2>&1 || (cat $(COMMON_BUILD)/build_fma.log; exit 1)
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
	run fma_vectors cat $(COMMON_FMA_VECTORS:.hex=.log); \
	for s in $(COMMON_SEEDS); do \
	  run fp_seed$$s $(COMMON_BUILD)/obj_fp/tb_fp $(VL_RUN_FLAGS) +verilator+seed+$$s +vecdir=$(COMMON_BUILD)/vec; \
	  run fma_seed$$s $(COMMON_BUILD)/obj_fma/tb_fma $(VL_RUN_FLAGS) +verilator+seed+$$s +vectors=$(COMMON_FMA_VECTORS); \
	  run lib_seed$$s $(COMMON_BUILD)/obj_lib/tb_lib $(VL_RUN_FLAGS) +verilator+seed+$$s; \
	  run macro_seed$$s $(COMMON_BUILD)/obj_macro/tb_lib $(VL_RUN_FLAGS) +verilator+seed+$$s; \
	done; \
	run fp_sim $(call sim_run,-Irtl/include $(COMMON_RTL) dv/unit/common/tb_fp.sv +vecdir=$(COMMON_BUILD)/vec,tb_fp,3); \
	run fma_sim $(call sim_run,-Irtl/include $(COMMON_RTL) dv/sva/bw_fp32_chk.sv dv/unit/common/tb_fma.sv +vectors=$(COMMON_FMA_VECTORS),tb_fma,3); \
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
