UNIT_TESTS += test-wr

WR_SOURCES := rtl/common/bw_fifo.v rtl/common/bw_ram_1r1w.v $(shell cat rtl/wr/wr.f) \
	$(wildcard dv/sva/bw_wr_chk.sv) dv/unit/wr/tb_wr.sv
WR_BUILD := $(BUILD)/wr
# case seed : response latency min : max : stall percent : options. The option abort_at gives
# the cycle of an abort in mid-traffic, after which the run ends once the writer is idle. The
# seed modulo 4 is the SH degree, and a seed of 4 modulo 5 puts the pixel table partly in the
# error region. Each run goes through Verilator and through the team simulator from a random
# start state.
WR_RUNS := 1:10:300:20:- 2:60:60:0:- 3:200:400:40:- 4:10:300:30:- 5:60:400:10:- 6:10:100:50:- \
	7:300:400:20:- 8:60:200:20:- 9:10:300:20:- 10:60:400:30:abort_at=600 11:10:300:20:abort_at=300

.PHONY: test-wr
test-wr: $(PY)
	@mkdir -p $(WR_BUILD)
	verilator $(VL_FLAGS) -j 8 -Wno-lint -Wno-style --top-module tb_wr -Mdir $(WR_BUILD)/obj $(WR_SOURCES) -o tb_wr > $(WR_BUILD)/build.log 2>&1 || (cat $(WR_BUILD)/build.log; exit 1)
	@pass=0; fail=0; for r in $(WR_RUNS); do \
	  set -- $$(echo $$r | tr ':' ' '); \
	  $(PY) dv/unit/wr/wr_ref.py --out $(WR_BUILD)/case$$1 --seed $$1 > /dev/null || { fail=$$((fail+1)); continue; }; \
	  extra=$$(echo "$$5" | tr ',' '\n' | grep -v -e '^-$$' | sed 's/^/+/' | tr '\n' ' '); \
	  args="+case=$(WR_BUILD)/case$$1 +seed=$$1 +lat_min=$$2 +lat_max=$$3 +stall=$$4 $$extra"; \
	  if $(WR_BUILD)/obj/tb_wr $(VL_RUN_FLAGS) $$args > $(WR_BUILD)/run$$1.log 2>&1 \
	     && grep -q "wr: [0-9]* passed, 0 failed" $(WR_BUILD)/run$$1.log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "run $$r failed, see $(WR_BUILD)/run$$1.log"; grep -m8 -E "ERROR|differ|expected" $(WR_BUILD)/run$$1.log; fi; \
	  if $(call sim_run_rand,-Irtl/include $(WR_SOURCES) $$args,tb_wr,$$1,bw_wr) > $(WR_BUILD)/sim$$1.log 2>&1 \
	     && grep -q "wr: [0-9]* passed, 0 failed" $(WR_BUILD)/sim$$1.log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "run $$r failed in the simulator, see $(WR_BUILD)/sim$$1.log"; grep -m8 -E "ERROR|differ|expected" $(WR_BUILD)/sim$$1.log; fi; \
	done; echo "wr: $$pass passed, $$fail failed"; test $$fail -eq 0
