# SHORT TESTS OF THE MUTANT ROWS
# The simulator runs of a unit's own test target alone, without its Verilator builds, which take
# most of the CPU time of a mutant row. A row of dv/mutants/mutants.tsv names one of these only
# where it was seen to kill that row.
.PHONY: test-cmd-quick test-reg-quick test-dcache-quick test-smp-quick test-ggu-quick test-common-quick test-wr-quick

comma := ,
# $(call quick_run,NAME,LOG,PATTERN,COMMAND[,REJECT]): one run, counted in pass and fail. It passes
# when the command exits 0, its log holds PATTERN (where given) and no line matches REJECT (where
# given), as in the unit's own target.
quick_run = if $(4) > $(2) 2>&1 $(if $(3),&& grep -q -E "$(3)" $(2)) $(if $(5),&& ! grep -q -E "$(5)" $(2)); \
	then pass=$$((pass+1)); else fail=$$((fail+1)); echo "$(1) failed, see $(2)"; \
	grep -m5 -E "ERROR|FAIL|Error|differ|mismatch" $(2); fi
quick_end = echo "$(1): $$pass passed, $$fail failed"; test $$fail -eq 0

test-cmd-quick:
	@mkdir -p $(CMD_BUILD); pass=0; fail=0; for s in $(CMD_SIM_SEEDS); do \
	  $(call quick_run,simulator seed $$s,$(CMD_BUILD)/sim$$s.log,,$(call sim_run_rand,-Irtl/include $(CMD_SOURCES),tb_cmd,$$s,bw_cmd) +seed=$$s); \
	done; $(call quick_end,test-cmd-quick)

test-reg-quick:
	@mkdir -p $(REG_BUILD); pass=0; fail=0; for s in $(REG_SIM_SEEDS); do \
	  $(call quick_run,simulator seed $$s,$(REG_BUILD)/sim$$s.log,,$(call sim_run_rand,-Irtl/include $(REG_SOURCES),tb_reg,$$s,bw_reg) +seed=$$s); \
	done; $(call quick_end,test-reg-quick)

test-dcache-quick: $(PY)
	@mkdir -p $(DCACHE_BUILD); pass=0; fail=0; \
	$(PY) dv/unit/dcache/gen_dcache.py --seed 2 --out $(DCACHE_BUILD)/case2 || exit 1; \
	$(call quick_run,simulator run,$(DCACHE_BUILD)/run_sim.log, 0 mismatches,$(call sim_run_rand,-Irtl/include $(DCACHE_SOURCES) +dir=$(DCACHE_BUILD)/case2 +seed=2,tb_dcache,2,bw_dcache)); \
	$(call quick_end,test-dcache-quick)

test-smp-quick: $(PY)
	@mkdir -p $(SMP_BUILD); pass=0; fail=0; \
	$(PY) dv/unit/smp/gen_smp.py --seed 2 --out $(SMP_BUILD)/case2 || exit 1; \
	$(call quick_run,simulator run,$(SMP_BUILD)/run_sim.log, 0 mismatches,$(call sim_run_rand,-Irtl/include $(SMP_SOURCES) +dir=$(SMP_BUILD)/case2 +seed=2 +pressure=20,tb_smp,2,bw_smp)); \
	$(call quick_end,test-smp-quick)

test-ggu-quick: $(GGU_DIR)/vectors.txt $(GGU_DIR)/minimal.txt
	@pass=0; fail=0; \
	$(call quick_run,core seed 7,$(GGU_DIR)/quick7.log,tb_ggu_core: [0-9]+ passed$(comma) 0 failed,$(call sim_run,$(GGU_SRC) -Irtl/include dv/unit/ggu/tb_ggu_core.sv +vectors=$(GGU_DIR)/vectors.txt +seed=7 +ready=50 +gap=10,tb_ggu_core,7),^ERROR|Assertion failed); \
	$(call quick_run,minimal core seed 4,$(GGU_DIR)/quick4.log,tb_ggu_core: [0-9]+ passed$(comma) 0 failed,$(call sim_run,$(GGU_SRC) -Irtl/include dv/unit/ggu/tb_ggu_core.sv -GPIPES=2 -GHAS_SH23=0 +vectors=$(GGU_DIR)/minimal.txt +seed=4 +ready=60 +gap=20,tb_ggu_core,4),^ERROR|Assertion failed); \
	$(call quick_run,unit seed 8,$(GGU_DIR)/quick8.log,tb_ggu: [0-9]+ passed$(comma) 0 failed,$(call sim_run,$(GGU_SRC) -Irtl/include dv/unit/ggu/tb_ggu.sv dv/sva/bw_ggu_chk.sv +vectors=$(GGU_DIR)/vectors.txt +seed=8 +ready=60,tb_ggu,8),^ERROR|Assertion failed); \
	$(call quick_end,test-ggu-quick)

test-common-quick: $(PY) $(COMMON_FMA_VECTORS)
	@mkdir -p $(COMMON_BUILD); pass=0; fail=0; \
	$(PY) dv/unit/common/gen_vectors.py $(COMMON_BUILD)/vec $(COMMON_VECTORS) > $(COMMON_BUILD)/vectors.log 2>&1 || exit 1; \
	$(call quick_run,fp_sim,$(COMMON_BUILD)/fp_sim.log, passed$(comma) 0 failed,$(call sim_run,-Irtl/include $(COMMON_RTL) dv/unit/common/tb_fp.sv +vecdir=$(COMMON_BUILD)/vec,tb_fp,3)); \
	$(call quick_run,fma_sim,$(COMMON_BUILD)/fma_sim.log, passed$(comma) 0 failed,$(call sim_run,-Irtl/include $(COMMON_RTL) dv/sva/bw_fp32_chk.sv dv/unit/common/tb_fma.sv +vectors=$(COMMON_FMA_VECTORS),tb_fma,3)); \
	$(call quick_run,lib_sim,$(COMMON_BUILD)/lib_sim.log, passed$(comma) 0 failed,$(call sim_run_rand,-Irtl/include $(COMMON_RTL) dv/sva/bw_common_chk.sv dv/unit/common/tb_lib.sv,tb_lib,4,bw_fifo)); \
	$(call quick_end,test-common-quick)

test-wr-quick: $(PY)
	@mkdir -p $(WR_BUILD); pass=0; fail=0; for r in $(WR_RUNS); do \
	  set -- $$(echo $$r | tr ':' ' '); \
	  $(PY) dv/unit/wr/wr_ref.py --out $(WR_BUILD)/case$$1 --seed $$1 > /dev/null || { fail=$$((fail+1)); continue; }; \
	  extra=$$(echo "$$5" | tr ',' '\n' | grep -v -e '^-$$' | sed 's/^/+/' | tr '\n' ' '); \
	  args="+case=$(WR_BUILD)/case$$1 +seed=$$1 +lat_min=$$2 +lat_max=$$3 +stall=$$4 $$extra"; \
	  $(call quick_run,run $$r,$(WR_BUILD)/sim$$1.log,wr: [0-9]+ passed$(comma) 0 failed,$(call sim_run_rand,-Irtl/include $(WR_SOURCES) $$args,tb_wr,$$1,bw_wr)); \
	done; $(call quick_end,test-wr-quick)
