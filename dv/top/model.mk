MODEL_DIR := dv/model
MODEL_PY := PYTHONPATH=$(MODEL_DIR) $(PY)
MODEL_SRC := $(wildcard $(MODEL_DIR)/bwmodel/*.py)
CASE_JSON := $(wildcard dv/tests/cases/*.json)
CASE_NAMES := $(basename $(notdir $(CASE_JSON)))
CASE_DIRS := $(addprefix $(BUILD)/cases/,$(CASE_NAMES))

TOP_TESTS += test-model

.PHONY: cases test-model accuracy

cases: $(addsuffix /meta.txt,$(CASE_DIRS))

$(BUILD)/cases/%/meta.txt: dv/tests/cases/%.json $(MODEL_SRC) | $(PY)
	$(MODEL_PY) -m bwmodel.mkcase $< $(@D)

test-model: | $(PY)
	$(MODEL_PY) $(MODEL_DIR)/tests/run.py

accuracy: cases
	$(MODEL_PY) -m bwmodel.accuracy $(CASE_DIRS)
