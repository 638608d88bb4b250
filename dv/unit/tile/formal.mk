FORMAL_TESTS += formal-tile

# Each entry is <sby file>:<task>. A proof that times out or ends undecided counts as failed.
# The T = 8 order proof needs about 112 cycles of depth and over 20 minutes, so it
# runs on its own target (formal-tile-t8) outside the regression.
TILE_PROOFS := tile_queue_stall:prove tile_queue_order:t4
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
	echo "formal-tile: $$pass passed, $$fail failed"; test $$fail -eq 0

.PHONY: formal-tile-t8
formal-tile-t8:
	$(MAKE) formal-tile TILE_PROOFS=tile_queue_order:t8 FORMAL_TIMEOUT=3600
