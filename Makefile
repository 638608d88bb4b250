SHELL := /bin/bash
BUILD ?= build
PY := $(BUILD)/venv/bin/python
VL_FLAGS := --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -Irtl/include
VL_RUN_FLAGS := +verilator+rand+reset+2

include tools/tools.mk

UNIT_TESTS :=
TOP_TESTS :=
include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/top/*.mk)

.PHONY: all venv test lint elab
all: lint test elab

venv: $(PY)
$(PY): dv/requirements.txt
	python3 -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install -q -r dv/requirements.txt
	touch $(PY)

test: $(UNIT_TESTS) $(TOP_TESTS)
