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
include dv/mutants/quick.mk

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
# Verilator takes about 7 CPU minutes and 8 GB for each build at full size, most of it in the
# 1,024 processing elements and the 32 Gaussian pipelines. Slang takes about a second.
lint: lint-default lint-minimal
lint-%:
	@TIMEFORMAT="lint-$*: Verilator took %0R s, CPU %0U s user and %0S s system"; \
	  time verilator --lint-only -Wall -Irtl/include rtl/lint.vlt -f rtl/bw_$*.f --top-module bw_top
	slang -q --std 1364-2005 -f rtl/bw_$*.f --top bw_top
	@echo "lint-$*: 2 passed, 0 failed"

# ELAB: synthesis read of each build, no latch, loop, undriven or multiply driven net
elab: elab-default elab-minimal
elab-%:
	$(call elab_run,rtl/bw_$*.f,bw_top)
	@echo "elab-$*: 1 passed, 0 failed"

# MUTANTS: deliberate one-line faults, each run against the test that must catch it. A survivor
# listed in dv/mutants/proofs.txt counts as resolved once its eqy job has proved it equivalent.
MUTANT_PROVED := $(BUILD)/eqy/proved.txt
EQY_JOBS ?= 2
MUTANT_PROOF_DEPS := dv/mutants/proofs.txt dv/mutants/mutants.tsv dv/mutants/eqy_jobs.py \
  $(wildcard dv/mutants/eqy/*.eqy rtl/*/*.v rtl/*/*.f rtl/include/*.vh)
.PHONY: mutants-proof mutants-ci mutants
mutants-proof: $(MUTANT_PROVED)
$(MUTANT_PROVED): $(MUTANT_PROOF_DEPS)
	@mkdir -p $(@D)
	python3 dv/mutants/eqy_jobs.py run --work $(@D) --jobs $(EQY_JOBS) --record $@.part && mv $@.part $@
# The copies run as many at once as the cores this process may use, and start from the unit
# folders of MUTANT_BASE (build/cov when the unit tests ran with coverage).
MUTANT_JOBS ?= $(shell nproc)
MUTANT_BASE ?= $(BUILD)
mutants-ci: venv $(MUTANT_PROVED)
	python3 dv/mutants/run.py --units dv/mutants/ci_units.txt --timeout 1800 --proved $(MUTANT_PROVED) \
	  --base $(MUTANT_BASE) --jobs $(MUTANT_JOBS)
mutants: venv $(MUTANT_PROVED)
	python3 dv/mutants/run.py --all --proved $(MUTANT_PROVED) --base $(BUILD)

# CONTINUOUS INTEGRATION
# One make call runs every check of CI, the longest first, so that the cores stay busy to its end.
# The two lints and the top-level coverage build are the whole-design Verilator runs of several
# gigabytes each, so they run one after the other in one job while the other jobs take the
# remaining cores. The unit tests run once, with coverage, as the unit tests of CI and as the start
# of the mutant copies. Each part prints its wall and CPU time.
CI_TIMED := $(COV_OTHER_TESTS) formal mutants-proof elab
CI_CASE_META = $(call top_case_meta,$(TOP_SHORT_CASES) $(TOP_SHADOW_CASE) $(TOP_RESET_CASE) $(TOP_RECORD_CASE) \
  $(COV_TOP_CASES) $(COV_TOP_SLOW_CASES) dma_roundtrip)
.PHONY: ci-cases ci-checks ci-heavy ci-mutants $(addprefix ci-time-,$(CI_TIMED))
# The cases and the simulator launchers come first, in a make call of their own. Inside ci-checks
# make puts a target whose prerequisites are still being made behind every later one, so the
# top-level cases would start last.
ci-cases: $(PY) $(CI_CASE_META) $(TOP_DEFAULT) $(TOP_MINIMAL)
ci-checks: ci-heavy ci-time-test-top-cases $(addprefix coverage-run-,ggu mx smp common tile) \
  $(addprefix ci-time-,$(filter-out test-top-cases,$(CI_TIMED))) coverage-units ci-mutants
# One recipe, so that no order-only prerequisite holds the coverage build back, and a failed lint
# does not stop it.
ci-heavy: ci-cases
	@status=0; $(MAKE) --no-print-directory lint-default || status=1; \
	  $(MAKE) --no-print-directory lint-minimal || status=1; \
	  $(MAKE) --no-print-directory coverage-run-top || status=1; exit $$status
$(addprefix ci-time-,$(CI_TIMED)): ci-time-%: ci-cases
	@TIMEFORMAT="ci: $* took %0R s, CPU %0U s user and %0S s system"; time $(MAKE) --no-print-directory $*

# The mutant copies start from the unit folders of the unit tests with coverage.
ci-mutants: coverage-units ci-time-mutants-proof | $(PY)
	@TIMEFORMAT="ci: mutants-ci took %0R s, CPU %0U s user and %0S s system"; \
	  time $(MAKE) --no-print-directory mutants-ci MUTANT_BASE=$(COV_BUILD) MUTANT_JOBS=$(MUTANT_JOBS)

# SYNTHESIS AND LAYOUT (outside CI)
.PHONY: synth pnr
# Bottom-up at full size: every unit once at the parameters of bw_top, then the top with the units as
# black boxes. The longest units come first, so that -j2 keeps both jobs busy.
SYN_PARTS := ggu mx vec tile smp spm dma wr dcache cmd reg
SYN_PARAMS_reg := MX_DIM=32 GGU_PIPES=32
SYN_PARAMS_mx := DIM=32
SYN_PARAMS_ggu := PIPES=32
SYN_KEEP_mx := bw_mx_pe
SYN_KEEP_ggu := bw_ggu_pipe
SYN_PARAMS_spm := LANES=$(shell sed -n 's/^localparam BW_SPM_LANES = \([0-9]*\);.*/\1/p' rtl/include/bw_defs.vh)
SYN_UNIT_DIRS_tile := ggu
SYN_EXTRA_ggu := endpoints=2000

# A part that has finished leaves a stamp, so that a run stopped by a lack of memory goes on with
# the parts that are missing or whose sources have changed since.
SYN_TOP := $(BUILD)/syn/top
SYN_FLOW := syn/bw_top.sdc tools/synth.tcl tools/tools.mk rtl/bw_default.f $(wildcard rtl/include/*.vh rtl/common/*.v)
.PHONY: synth-glue
synth: $(foreach part,$(SYN_PARTS) glue,$(SYN_TOP)/$(part)/done)
	$(call synth_sum,$(SYN_TOP),$(SYN_PARTS) glue)
synth-part-%:
	$(call synth_part,bw_$*,$(SYN_PARAMS_$*),$(SYN_TOP)/$*,syn/bw_top.sdc,$(SYN_KEEP_$*),$(SYN_EXTRA_$*))
synth-glue:
	$(call synth_glue,MX_DIM=32 GGU_PIPES=32,$(SYN_TOP)/glue,syn/bw_top.sdc,$(addprefix bw_,$(SYN_PARTS)))
.SECONDEXPANSION:
$(SYN_TOP)/%/done: $(SYN_FLOW) $$(wildcard $$(foreach dir,$$* $$(SYN_UNIT_DIRS_$$*),rtl/$$(dir)/*.v rtl/$$(dir)/*.f))
	rm -rf $(@D)
	$(MAKE) --no-print-directory synth-part-$*
	touch $@
$(SYN_TOP)/glue/done: $(SYN_FLOW) rtl/top/bw_top.v
	rm -rf $(@D)
	$(MAKE) --no-print-directory synth-glue
	touch $@

# LAYOUT: unit by unit at MX_DIM=8 and GGU_PIPES=8, each unit a layout of its own from one config and
# SDC. A unit whose flat layout is past what the router finishes within the memory of a layout job is
# laid out hierarchically: its repeated element is laid out once, and the unit around it is
# synthesized with the element as a black box and laid out with the element's abstract placed as a
# macro wherever the RTL instantiates it.
PNR := $(BUILD)/pnr

# UNITS
# PNR_TOP_<unit> is the module (bw_<unit> by default), PNR_PARAMS_<unit> its parameters and
# PNR_MACROS_<unit> the elements that the unit places as macros. Keep one line per setting here.
PNR_UNITS := reg cmd wr dma dcache spm mx_pe ggu_pipe vec_lanes_fma tile_lane smp_dot smp_channels mx ggu tile smp
PNR_TOP_mx_pe := bw_mx_pe
PNR_TOP_ggu_pipe := bw_ggu_pipe
PNR_TOP_vec_lanes_fma := bw_vec_lanes_fma
PNR_TOP_tile_lane := bw_tile_lane
PNR_TOP_smp_dot := bw_smp_dot
PNR_TOP_smp_channels := bw_smp_channels
PNR_PARAMS_reg := MX_DIM=8 GGU_PIPES=8
PNR_PARAMS_spm := $(SYN_PARAMS_spm)
PNR_PARAMS_mx := DIM=8
PNR_MACROS_mx := mx_pe
PNR_PARAMS_ggu := PIPES=8
PNR_MACROS_ggu := ggu_pipe
# The pipeline keeps its large stages as modules, each built in its place, so that its proof goes module
# by module. The flat proof of the pipeline got no answer in three runs.
PNR_KEEP_ggu_pipe := bw_ggu_quat bw_ggu_norm bw_fp32_exp bw_fp32_add bw_fp32_recip bw_ggu_position \
	bw_ggu_local bw_ggu_rot bw_ggu_cov bw_ggu_wigner_lane bw_ggu_shrot
pnr-ggu_pipe: SYN_KEEP_STYLE = in_place
PNR_MACROS_tile := tile_lane
PNR_MACROS_smp := smp_channels smp_dot
PNR_UNITS += vec_lanes_add vec_lanes_mul vec_lanes_exp vec_lanes_recip vec
PNR_TOP_vec_lanes_add := bw_vec_lanes_add
PNR_TOP_vec_lanes_mul := bw_vec_lanes_mul
PNR_TOP_vec_lanes_exp := bw_vec_lanes_exp
PNR_TOP_vec_lanes_recip := bw_vec_lanes_recip
PNR_MACROS_vec := vec_lanes_fma vec_lanes_add vec_lanes_mul vec_lanes_exp vec_lanes_recip
# High effort for the two elements whose worst paths started at a port: the probe lane's read-out
# select runs from input to output, and the multiply-add lanes aligned the addend straight from c,
# before their operands were registered. At medium effort their routed setup at WC was -67 and -19 ps.
pnr-tile_lane pnr-vec_lanes_fma: SYN_EFFORT = high

# ELEMENTS AND PARENTS
# Elements are laid out first, with the other units, then the parents. A parent reads the abstract of
# each element from $(PNR)/<element>/abstract, which the element's layout writes at its end. An
# element is not a parent itself.
pnr_top = $(or $(PNR_TOP_$(1)),bw_$(1))
PNR_ELEMENTS := $(sort $(foreach unit,$(PNR_UNITS),$(PNR_MACROS_$(unit))))
PNR_PARENTS := $(foreach unit,$(PNR_UNITS),$(if $(PNR_MACROS_$(unit)),$(unit)))
PNR_PLAIN := $(filter-out $(PNR_ELEMENTS) $(PNR_PARENTS),$(PNR_UNITS))
pnr_abstract_dirs = $(foreach element,$(PNR_MACROS_$(1)),$(PNR)/$(element)/abstract)
pnr_variables = $(if $(filter $(1),$(PNR_ELEMENTS)),LAYOUT_ELEMENT=1)

# PNR_JOBS layouts run at once within each of the two rounds, so that independent units can share
# the machine. A flat layout of about 450,000 cells takes about 6 GB.
PNR_JOBS ?= 1

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-abstract-,$(PNR_ELEMENTS))
pnr:
	@status=0; \
	  $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_ELEMENTS) $(PNR_PLAIN)) || status=1; \
	  $(MAKE) --no-print-directory -k -j$(PNR_JOBS) PNR_ELEMENTS_RUN=no $(addprefix pnr-,$(PNR_PARENTS)) || status=1; \
	  $(MAKE) --no-print-directory pnr-report || status=1; \
	  exit $$status
$(addprefix pnr-,$(PNR_PLAIN)): pnr-%:
	$(call pnr_run,rtl/bw_default.f,$(call pnr_top,$*),$(PNR_PARAMS_$*),$(PNR)/$*,syn/bw_top.sdc,syn/config.mk)
# An element writes its abstract whenever its flow has finished, also where its proof or a check of
# its row fails, so that the parent can still be laid out; the element's own row reports the miss.
pnr_final_db = $(PNR)/$(1)/flow/results/asap7/$(call pnr_top,$(1))/base/6_final.odb
$(addprefix pnr-,$(PNR_ELEMENTS)): pnr-%:
	rm -rf $(PNR)/$*/abstract
	@status=0; \
	  $(call pnr_run,rtl/bw_default.f,$(call pnr_top,$*),$(PNR_PARAMS_$*),$(PNR)/$*,syn/bw_top.sdc,syn/config.mk,$(PNR_KEEP_$*),,$(call pnr_variables,$*)) \
	  || status=1; \
	  if test $(call pnr_final_db,$*) -nt $(PNR)/$*/synth/$(call pnr_top,$*).v; then \
	    $(MAKE) --no-print-directory pnr-abstract-$* || status=1; \
	  else echo "pnr-$*: no final layout, so no abstract"; status=1; fi; \
	  exit $$status
$(addprefix pnr-abstract-,$(PNR_ELEMENTS)): pnr-abstract-%:
	$(call pnr_abstract,$(call pnr_top,$*),$(PNR)/$*,syn/config.mk,syn/pnr_abstract.tcl,$(call pnr_variables,$*))
	touch $(PNR)/$*/abstract/done
$(addprefix pnr-,$(PNR_PARENTS)): pnr-%: $$(addsuffix /done,$$(call pnr_abstract_dirs,$$*))
	$(call pnr_run,rtl/bw_default.f,$(call pnr_top,$*),$(PNR_PARAMS_$*),$(PNR)/$*,syn/bw_top.sdc,syn/config.mk,,$(call pnr_abstract_dirs,$*))
# A missing abstract is made by the element's layout, which writes it even where the element's own
# row fails. Inside make pnr the elements have had their turn, so a missing abstract fails the parent.
$(PNR)/%/abstract/done:
	$(if $(PNR_ELEMENTS_RUN),@echo "no abstract of $*: make pnr-$* did not finish its layout"; exit 1,$(MAKE) --no-print-directory pnr-$* || true)
	@test -f $@ || { echo "no abstract of $*: make pnr-$* did not finish its layout"; exit 1; }
pnr-equiv-%:
	$(call pnr_equiv,rtl/bw_default.f,$(call pnr_top,$*),$(PNR_PARAMS_$*),$(PNR)/$*,$(foreach element,$(PNR_MACROS_$*),$(call pnr_top,$(element))),$(PNR_KEEP_$*))

# GATE LEVEL: the synthesized netlist of each laid-out unit leaves reset with every control output
# known. GATE_NETLIST takes another netlist of the unit, such as the routed one.
GATE_UNITS := reg cmd wr dma spm
GATE_MACRO_MODELS := $(wildcard rtl/common/macros_sim/*.v)
.PHONY: gate-reset $(addprefix gate-reset-,$(GATE_UNITS))
gate-reset: $(addprefix gate-reset-,$(GATE_UNITS))
$(addprefix gate-reset-,$(GATE_UNITS)): gate-reset-%:
	@netlist=$(or $(GATE_NETLIST),$(PNR)/$*/synth/bw_$*.v); \
	  test -f $$netlist || { echo "no netlist $$netlist, run make pnr-$*"; exit 1; }; \
	  $(call gate_sim,-Irtl/include $(GATE_MACRO_MODELS) $$netlist dv/gate/tb_gate_reset_$*.sv,tb_gate_reset_$*) > $(PNR)/$*/gate_reset.log 2>&1; \
	  status=$$?; tail -3 $(PNR)/$*/gate_reset.log; test $$status -eq 0 && grep -q "gate reset $*: 1 passed, 0 failed" $(PNR)/$*/gate_reset.log

# STITCHED GATE LEVEL
# The layout build as netlists under the synthesized glue of bw_top: each unit routed where its
# layout exists, else its synthesized netlist from the layout run, else one synthesized here at the
# layout size. The glue is renamed bw_top_glue, and its black boxes lose their parameters, because
# each unit netlist is built at one size already.
GATE := $(BUILD)/gate
GATE_PARTS := $(SYN_PARTS)
GATE_SIZE := MX_DIM=8 GGU_PIPES=8
GATE_PARAMS_reg := $(GATE_SIZE)
GATE_PARAMS_mx := DIM=8
GATE_PARAMS_ggu := PIPES=8
GATE_PARAMS_spm := $(SYN_PARAMS_spm)
GATE_CASES ?= fence_only
GATE_RUNS ?= 60:1
gate_netlist = $(firstword $(wildcard $(PNR)/$(1)/flow/results/asap7/bw_$(1)/base/6_final.v \
  $(PNR)/$(1)/synth/bw_$(1).v) $(GATE)/syn/$(1)/bw_$(1).v)
GATE_OWN := $(foreach part,$(GATE_PARTS),$(if $(filter $(GATE)/syn/%,$(call gate_netlist,$(part))),$(part)))
# A parent's netlist from its layout run leaves its elements as black boxes, so their own netlists
# go in beside it.
gate_element_netlist = $(firstword $(wildcard $(PNR)/$(1)/flow/results/asap7/$(call pnr_top,$(1))/base/6_final.v \
  $(PNR)/$(1)/synth/$(call pnr_top,$(1)).v))
gate_element_netlists = $(if $(filter $(PNR)/%,$(call gate_netlist,$(1))),$(foreach element,$(PNR_MACROS_$(1)),\
  $(call gate_element_netlist,$(element))))
GATE_NETLISTS := $(foreach part,$(GATE_PARTS),$(call gate_netlist,$(part)) $(call gate_element_netlists,$(part)))
GATE_SOURCES := -Irtl/include -Idv/tb $(GATE_MACRO_MODELS) $(GATE_NETLISTS) $(GATE)/glue.v dv/gate/bw_top_gates.sv

# LEAN CELL MODELS
# The stitched netlist runs on models written from the Liberty files of synthesis, one assignment or
# always block a cell, because the kit's models also carry the gates of their timing checks. make
# gate-cells compares every model with the kit's own. GATE_MODELS=kit runs the kit's models instead.
GATE_MODELS ?= lean
GATE_LEAN := $(GATE)/cells.v
GATE_CELL_LIBS := $(filter-out %fakeram7_256x256.lib,$(SYN_LIBS))
.PHONY: gate-cells
$(GATE_LEAN): dv/gate/cell_models.py
	@mkdir -p $(@D)
	python3 dv/gate/cell_models.py $@ $(GATE_CELL_LIBS)
gate-cells:
	@mkdir -p $(GATE)/cells_check
	python3 dv/gate/cell_models.py $(GATE)/cells_check/cells.v $(GATE_CELL_LIBS) --suffix _lean \
	  --check $(GATE)/cells_check/tb_cell_models.sv
	@$(call gate_sim,$(GATE)/cells_check/cells.v $(GATE)/cells_check/tb_cell_models.sv,tb_cell_models) \
	  > $(GATE)/cells_check/check.log 2>&1; status=$$?; tail -2 $(GATE)/cells_check/check.log; \
	  test $$status -eq 0 && grep -q "1 passed, 0 failed" $(GATE)/cells_check/check.log
ifeq ($(GATE_MODELS),lean)
gate-reset-top $(GATE)/bw_tb: GATE_CELLS = $(GATE_LEAN)
gate-reset-top $(GATE)/bw_tb: $(GATE_LEAN)
endif

.PHONY: gate-top gate-reset-top gate-glue $(addprefix gate-synth-,$(GATE_PARTS))
# Low effort, because these netlists serve simulation only and the whole set must fit beside other
# work. Timing figures come from the unit and layout runs.
$(addprefix gate-synth-,$(GATE_PARTS)): SYN_EFFORT = low
$(addprefix gate-synth-,$(GATE_PARTS)): gate-synth-%:
	$(call synth_part,bw_$*,$(GATE_PARAMS_$*),$(GATE)/syn/$*,syn/bw_top.sdc,$(SYN_KEEP_$*),$(SYN_EXTRA_$*))
gate-glue:
	$(call synth_glue,$(GATE_SIZE),$(GATE)/syn/glue,syn/bw_top.sdc,$(addprefix bw_,$(GATE_PARTS)))
$(GATE)/syn/%/done: $(SYN_FLOW) $$(wildcard $$(foreach dir,$$* $$(SYN_UNIT_DIRS_$$*),rtl/$$(dir)/*.v rtl/$$(dir)/*.f))
	rm -rf $(@D)
	$(MAKE) --no-print-directory gate-synth-$*
	touch $@
$(GATE)/syn/glue/done: $(SYN_FLOW) rtl/top/bw_top.v
	rm -rf $(@D)
	$(MAKE) --no-print-directory gate-glue
	touch $@
$(GATE)/glue.v: $(GATE)/syn/glue/done
	sed -E -e 's/^module bw_top\(/module bw_top_glue(/' -e 's/^  (bw_[a-z]+) #\(.*\) (u_[a-z]+) \($$/  \1 \2 (/' \
	  $(GATE)/syn/glue/bw_top.v > $@
	@test `grep -c '^module bw_top_glue(' $@` -eq 1 && ! grep -q '^  bw_[a-z]* #(' $@

# Which netlist stands for each unit is listed in netlists.txt beside the logs.
$(GATE)/bw_tb: $(foreach part,$(GATE_OWN),$(GATE)/syn/$(part)/done) $(GATE)/glue.v dv/gate/bw_top_gates.sv $(TOP_TB)
	@printf '%s\n' $(GATE_NETLISTS) > $(GATE)/netlists.txt
	@$(call gate_launcher,$(GATE_SOURCES) -GMX_DIM=8 -GGGU_PIPES=8 $(TOP_TB),bw_tb,$@)

gate-top: $(GATE)/bw_tb $(foreach case,$(GATE_CASES),$(BUILD)/cases/$(case)/meta.txt)
	@RUN_TIMEOUT=$(or $(GATE_TIMEOUT),36000) $(TOP_CASE_RUN) gate-top $(GATE)/bw_tb $(GATE)/bw_tb $(BUILD)/cases \
	  $(GATE)/cases "$(GATE_RUNS)" $(GATE_CASES)

gate-reset: gate-reset-top
gate-reset-top: $(foreach part,$(GATE_OWN),$(GATE)/syn/$(part)/done) $(GATE)/glue.v
	@printf '%s\n' $(GATE_NETLISTS) > $(GATE)/netlists.txt
	@$(call gate_sim,$(GATE_SOURCES) dv/gate/tb_gate_reset_top.sv,tb_gate_reset_top) > $(GATE)/gate_reset.log 2>&1; \
	  status=$$?; tail -3 $(GATE)/gate_reset.log; test $$status -eq 0 && grep -q "gate reset top: 1 passed, 0 failed" $(GATE)/gate_reset.log

# One table of the layouts; a missing report, an unparsed line or an undecided proof fails it.
pnr-report:
	python3 syn/pnr_table.py $(PNR) $(foreach unit,$(PNR_UNITS),$(unit)=$(or $(PNR_TOP_$(unit)),bw_$(unit))) | tee $(PNR)/table.rst; test $${PIPESTATUS[0]} -eq 0

# High effort for the sampler, whose FP16 multiply-adds with an addend keep their shift, window select
# and rounding increment in one stage. At medium effort that stage missed by 14 ps at one endpoint.
synth-smp synth-part-smp: SYN_EFFORT = high
synth-%:
	$(call synth_unit,$*,$(BUILD)/syn/$*,syn/bw_top.sdc)
