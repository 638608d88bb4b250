UNIT_TESTS += test-cmd

CMD_SOURCES := rtl/common/bw_ram_1r1w.v $(shell cat rtl/cmd/cmd.f) dv/sva/bw_cmd_chk.sv dv/unit/cmd/tb_cmd.sv
CMD_SEEDS := 1 2 3 4 5 6 7 8
CMD_SIM_SEEDS := 11 12
CMD_BUILD := $(BUILD)/cmd

.PHONY: test-cmd
test-cmd:
	@mkdir -p $(CMD_BUILD)
	verilator $(VL_FLAGS) -Wno-lint -Wno-style -Wno-TIMESCALEMOD --top-module tb_cmd -Mdir $(CMD_BUILD)/obj $(CMD_SOURCES) -o tb_cmd > $(CMD_BUILD)/build.log 2>&1 || (cat $(CMD_BUILD)/build.log; exit 1)
	@pass=0; fail=0; for s in $(CMD_SEEDS); do \
	  if $(CMD_BUILD)/obj/tb_cmd $(VL_RUN_FLAGS) +seed=$$s > $(CMD_BUILD)/seed$$s.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "seed $$s failed, see $(CMD_BUILD)/seed$$s.log"; grep -m8 -E "ERROR|FAIL|Error" $(CMD_BUILD)/seed$$s.log; fi; \
	done; \
	for s in $(CMD_SIM_SEEDS); do \
	  if $(call sim_run_rand,-Irtl/include $(CMD_SOURCES),tb_cmd,$$s,bw_cmd) +seed=$$s > $(CMD_BUILD)/sim$$s.log 2>&1; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "simulator seed $$s failed, see $(CMD_BUILD)/sim$$s.log"; grep -m8 -E "ERROR|FAIL|Error" $(CMD_BUILD)/sim$$s.log; fi; \
	done; echo "cmd: $$pass passed, $$fail failed"; test $$fail -eq 0

# Bounded proof of the scoreboard, outside the test target.
.PHONY: formal-cmd
formal-cmd:
	@mkdir -p $(BUILD)/formal
	cd formal/cmd && sby -f --prefix ../../$(BUILD)/formal/cmd cmd.sby
