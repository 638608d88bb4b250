SHELL := /bin/bash
BUILD ?= build
PY := $(BUILD)/venv/bin/python
VL_FLAGS := --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -Irtl/include
VL_RUN_FLAGS := +verilator+rand+reset+2

include tools/tools.mk

UNIT_TESTS :=
TOP_TESTS :=
FORMAL_TESTS := formal-cmd formal-spm formal-dcache
include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/top/*.mk)
include $(wildcard dv/unit/*/formal.mk)
include dv/cov/cov.mk

.PHONY: all venv test lint elab formal
all: lint test elab

venv: $(PY)
$(PY): dv/requirements.txt
	python3 -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install -q -r dv/requirements.txt
	touch $(PY)

test: $(UNIT_TESTS) $(TOP_TESTS)

# FORMAL: bounded and unbounded proofs at small sizes
formal: $(FORMAL_TESTS)

# LINT: Verilator and slang on each shipped build
lint: lint-default lint-minimal
lint-%:
	verilator --lint-only -Wall -Irtl/include rtl/lint.vlt -f rtl/bw_$*.f --top-module bw_top
	slang -q --std 1364-2005 -f rtl/bw_$*.f --top bw_top
	@echo "lint-$*: 2 passed, 0 failed"

# ELAB: synthesis read of each build, no latch, loop, undriven or multiply driven net
elab: elab-default elab-minimal
elab-%:
	$(call elab_run,rtl/bw_$*.f,bw_top)
	@echo "elab-$*: 1 passed, 0 failed"

# MUTANTS: deliberate one-line faults, each run against the test that must catch it
mutants-ci: venv
	python3 dv/mutants/run.py --units dv/mutants/ci_units.txt --timeout 1800
mutants: venv
	python3 dv/mutants/run.py --all

# SYNTHESIS AND LAYOUT (outside CI)
.PHONY: synth pnr
synth:
	$(call synth_top,rtl/bw_default.f,MX_DIM=32 GGU_PIPES=32,$(BUILD)/syn,syn/bw_top.sdc)
pnr:
	$(call pnr_run,rtl/bw_default.f,bw_top,MX_DIM=8 GGU_PIPES=8,$(BUILD)/pnr,syn/bw_top.sdc,syn/config.mk)
synth-%:
	$(call synth_unit,$*,$(BUILD)/syn/$*,syn/bw_top.sdc)
