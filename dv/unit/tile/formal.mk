FORMAL_TESTS += formal-tile

# Each entry is <sby file>:<task>. A proof that times out or ends undecided counts as failed.
# The T = 8 order proof needs about 114 cycles of depth and over 20 minutes, so it
# runs on its own target (formal-tile-t8) outside the regression.
TILE_PROOFS := tile_queue_stall:prove tile_queue_order:t4
# Each entry is <mutant>:<miter>. The miter proves the module equal to a copy
# with the mutant applied, which is written into the build folder.
TILE_MUTANT_PROOFS := M32:tile_queue_m32
TILE_FORMAL := $(abspath $(BUILD))/formal/tile
FORMAL_TIMEOUT ?= 600

.PHONY: formal-tile
formal-tile:
	@mkdir -p $(TILE_FORMAL)
	@pass=0; fail=0; \
	for proof in $(TILE_PROOFS); do \
	  name=$${proof%%:*}; task=$${proof##*:}; log=$(TILE_FORMAL)/$$name-$$task.log; \
	  if (cd dv/unit/tile/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(TILE_FORMAL)/$$name-$$task $$name.sby $$task) \
	    > $$log 2>&1 && grep -q "DONE (PASS" $$log; \
	  then pass=$$((pass+1)); echo "$$name $$task: $$(grep -m1 -o 'DONE (.*' $$log)"; \
	  else fail=$$((fail+1)); echo "$$name $$task failed, see $$log"; grep -m4 -E "failed assertion|DONE|ERROR" $$log; fi; \
	done; \
	for proof in $(TILE_MUTANT_PROOFS); do \
	  mutant=$${proof%%:*}; name=$${proof##*:}; src=$(TILE_FORMAL)/$$name-src; log=$(TILE_FORMAL)/$$name.log; \
	  mkdir -p $$src && cp dv/unit/tile/formal/$$name.sv dv/unit/tile/formal/$$name.sby rtl/tile/bw_tile_queue.v $$src/; \
	  if python3 dv/unit/tile/formal/mutant_copy.py $$mutant $$src/bw_tile_queue_mut.v > $$log 2>&1 && \
	    (cd $$src && timeout $(FORMAL_TIMEOUT) sby -f -d $(TILE_FORMAL)/$$name $$name.sby) >> $$log 2>&1 && \
	    grep -q "DONE (PASS" $$log; \
	  then pass=$$((pass+1)); echo "$$name ($$mutant): $$(grep -m1 -o 'DONE (.*' $$log)"; \
	  else fail=$$((fail+1)); echo "$$name ($$mutant) failed, see $$log"; grep -m4 -E "failed assertion|DONE|ERROR|line gone" $$log; fi; \
	done; \
	echo "formal-tile: $$pass passed, $$fail failed"; test $$fail -eq 0

.PHONY: formal-tile-t8
formal-tile-t8:
	$(MAKE) formal-tile TILE_PROOFS=tile_queue_order:t8 TILE_MUTANT_PROOFS= FORMAL_TIMEOUT=3600
