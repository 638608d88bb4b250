UNIT_TESTS += test-dma

DMA_SOURCES := rtl/common/bw_fifo.v rtl/common/bw_ram_1r1w.v $(shell cat rtl/dma/dma.f) \
	dv/sva/bw_dma_chk.sv dv/sva/bw_dma_formal_chk.sv dv/unit/dma/dma_axi_mem.sv dv/unit/dma/tb_dma.sv
DMA_BUILD := $(BUILD)/dma
# seed : latency min : latency max : AXI stall % : scratchpad stall % : options
# Options: perf (one long load and store), hol (one long load, then short loads on another
# stream, which must all retire before it), min_rd_rate and min_wr_rate in hundredths
# of a beat per cycle, reorder (% of read responses picked out of order, default 100),
# interleave (every read beat from a due burst picked afresh), abort_at and reset_at (cycle
# of an abort or reset in mid-traffic), known (a failure is counted as a known issue).
# After an abort the run goes on with the remaining operations and drops only the aborted
# ones from the comparison. Each run goes through Verilator and through the team simulator
# from a random start state.
DMA_RUNS := 1:60:400:20:20:- 2:60:60:0:0:- 3:400:400:40:10:- 4:60:400:30:50:- \
	5:100:300:10:30:- 6:60:400:60:60:- 11:60:400:20:20:reorder=0 \
	7:400:400:0:0:perf,reorder=10,min_rd_rate=95 8:60:60:0:0:perf,min_rd_rate=95,min_wr_rate=95 \
	15:60:60:0:0:perf,interleave,min_rd_rate=95 16:60:400:0:0:perf,interleave,min_rd_rate=95 \
	17:400:400:0:0:perf,min_rd_rate=95 18:400:400:0:0:perf,interleave,min_rd_rate=95,known \
	21:60:60:0:0:hol,interleave 22:400:400:0:0:hol,interleave 23:60:400:30:30:hol \
	9:60:400:20:20:abort_at=3000 12:60:400:50:50:abort_at=900 14:60:400:20:20:abort_at=1500 \
	10:60:400:20:20:reset_at=2500 13:60:400:20:20:reset_at=700

.PHONY: test-dma
test-dma: $(PY)
	@mkdir -p $(DMA_BUILD)
	verilator $(VL_FLAGS) -j 2 -Wno-lint -Wno-style --top-module tb_dma -Mdir $(DMA_BUILD)/obj $(DMA_SOURCES) -o tb_dma > $(DMA_BUILD)/build.log 2>&1 || (cat $(DMA_BUILD)/build.log; exit 1)
	@pass=0; fail=0; known=0; for r in $(DMA_RUNS); do \
	  set -- $$(echo $$r | tr ':' ' '); \
	  gen=""; case "$$6" in *perf*) gen="--perf";; *hol*) gen="--hol";; esac; \
	  extra=$$(echo "$$6" | tr ',' '\n' | grep -v -e '^perf$$' -e '^known$$' -e '^-$$' | sed 's/^/+/' | tr '\n' ' '); \
	  runs_before=$$fail; \
	  $(PY) dv/unit/dma/dma_ref.py --out $(DMA_BUILD)/case$$1 --seed $$1 --ops 60 $$gen > /dev/null || { fail=$$((fail+1)); continue; }; \
	  args="+case=$(DMA_BUILD)/case$$1 +seed=$$1 +lat_min=$$2 +lat_max=$$3 +stall=$$4 +spm_stall=$$5 $$extra"; \
	  if $(DMA_BUILD)/obj/tb_dma $(VL_RUN_FLAGS) $$args > $(DMA_BUILD)/run$$1.log 2>&1 \
	     && grep -q "dma: [0-9]* passed, 0 failed" $(DMA_BUILD)/run$$1.log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "run $$r failed, see $(DMA_BUILD)/run$$1.log"; grep -m8 -E "ERROR|Error|differ|expected" $(DMA_BUILD)/run$$1.log; fi; \
	  if $(call sim_run_rand,-Irtl/include $(DMA_SOURCES) $$args,tb_dma,$$1,bw_dma) > $(DMA_BUILD)/sim$$1.log 2>&1 \
	     && grep -q "dma: [0-9]* passed, 0 failed" $(DMA_BUILD)/sim$$1.log; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); echo "run $$r failed in the simulator, see $(DMA_BUILD)/sim$$1.log"; grep -m8 -E "ERROR|Error|differ|expected" $(DMA_BUILD)/sim$$1.log; fi; \
	  case "$$6" in *known*) if [ $$fail -gt $$runs_before ]; then \
	    known=$$((known+fail-runs_before)); fail=$$runs_before; echo "  run $$1: known issue"; \
	    else echo "  run $$1: listed as a known issue but passes"; fi;; esac; \
	  case "$$6" in *perf*|*hol*) grep -h "beats per cycle" $(DMA_BUILD)/run$$1.log | sed "s/^/  run $$1: /";; esac; \
	  grep -h -E "abort at|reset at|head of line" $(DMA_BUILD)/run$$1.log | sed "s/^/  run $$1: /"; \
	done; echo "dma: $$pass passed, $$fail failed, $$known known issues"; test $$fail -eq 0
