FORMAL_TESTS += formal-dcache-cam

# Each entry is <sby file>:<task>. A proof that times out or ends undecided counts as failed.
DCACHE_PROOFS := dcache_min:prove dcache_lag_count:prove dcache_lag_order:bmc
DCACHE_FORMAL := $(abspath $(BUILD))/formal/dcache
FORMAL_TIMEOUT ?= 600

.PHONY: formal-dcache-cam
formal-dcache-cam:
	@mkdir -p $(DCACHE_FORMAL)
	@pass=0; fail=0; \
	for proof in $(DCACHE_PROOFS); do \
	  name=$${proof%%:*}; task=$${proof##*:}; log=$(DCACHE_FORMAL)/$$name-$$task.log; \
	  if (cd dv/unit/dcache/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(DCACHE_FORMAL)/$$name-$$task $$name.sby $$task) \
	    > $$log 2>&1 && grep -q "DONE (PASS" $$log; \
	  then pass=$$((pass+1)); echo "$$name $$task: $$(grep -m1 -o 'DONE (.*' $$log)"; \
	  else fail=$$((fail+1)); echo "$$name $$task failed, see $$log"; grep -m4 -E "failed assertion|DONE|ERROR" $$log; fi; \
	done; \
	echo "formal-dcache-cam: $$pass passed, $$fail failed"; test $$fail -eq 0
