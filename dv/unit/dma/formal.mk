FORMAL_TESTS += formal-dma

# Each entry is <sby file>:<task>. A proof that times out or ends undecided counts as failed.
DMA_PROOFS := dma_rob_order:c2
DMA_FORMAL := $(abspath $(BUILD))/formal/dma
FORMAL_TIMEOUT ?= 600

.PHONY: formal-dma
formal-dma:
	@mkdir -p $(DMA_FORMAL)
	@pass=0; fail=0; \
	for proof in $(DMA_PROOFS); do \
	  name=$${proof%%:*}; task=$${proof##*:}; log=$(DMA_FORMAL)/$$name-$$task.log; \
	  if (cd dv/unit/dma/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(DMA_FORMAL)/$$name-$$task $$name.sby $$task) \
	    > $$log 2>&1 && grep -q "DONE (PASS" $$log; \
	  then pass=$$((pass+1)); echo "$$name $$task: $$(grep -m1 -o 'DONE (.*' $$log)"; \
	  else fail=$$((fail+1)); echo "$$name $$task failed, see $$log"; grep -m4 -E "failed assertion|DONE|ERROR" $$log; fi; \
	done; \
	echo "formal-dma: $$pass passed, $$fail failed"; test $$fail -eq 0
