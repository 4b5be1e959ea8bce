# Linyi-NoC lint, test, elaboration and synthesis

BUILD   ?=
TEST    ?=
MESH    ?=
SEED    ?=
FAULTS  ?=
TRAFFIC ?=
LOAD    ?=
SCHED   ?=
RUNS    ?=
TIMEOUT ?=

comma  := ,
space  := $(subst ,, )
BUILDS := $(or $(BUILD),large small)
NPROC  := $(shell nproc)

# Tops
LINT_TOPS   ?= lny_router
# slang also reads the mesh wiring, which Verilator would take minutes over
SLANG_TOPS  ?= lny_mesh
ELAB_TOPS   ?= lny_router
SYNTH_TOP   ?= lny_router
SYNTH_BUILD ?= $(or $(BUILD),large)
SYNTH_DIR   := build/synth/$(SYNTH_BUILD)/$(SYNTH_TOP)

# Synthesis aims inside the clock by the margin in this file
export SYNTH_MARGIN_SDC := syn/margin.sdc

# Simulation models of the PDK macros, never synthesized
MACRO_MODELS := $(sort $(wildcard dv/macros/*.sv))

# ASAP7 slow corner, macros last because the first library sets the units
FLOW_HOME     ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS     := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS    := $(addprefix $(ASAP7_LIB_DIR)/, \
  fakeregfile_64x64.lib fakeregfile_128x64.lib fakeregfile_32x46.lib)

# Units whose mutants run in CI: those whose own tests pass and kill every
# row that is not proved equivalent or waived. The planted faults against
# the scheduled checks (sched) stay out, because each needs a mesh build (the
# four and their baseline took 48 minutes of processor time).
CI_MUTANT_UNITS ?= lib route guard cfg time ni tdm link meso tap alloc in

VERILATOR ?= verilator
SLANG     ?= slang
RUMUR     ?= rumur
MODELS    := $(wildcard model/*.m)
# The checker's thread count is fixed when its C is generated
MODEL_THREADS ?= 4

include tools/tools.mk

# Run options as plusargs; mesh options select the mesh testbench
PLUSARGS := $(strip $(if $(MESH),+mesh=$(MESH)) $(if $(SEED),+seed=$(SEED)) \
  $(if $(FAULTS),+faults=$(FAULTS)) $(if $(TRAFFIC),+traffic=$(TRAFFIC)) \
  $(if $(LOAD),+load=$(LOAD)) $(if $(SCHED),+sched=$(SCHED)))
TEST_SELECT := $(or $(TEST),$(if $(MESH)$(FAULTS)$(TRAFFIC)$(LOAD)$(SCHED),mesh))

.PHONY: all tools lint elab test latency saturation tables ci-mutants model sim tap synth pnr equivalence gls coverage formal mutants clean

all: lint test elab

VERILATOR_VERSION := 5.052

# Tools that CI expects to find installed
tools:
	@status=0; for tool in $(VERILATOR) $(SLANG) $(TEAM_TOOLS) sby yosys yosys-abc; do \
	  command -v $$tool > /dev/null || { echo "tools: $$tool is not on PATH"; status=1; }; \
	done; exit $$status
	@version=$$($(VERILATOR) --version | cut -d' ' -f2); test "$$version" = $(VERILATOR_VERSION) \
	  || { echo "tools: Verilator $$version found, $(VERILATOR_VERSION) required"; exit 1; }

# Lint, one job per build and top
LINT_JOBS := $(foreach build,$(BUILDS),$(addprefix lint/$(build)/,$(LINT_TOPS)))
SLANG_JOBS := $(foreach build,$(BUILDS),$(addprefix slang/$(build)/,$(SLANG_TOPS)))
lint: $(LINT_JOBS) $(SLANG_JOBS)
slang/%:
	$(SLANG) -q -f dv/lint/slang.f -f rtl/lny_$(*D).f $(MACRO_MODELS) --top $(*F)
lint/%:
	$(VERILATOR) --quiet --lint-only -Wall dv/lint/lny.vlt -f rtl/lny_$(*D).f $(MACRO_MODELS) --top-module $(*F)
	$(SLANG) -q -f dv/lint/slang.f -f rtl/lny_$(*D).f $(MACRO_MODELS) --top $(*F)

# Elaboration by synthesis: no latch, loop, undriven or multiply driven net
ELAB_JOBS := $(foreach build,$(BUILDS),$(addprefix elab/$(build)/,$(ELAB_TOPS)))
elab: $(ELAB_JOBS)
elab/%:
	@mkdir -p build/elab/$(*D)
	@rm -f build/elab/$*.json
	@$(call ELAB_CMD,$(*D),$(*F),build/elab/$*.json) > build/elab/$*.log 2>&1 \
	  || { cat build/elab/$*.log; echo "elab $(*D) $(*F): FAIL"; exit 1; }
	@$(call RECORD_CHECK,build/elab/$*.json) || { echo "elab $(*D) $(*F): FAIL"; exit 1; }
	@echo "elab $(*D) $(*F): pass"

test:
	@python3 dv/scripts/run_tests --jobs $(NPROC) --macros "$(MACRO_MODELS)" \
	  $(if $(BUILD),--build $(BUILD)) $(if $(TEST_SELECT),--test $(TEST_SELECT)) \
	  $(if $(SEED),--seed $(SEED)) $(if $(PLUSARGS),--plusargs "$(PLUSARGS)") \
	  $(if $(RUNS),--runs runs.$(RUNS)) $(if $(TIMEOUT),--timeout $(TIMEOUT))

# Zero-load router latency, from the switch testbench's latency test
latency:
	@python3 dv/scripts/run_tests --jobs $(NPROC) --macros "$(MACRO_MODELS)" --test switch \
	  $(if $(BUILD),--build $(BUILD)) --plusargs "+test=latency +verilator+error+limit+30"
	@grep -h "zero-load latency" build/test/*/switch/run0.log

# Saturation throughput with three dead tiles (MAP, dead3.map unless
# given) against the fault-free mesh. ESCAPE_WAIT and RESERVE (five VC
# reservations, a,b,c,d,e) program every router, and SATURATION_ARGS passes
# more plusargs (+saturation_trace=1, +loads=...)
saturation:
	@python3 dv/scripts/run_tests --jobs $(NPROC) --macros "$(MACRO_MODELS)" --test mesh \
	  --build small --timeout 7200 --plusargs "+mesh=8x8 +seed=$(or $(SEED),21) +test=saturation \
	  $(if $(MAP),+saturation_map=$(MAP)) $(if $(ESCAPE_WAIT),+escape_wait=$(ESCAPE_WAIT)) \
	  $(if $(RESERVE),+reserve=$(RESERVE)) $(SATURATION_ARGS)"; \
	  status=$$?; grep -h "^saturation\|^route model" build/test/small/mesh_ROWS8_COLS8/run0.log; \
	  exit $$status

# Routing tables of a fault map, one file per router in build/tables/NAME,
# or the builder on a map drawn by seed (DRAW=RxC,percent)
TABLES_BUILD := $(or $(BUILD),$(if $(DRAW),large,small))
tables:
	@test -n "$(MAP)$(DRAW)" || { echo "tables: give MAP=<fault map> or DRAW=RxC,percent"; exit 1; }
	@mkdir -p build/tables
	@python3 dv/scripts/run_tests --jobs $(NPROC) --macros "$(MACRO_MODELS)" --test tables \
	  --build $(TABLES_BUILD) --timeout 14400 --plusargs "$(if $(MAP),+maps=$(MAP) \
	  +out=build/tables/$(basename $(notdir $(MAP)))) $(if $(DRAW),+draw=$(DRAW) +seed=$(or $(SEED),1) \
	  +map_out=build/tables/drawn_$(subst $(comma),_,$(DRAW))_$(or $(SEED),1).map)"; \
	  status=$$?; grep -h "^tables\|^route model" build/test/$(TABLES_BUILD)/tables/run0.log; \
	  exit $$status

# Protocol models; a model past five minutes must be cut down
model:
	@test -n "$(MODELS)" || { echo "model: no model/*.m to check"; exit 1; }
	@mkdir -p build/model
	@set -e; for source in $(MODELS); do \
	  name=$$(basename $$source .m); \
	  $(RUMUR) --threads $(MODEL_THREADS) --output build/model/$$name.c $$source; \
	  gcc -O2 -mcx16 -o build/model/$$name build/model/$$name.c -lpthread; \
	  status=0; timeout 300 build/model/$$name > build/model/$$name.log 2>&1 || status=$$?; \
	  tail -n 20 build/model/$$name.log; \
	  test $$status -ne 124 || { echo "model $$name: FAIL, no verdict within five minutes"; exit 1; }; \
	  test $$status -eq 0 && grep -q "No error found" build/model/$$name.log \
	    || { echo "model $$name: FAIL"; exit 1; }; \
	  echo "model $$name: no error found"; \
	done

# Mesh simulation with scheduled and best-effort traffic, ending with the
# per-class hop-latency histograms (the run log holds them cycle by cycle)
SIM_PLUSARGS := +test=sim +mesh=$(or $(MESH),8x8) +traffic=$(or $(TRAFFIC),uniform) \
  +load=$(or $(LOAD),0.9) +sched=$(or $(SCHED),tests/sched/ring64.slt) $(if $(SEED),+seed=$(SEED))
SIM_LOG := build/test/$(or $(BUILD),small)/mesh_ROWS$(word 1,$(subst x, ,$(or $(MESH),8x8)))_COLS$(word 2,$(subst x, ,$(or $(MESH),8x8)))/run0.log
sim:
	@python3 dv/scripts/run_tests --jobs $(NPROC) --macros "$(MACRO_MODELS)" --test mesh \
	  --build $(or $(BUILD),small) --timeout 14400 --plusargs "$(SIM_PLUSARGS)"; \
	  status=$$?; grep -E '^(make sim:|scheduled:|sched_exact:|TEST )' $(SIM_LOG); exit $$status

# The 4x4 mesh of the small build, serving row 0's TAP chain to OpenOCD on
# 127.0.0.1:44853 for up to 300 s (see doc/tap.rst)
tap:
	@echo "tap: building the mesh, then serving remote_bitbang on 127.0.0.1:44853;" \
	  "run log in build/test/small/tap_mesh/run0.log"
	@python3 dv/scripts/run_tests --jobs $(NPROC) --macros "$(MACRO_MODELS)" --test tap_mesh \
	  --build small --plusargs "+connect_wait=300 +tck_half=1"

# Layout on ASAP7: the small router whole, the large router unit by unit.
# A top is laid out again only when its netlist or the layout settings change.
# The summary fails on any layout that misses its limits, and then every
# routed netlist is checked against its RTL and the small router's
# synthesized netlist runs the gate-level test from X.
PNR_TOPS ?= small/lny_router large/lny_link large/lny_meso large/lny_switch large/lny_ni \
  large/lny_time large/lny_cfg
PNR_DIRS := $(addprefix build/pnr/,$(PNR_TOPS))
RTL_SOURCES := $(wildcard rtl/*.sv rtl/*.f)
LAYOUT_SETTINGS := syn/config.mk syn/constraints.sdc syn/final_report.tcl syn/macro_tracks.tcl \
  syn/macro_rows.tcl
define newline


endef

pnr: $(addsuffix /layout.done,$(PNR_DIRS))
	@python3 syn/layout_summary.py $(PNR_DIRS)
	@$(MAKE) --no-print-directory equivalence
	@if [ -n "$(filter small/lny_router,$(PNR_TOPS))" ]; then \
	  $(MAKE) --no-print-directory gls GLS_STAGE=synth; \
	else echo "pnr: no gate-level run, because the small router is not among PNR_TOPS"; fi

build/pnr/%/synth/netlist.v: $(RTL_SOURCES) syn/constraints.sdc $(SYNTH_MARGIN_SDC) tools/synth.tcl
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(call PNR_SYNTH_CMD,$(*F),rtl/lny_$(*D).f,syn/constraints.sdc,$(@D)) > $(@D)/synth.log 2>&1 \
	  || { tail -n 40 $(@D)/synth.log; echo "pnr $*: synthesis FAIL"; exit 1; }
	@$(call RECORD_CHECK,$(@D)/run.json)
	@echo "pnr $*: synthesized, $$(grep -E '^cells' $(@D)/results.rpt)"

build/pnr/%/layout.done: build/pnr/%/synth/netlist.v $(LAYOUT_SETTINGS)
	@rm -rf $@ $(addprefix build/pnr/$*/,results logs reports objects eq equivalence.pass)
	@results=$(CURDIR)/build/pnr/$*/results/asap7/$(*F)_$(*D)/base; mkdir -p $$results; \
	  cp -p $< $$results/1_2_yosys.v; cp -p syn/constraints.sdc $$results/1_2_yosys.sdc; \
	  echo "pnr $*: layout, log in build/pnr/$*/flow.log"; \
	  $(call LAYOUT_CMD,$(CURDIR)/syn/config.mk,$(CURDIR)/$<,WORK_HOME=$(CURDIR)/build/pnr/$* \
	    LNY_TOP=$(*F) LNY_BUILD=$(*D) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish) \
	    > build/pnr/$*/flow.log 2>&1 || { tail -n 30 build/pnr/$*/flow.log; echo "pnr $*: layout FAIL"; exit 1; }
	@touch $@

.SECONDARY: $(addsuffix /synth/netlist.v,$(PNR_DIRS))

# Equivalence of each routed netlist with its RTL
EQUIV_LIBS = $(SLOW_LIBS) $(MACRO_LIBS)
equivalence: $(addsuffix /equivalence.pass,$(PNR_DIRS))

build/pnr/%/equivalence.pass: build/pnr/%/layout.done
	@rm -f $@; rm -rf build/pnr/$*/eq; mkdir -p build/pnr/$*/eq/in
	@$(call EQUIV_REF_CMD,$(*F),rtl/lny_$(*D).f,build/pnr/$*/eq/in/ref.v,build/pnr/$*/eq/findings.txt) \
	  > build/pnr/$*/eq/ref.log 2>&1 || { tail -n 20 build/pnr/$*/eq/ref.log; echo "equivalence $*: FAIL, no reference"; exit 1; }
	@cp build/pnr/$*/results/asap7/$(*F)_$(*D)/base/6_final.v build/pnr/$*/eq/in/net.v
	@cp -r build/pnr/$*/synth/stages build/pnr/$*/eq/in/stages
	@printf '$(subst $(newline),\n,$(call EQUIV_JOB,$(*F),$(PNR_CLOCKS_$(*F)),$(EQUIV_LIBS)))\n' \
	  > build/pnr/$*/eq/job.yaml
	@($(call EQUIV_CMD,build/pnr/$*/eq)) > build/pnr/$*/eq/run.log 2>&1; status=$$?; \
	  tail -n 5 build/pnr/$*/eq/run.log; \
	  test $$status -eq 0 || { echo "equivalence $*: FAIL, exit $$status"; exit 1; }
	@echo "equivalence $*: equivalent"; touch $@

# Gate-level run of the small router from X: the routed netlist with the
# slow corner's delays, or with GLS_STAGE=synth the synthesized netlist
# without delays
GLS_STAGE   ?= routed
GLS_DIR     := build/gls/$(GLS_STAGE)
GLS_ROUTED  := build/pnr/small/lny_router/results/asap7/lny_router_small/base/6_final
GLS_NETLIST := $(if $(filter synth,$(GLS_STAGE)),build/pnr/small/lny_router/synth/netlist.v,$(GLS_ROUTED).v)
GLS_INPUT   := $(if $(filter synth,$(GLS_STAGE)),build/pnr/small/lny_router/synth/netlist.v,build/pnr/small/lny_router/layout.done)
GLS_DELAYS  := $(if $(filter synth,$(GLS_STAGE)),,+sdf=$(GLS_DIR)/lny_router_gates.sdf)
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GLS_SOURCES := -f rtl/lny_small.f $(MACRO_MODELS) $(CELL_MODELS) $(GLS_DIR)/lny_router_gates.v \
  $(sort $(wildcard dv/gls/*.sv))

gls: $(GLS_INPUT)
	@mkdir -p $(GLS_DIR)
	@sed 's/^module lny_router\b/module lny_router_gates/' $(GLS_NETLIST) > $(GLS_DIR)/lny_router_gates.v
	@$(if $(GLS_DELAYS),cp $(GLS_ROUTED).sdf $(GLS_DIR)/lny_router_gates.sdf)
	@$(call GLS_CMD,$(GLS_SOURCES) $(GLS_DELAYS),tb_gls,$(or $(SEED),1)) \
	  > $(GLS_DIR)/run.log 2>&1; status=$$?; grep -E '^(cycle [0-9]+:|gls)|ERROR|Error' $(GLS_DIR)/run.log | head -n 40; \
	  test $$status -eq 0 && grep -q "gls: PASS" $(GLS_DIR)/run.log || { echo "gls $(GLS_STAGE): FAIL"; exit 1; }

# Clock ports of each top, for the equivalence check. The checker names a
# clock by its bit, so a clock vector is listed bit by bit.
PNR_CLOCKS_lny_router := clk_i tck_i $(foreach bit,0 1 2 3,link_rx_clk_i[$(bit)])
PNR_CLOCKS_lny_link   := clk_i rx_clk_i
PNR_CLOCKS_lny_meso   := clk_i rx_clk_i
PNR_CLOCKS_lny_cfg    := clk_i tck_i
PNR_CLOCKS_lny_switch := clk_i
PNR_CLOCKS_lny_ni     := clk_i
PNR_CLOCKS_lny_time   := clk_i

# Line and branch coverage of rtl/ over the runs of make test, both builds.
# The hierarchical mesh builds are left out unless COVERAGE_ALL=1.
coverage:
	@python3 dv/scripts/coverage --jobs $(NPROC) --macros "$(MACRO_MODELS)" \
	  $(if $(COVERAGE_ALL),--all) $(if $(TEST),--test $(TEST)) $(if $(TIMEOUT),--timeout $(TIMEOUT))

# Proofs of dv/formal, each folder one unit; an undecided proof fails
formal:
	@python3 dv/scripts/run_formal --jobs $(NPROC) $(if $(FORMAL_UNITS),--units "$(FORMAL_UNITS)")

synth:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/run.json $(SYNTH_DIR)/timing.rpt
	@$(call SYNTH_CMD,$(SYNTH_TOP),rtl/lny_$(SYNTH_BUILD).f,syn/constraints.sdc,$(SYNTH_DIR)) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/synth.log; echo "synth: FAIL"; exit 1; }
	@$(call RECORD_CHECK,$(SYNTH_DIR)/run.json)
	@test -s $(SYNTH_DIR)/timing.rpt || { echo "synth: no timing report"; exit 1; }
	@cat $(SYNTH_DIR)/results.rpt
	@echo "synth: timing report in $(SYNTH_DIR)/timing.rpt"

# MUTANT_PROOFS=1 also runs the recorded proof of every row marked equivalent,
# about 25 minutes of processor time, which CI leaves out
mutants:
	@python3 dv/scripts/run_mutants --jobs $(NPROC) --macros "$(MACRO_MODELS)" \
	  $(if $(MUTANT_UNITS),--units "$(MUTANT_UNITS)") $(if $(MUTANT_PROOFS),--proofs)

# The mutants of units whose tests pass, as CI runs them
ci-mutants:
	@$(MAKE) --no-print-directory mutants MUTANT_UNITS="$(CI_MUTANT_UNITS)"

clean:
	rm -rf build
