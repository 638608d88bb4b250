# Commands of the team's tools, included by the top-level Makefile.

SIM_BIN ?= poppy
SYN_BIN ?= gatesyn

# $(call sim_run,SOURCES,TOP,SEED): compile and run in the team simulator
sim_run = $(SIM_BIN) sim $(1) --top $(2) --seed $(3)

# $(call sim_run_rand,SOURCES,TOP,SEED,DUT): the same from a random two-state start in DUT
# The fast forms of the two-state part ran the top-level cases about three times faster, with
# the same cycle counts and memory dumps, and failed the same planted faults.
SIM_TWO_STATE := --two-state-fast
sim_run_rand = $(SIM_BIN) sim $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(SIM_TWO_STATE)

# $(call elab_run,FILELIST,TOP): design read with latch, loop and driver checks
elab_run = $(SYN_BIN) lint --top $(2) --rules chip --no-latches -f $(1)

# SYNTHESIS ON ASAP7
# Slow corner, RVT cells. The macro library goes last because the first file sets the time unit.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LEF_DIR ?= $(FLOW_HOME)/platforms/asap7/lef
SYN_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,\
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	fakeram7_256x256.lib)
SYN_LEFS := $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef \
	$(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
	$(ASAP7_LEF_DIR)/fakeram7_256x256.lef
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_THREADS ?= 8
SYN_EFFORT ?= medium
# Share of the 2,604 ps clock that synthesis aims at, 12 percent inside it, because its layout estimate
# left chained adders that then missed the clock in the report. Figures are still taken at 2,604 ps.
SYN_AIM ?= 0.88

# Every array over 4,096 bits must go through a RAM wrapper, so synthesis refuses a larger flop array.
SYN_MEM_MAX_BITS ?= 4096
SYN_KEEP ?=

# $(call synth_run,FILELIST,TOP,PARAMS,OUTDIR,SDC[,EXTRA]): netlist and reports in OUTDIR
# EXTRA takes further key=value words of tools/synth.tcl, such as stages=DIR.
synth_run = mkdir -p $(4) && $(SYN_BIN) tools/synth.tcl top=$(2) "flist=$(1)" out=$(4) sdc=$(5) \
	"params=$(3)" defines=BW_USE_MACROS "libs=$(SYN_LIBS)" "lefs=$(SYN_LEFS)" "dont_use=$(SYN_DONT_USE)" \
	"tie_low=TIELOx1_ASAP7_75t_R L" "tie_high=TIEHIx1_ASAP7_75t_R H" \
	threads=$(SYN_THREADS) effort=$(SYN_EFFORT) aim=$(SYN_AIM) mem_max_bits=$(SYN_MEM_MAX_BITS) "keep=$(SYN_KEEP)" $(6) 2>&1 | tee $(4)/synth.log; \
	test $${PIPESTATUS[0]} -eq 0

# $(call synth_top,FILELIST,PARAMS,OUTDIR,SDC[,EXTRA]): bw_top at low effort, with the repeated
# processing elements built once for all their places, to save time and memory at full size
SYN_TOP_KEEP := bw_mx_pe bw_ggu_pipe
synth_top = $(call synth_run,$(1),bw_top,$(2),$(3),$(4),"keep=$(SYN_TOP_KEEP)" effort=low $(5))

# $(call synth_part,MODULE,PARAMS,OUTDIR,SDC,KEEP[,EXTRA]): one unit of the default build at the
# parameters that bw_top gives it, with the repeated processing elements in KEEP built once
synth_part = $(call synth_run,rtl/bw_default.f,$(1),$(2),$(3),$(4),"keep=$(5)" $(6))

# $(call synth_glue,PARAMS,OUTDIR,SDC,MODULES): bw_top with the units in MODULES left as black boxes
synth_glue = $(call synth_run,rtl/bw_default.f,bw_top,$(1),$(2),$(3),"blackbox=$(4)")

# $(call synth_sum,ROOT,PARTS): one table of cells, area and slack from the reports under ROOT
synth_sum = python3 tools/synth_sum.py $(1) $(2) | tee $(1)/summary.rpt; test $${PIPESTATUS[0]} -eq 0

# $(call synth_unit,UNIT,OUTDIR,SDC): one unit at its default size, with the common library
synth_unit = $(call synth_run,rtl/common/common.f rtl/$(1)/$(1).f,bw_$(1),,$(2),$(3),include=rtl/include)

# PLACE AND ROUTE
# The router runs the stock OpenROAD-flow-scripts in place of openroad, from the netlist of synth_run.
PNR_BIN ?= $(shell command -v laypnr)
PNR_THREADS ?= 2
PNR_TARGET ?= finish

# $(call pnr_flow,TOP,OUTDIR,CONFIG,ABSTRACTS,VARIABLES): the stock flow's make with the router as
# OPENROAD_EXE, on the synthesized netlist of TOP in OUTDIR; the targets follow the call
pnr_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(3)) WORK_HOME=$(abspath $(2)/flow) \
	DESIGN_NAME=$(1) OPENROAD_EXE=$(PNR_BIN) SYNTH_NETLIST_FILES=$(abspath $(2)/synth/$(1).v) \
	NUM_CORES=$(PNR_THREADS) "LAYOUT_ABSTRACTS=$(abspath $(4))" $(5)

# Abstracts of elements, by their folders: one LEF, WC and BC Liberty model and GDS for each
abstract_modules = $(patsubst %.lef,%,$(notdir $(foreach dir,$(1),$(wildcard $(dir)/*.lef))))
abstract_libs = $(foreach dir,$(1),$(wildcard $(dir)/*_WC.lib))
abstract_lefs = $(foreach dir,$(1),$(wildcard $(dir)/*.lef))

# $(call pnr_run,FILELIST,TOP,PARAMS,OUTDIR,SDC,CONFIG[,KEEP[,ABSTRACTS[,VARIABLES]]]): synthesis,
# layout and equivalence of the routed netlist of TOP, each step logged in OUTDIR; only a proof
# (exit 0) passes. The elements in ABSTRACTS are black boxes bound to their WC models and LEFs in
# synthesis, macros in the layout and black boxes on both sides of the proof. VARIABLES go to the
# flow's make.
pnr_run = rm -rf $(4)/flow $(4)/equiv.rc && $(call synth_run,$(1),$(2),$(3),$(4)/synth,$(5),stages=$(4)/synth/stages "keep=$(7)" \
	$(if $(strip $(8)),"libs=$(SYN_LIBS) $(call abstract_libs,$(8))" "lefs=$(SYN_LEFS) $(call abstract_lefs,$(8))" \
	"blackbox=$(call abstract_modules,$(8))")) && \
	$(call pnr_flow,$(2),$(4),$(6),$(8),$(9)) $(PNR_TARGET) > $(4)/flow.log 2>&1 && \
	$(call pnr_equiv,$(1),$(2),$(3),$(4),$(call abstract_modules,$(8)))

# $(call pnr_abstract,TOP,OUTDIR,CONFIG,SCRIPT[,VARIABLES]): abstract of a finished layout in
# OUTDIR/abstract, written by SCRIPT in the router from the final database
pnr_abstract = rm -rf $(2)/abstract && mkdir -p $(2)/abstract && \
	$(call pnr_flow,$(1),$(2),$(3),,$(5)) run RUN_SCRIPT=$(abspath $(4)) RUN_LOG_NAME_STEM=7_abstract \
	ABSTRACT_DIR=$(abspath $(2)/abstract) > $(2)/abstract.log 2>&1

# $(call pnr_equiv,FILELIST,TOP,PARAMS,OUTDIR[,BOXES]): equivalence of the routed netlist alone, in
# two proofs through the synthesized netlist, with the modules in BOXES black boxes on both sides
pnr_equiv = { EQ_BLACKBOX="$(5)" tools/equiv.sh $(4)/equiv $(4)/flow/results/asap7/$(2)/base/6_final.v $(4)/synth/$(2).v \
	$(4)/synth/stages $(1) $(2) "$(3)" $(SYN_LIBS) > $(4)/equiv.log 2>&1; echo $$? > $(4)/equiv.rc; \
	test `cat $(4)/equiv.rc` -eq 0; }

# $(call gate_sim,SOURCES,TOP): a netlist from unknown register contents, with the kit's functional
# cell models and their timing left out
ASAP7_SIM_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# GATE_CELLS, set by the Makefile, takes other cell models in place of the kit's.
GATE_CELLS ?= $(ASAP7_SIM_MODELS)
gate_sim = $(SIM_BIN) sim -nospecify --timescale 1ns/1ps $(GATE_CELLS) $(1) --top $(2) --seed 1

# $(call sim_launcher,SOURCES,TOP,DUT,SCRIPT): write SCRIPT, which compiles SOURCES in the team
# simulator from a random two-state start in DUT and runs TOP with the plusargs it is given.
# SIM_START_SEED in the environment of a run draws another start state (3 when unset), and
# SIM_THREADS caps the simulator's threads (its own default when unset).
sim_launcher = printf '%s\n' '\#!/usr/bin/env bash' 'seed=$${SIM_START_SEED:-3}' 'exec $(SIM_BIN) sim $(1) --timescale 1ns/1ps "$$@" $${SIM_THREADS:+--threads $$SIM_THREADS} --top $(2) --seed $$seed --two-state=random:$$seed --two-state-module $(3) $(SIM_TWO_STATE)' > $(4) && chmod +x $(4)

# $(call gate_launcher,SOURCES,TOP,SCRIPT): write SCRIPT, which compiles a netlist and its testbench
# in the team simulator with the cell models of gate_sim, every register starting unknown, and
# runs TOP with the plusargs it is given
gate_launcher = printf '%s\n' '\#!/usr/bin/env bash' 'exec $(SIM_BIN) sim -nospecify --timescale 1ns/1ps $(GATE_CELLS) $(1) "$$@" --top $(2) --seed 1' > $(3) && chmod +x $(3)
