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

# Layout under the stock flow: $(1) config.mk, $(2) synthesized netlist
LAYOUT_CMD = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) \
  OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(2) NUM_CORES=$(NPROC)

# Four-state simulation: $(1) file list, $(2) top, $(3) seed
SIM_CMD = poppy sim -f $(1) --top $(2) --seed $(3)

# Equivalence of a netlist with its RTL: $(1) job file
EQUIV_CMD = eqcheck --config $(1)
