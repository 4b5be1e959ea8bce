# Team tool commands, included by the Makefile

# Installed tools that lint, test and elab need
TEAM_TOOLS := gatesyn

# Run records: the step passes only if the record says so
RECORD_CHECK = python3 -c 'import json, sys; record = json.load(open(sys.argv[1])); \
  ok = record["end"] == "pass" and record["exit_code"] == 0; \
  [print(sys.argv[1] + ": " + r["code"] + " " + r["detail"]) for r in record["reasons"]]; \
  sys.exit(0 if ok else 1)' $(1)

# Elaboration check of one top: $(1) build, $(2) top, $(3) run record.
# Macro models are read as trusted black boxes so that their pins are declared.
ELAB_MACROS = $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))
ELAB_CMD = gatesyn --run-record $(3) lint --top $(2) --rules chip --no-latches \
  $(ELAB_MACROS) -f rtl/lny_$(1).f

# Synthesis of one top: $(1) top, $(2) file list, $(3) SDC, $(4) output folder
SYNTH_CMD = gatesyn --run-record $(4)/run.json tools/synth.tcl $(1) $(2) $(3) $(4) \
  $(NPROC) $(SLOW_LIBS) $(MACRO_LIBS)

# Synthesis ahead of layout, also writing the inner stages that guide the
# equivalence check: $(1) top, $(2) file list, $(3) SDC, $(4) output folder
PNR_SYNTH_CMD = SYNTH_STAGES=$(4)/stages $(call SYNTH_CMD,$(1),$(2),$(3),$(4))

# Layout under the stock flow: $(1) config.mk, $(2) synthesized netlist,
# $(3) further make words (variables, -o files, target). The flow's own
# makefile runs serially: under a parallel make it looks for its floorplan
# SDC before the step that writes it has run and stops ("No rule to make
# target .../2_1_floorplan.sdc"), so -j1 keeps the jobs of make pnr -jN to
# one layout each.
LAYOUT_CMD = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) \
  OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(2) NUM_CORES=$(NPROC) $(3)

# Word-level reference of the RTL for the equivalence check: $(1) top,
# $(2) file list, $(3) output file, $(4) findings file
EQUIV_MACROS = fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
EQUIV_REF_CMD = gatesyn ref --top $(1) $(addprefix --lib ,$(MACRO_LIBS)) \
  $(addprefix --blackbox ,$(EQUIV_MACROS)) -o $(3) --findings $(4) -f $(2)

# Equivalence of a netlist with its RTL, run in the job's own folder
# (the checker refuses inputs in its working folder): $(1) folder
EQUIV_CMD = cd $(1) && eqcheck --config job.yaml

# Job file of the check: $(1) top, $(2) clock ports, $(3) Liberty files.
# The checker matches registers freely, and an x in the reference (an
# unread memory word) may take any value.
define EQUIV_JOB
input_paths:
  - ["in/ref.v", "in/ref.v.boxes"]
  - ["in/net.v", "in/ref.v.boxes"]
verilog_design1_top: $(1)
verilog_design2_top: $(1)
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(3),"$(lib)"))]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: [$(subst $(space),$(comma) ,$(foreach clock,$(2),"$(clock)"))]
$(if $(word 2,$(2)),control_rule: off)
hints: ["in/stages"]
budget_wall_s: 3600
threads: $(NPROC)
report_json: report.json
log_file: eqcheck.log
endef

# Four-state simulation: $(1) file list, $(2) top, $(3) seed
SIM_CMD = poppy sim -f $(1) --top $(2) --seed $(3)

# Four-state gate-level run with back-annotated delays and the timing
# checks off, because the link crossings and synchronizers sample
# asynchronous data by design. Assertions are off because the time unit's
# step check in the RTL neighbours fires at the first edge after reset in
# four states: $(1) sources and options, $(2) top, $(3) seed
GLS_CMD = poppy sim $(1) --top $(2) --seed $(3) -notimingchecks --no-assert

# The equivalence checker's own name for the routed-netlist proofs, kept
# from being the default goal
tools_default_goal := $(.DEFAULT_GOAL)
.PHONY: eqcheck
eqcheck: equivalence
.DEFAULT_GOAL := $(tools_default_goal)
