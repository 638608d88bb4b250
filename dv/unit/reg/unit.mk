UNIT_TESTS += test-reg

REG_SOURCES := $(shell cat rtl/reg/reg.f) dv/sva/bw_reg_chk.sv dv/unit/reg/tb_reg.sv
REG_SEEDS := 1 2 3
REG_SIM_SEEDS := 11
REG_BUILD := $(BUILD)/reg

.PHONY: test-reg
test-reg:
	@mkdir -p $(REG_BUILD)
	verilator $(VL_FLAGS) -Wno-lint -Wno-style -Wno-TIMESCALEMOD --top-module tb_reg -Mdir $(REG_BUILD)/obj $(REG_SOURCES) -o tb_reg > $(REG_BUILD)/build.log 2>&1 || (cat $(REG_BUILD)/build.log; exit 1)
	@pass=0; fail=0; for s in $(REG_SEEDS); do \
	  if $(REG_BUILD)/obj/tb_reg $(VL_RUN_FLAGS) +seed=$$s > $(REG_BUILD)/seed$$s.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "seed $$s failed, see $(REG_BUILD)/seed$$s.log"; grep -m8 -E "ERROR|FAIL|Error" $(REG_BUILD)/seed$$s.log; fi; \
	done; \
	for s in $(REG_SIM_SEEDS); do \
	  if $(call sim_run_rand,-Irtl/include $(REG_SOURCES),tb_reg,$$s,bw_reg) +seed=$$s > $(REG_BUILD)/sim$$s.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "simulator seed $$s failed, see $(REG_BUILD)/sim$$s.log"; grep -m8 -E "ERROR|FAIL|Error" $(REG_BUILD)/sim$$s.log; fi; \
	done; echo "reg: $$pass passed, $$fail failed"; test $$fail -eq 0
