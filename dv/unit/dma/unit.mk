UNIT_TESTS += test-dma

DMA_SOURCES := rtl/common/bw_fifo.v rtl/common/bw_ram_1r1w.v $(shell cat rtl/dma/dma.f) \
	$(wildcard dv/sva/bw_dma_chk.sv) dv/unit/dma/dma_axi_mem.sv dv/unit/dma/tb_dma.sv
DMA_BUILD := $(BUILD)/dma
# case seed : latency min : latency max : AXI stall percent : scratchpad stall percent
DMA_RUNS := 1:60:400:20:20 2:60:60:0:0 3:400:400:40:10 4:60:400:30:50 5:100:300:10:30 6:60:400:60:60

.PHONY: test-dma
test-dma: $(PY)
	@mkdir -p $(DMA_BUILD)
	verilator $(VL_FLAGS) -j 8 -Wno-lint -Wno-style --top-module tb_dma -Mdir $(DMA_BUILD)/obj $(DMA_SOURCES) -o tb_dma > $(DMA_BUILD)/build.log 2>&1 || (cat $(DMA_BUILD)/build.log; exit 1)
	@pass=0; fail=0; for r in $(DMA_RUNS); do \
	  set -- $$(echo $$r | tr ':' ' '); \
	  $(PY) dv/unit/dma/dma_ref.py --out $(DMA_BUILD)/case$$1 --seed $$1 --ops 60 > /dev/null || { fail=$$((fail+1)); continue; }; \
	  if $(DMA_BUILD)/obj/tb_dma $(VL_RUN_FLAGS) +case=$(DMA_BUILD)/case$$1 +seed=$$1 +lat_min=$$2 +lat_max=$$3 +stall=$$4 +spm_stall=$$5 > $(DMA_BUILD)/run$$1.log 2>&1 \
	     && grep -q "dma: [0-9]* passed, 0 failed" $(DMA_BUILD)/run$$1.log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "run $$r failed, see $(DMA_BUILD)/run$$1.log"; grep -m8 -E "Error|error|differ|expected" $(DMA_BUILD)/run$$1.log; fi; \
	done; echo "dma: $$pass passed, $$fail failed"; test $$fail -eq 0
