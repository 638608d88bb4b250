UNIT_TESTS += test-spm

SPM_SOURCES := $(shell cat rtl/common/common.f rtl/spm/spm.f) dv/sva/bw_common_chk.sv dv/sva/bw_spm_chk.sv \
	dv/unit/spm/tb_spm.sv
SPM_BUILD := $(BUILD)/spm
SPM_SEEDS := 1 2 3

.PHONY: test-spm
test-spm:
	@mkdir -p $(SPM_BUILD)
	verilator $(VL_FLAGS) -j 2 -Wno-lint -Wno-style --top-module tb_spm -Mdir $(SPM_BUILD)/obj $(SPM_SOURCES) \
	  -o tb_spm > $(SPM_BUILD)/build.log 2>&1 || (cat $(SPM_BUILD)/build.log; exit 1)
	@pass=0; fail=0; \
	run() { name=$$1; shift; if "$$@" > $(SPM_BUILD)/$$name.log 2>&1 && grep -q "test-spm: [0-9]* passed, 0 failed" $(SPM_BUILD)/$$name.log; \
	  then pass=$$((pass+1)); else fail=$$((fail+1)); echo "$$name failed, see $(SPM_BUILD)/$$name.log"; \
	  grep -m8 -E "MISMATCH|Error" $(SPM_BUILD)/$$name.log; fi; }; \
	for s in $(SPM_SEEDS); do run seed$$s $(SPM_BUILD)/obj/tb_spm $(VL_RUN_FLAGS) +verilator+seed+$$s; done; \
	run sim $(call sim_run_rand,-Irtl/include $(SPM_SOURCES),tb_spm,5,bw_spm); \
	echo "spm: $$pass passed, $$fail failed"; test $$fail -eq 0

# Unbounded proof of the arbiter's grant bound at four lanes and two banks
.PHONY: formal-spm
formal-spm:
	@mkdir -p $(SPM_BUILD)
	cd dv/unit/spm/formal && sby -f -d $(abspath $(SPM_BUILD))/formal spm_arb_bound.sby prove \
	  > $(abspath $(SPM_BUILD))/formal.log 2>&1; \
	  rc=$$?; tail -3 $(abspath $(SPM_BUILD))/formal.log; \
	  if [ $$rc -eq 0 ]; then echo "formal-spm: 1 passed, 0 failed"; else echo "formal-spm: 0 passed, 1 failed"; exit 1; fi
