# commands of the simulator, synthesis, router and equivalence checker

TOOLS_DIR ?= $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

SIM    ?= poppy
SYNTH  ?= gatesyn
ROUTER ?= laypnr
EQUIV  ?= eqcheck

TOOL_VERSIONS = $(SIM) --version; $(SYNTH) --version; $(ROUTER) --version; $(EQUIV) --version

# unit testbench: $(call SIM_RUN,file list,top,seed)
SIM_RUN = $(SIM) sim -F $(1) --top $(2) --seed $(3) +seed=$(3)

# mutant run: the first error ends the run, so an error flood is not taken for a time-out
SIM_MUTANT_RUN = $(call SIM_RUN,$(1),$(2),$(3)) --stop-after-errors 1

# structural lint: $(call SYNTH_LINT,top,parameters,file list,macro models)
SYNTH_LINT = $(SYNTH) lint --top $(1) --rules chip --no-latches --portable \
  $(addprefix -G,$(2)) \
  $(foreach model,$(4),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
  -F $(3)

# synthesis: $(call SYNTH_RUN,top,reset,parameters,file list,constraints,liberty files,dont-use cells,output folder)
# with per-unit slack: three more arguments, the unit modules, the path groups and the report script
SYNTH_THREADS ?= 2
SYNTH_RUN = $(SYNTH) $(TOOLS_DIR)/synth.tcl \
  top=$(1) \
  reset=$(2) \
  parameters='$(3)' \
  files=$(4) \
  sdc=$(5) \
  libs='$(6)' \
  dont_use='$(7)' \
  threads=$(SYNTH_THREADS) \
  out=$(8) \
  $(if $(11),units='$(9)' unit_paths='$(10)' unit_script=$(11)) \
  $(if $(SYNTH_FREE_PERIOD),free_period=$(SYNTH_FREE_PERIOD)) \
  $(if $(SYNTH_STAGES),stages=$(SYNTH_STAGES)) \
  $(if $(strip $(SYNTH_BOXES)),boxes='$(strip $(SYNTH_BOXES))')

# figures from a synthesis folder: worst slack before buffering, the layout estimate's
# paths from the ports named, and the period found when it was free
SYNTH_WORST         = grep -m1 '^worst slack' $(1)/report.txt
SYNTH_ESTIMATE_FROM = grep '^Path from $(2)' $(1)/report.txt
SYNTH_PERIOD        = grep -m1 'built for a period' $(1)/synth.log

# equivalence of a netlist with its RTL, black boxes compared at their pins:
# $(call EQUIV_RUN,top,parameters,file list,liberty files,boxes,stages folder,netlist,work folder,result file)
# the result file gets one line, proved or failed with the checker's exit code
EQUIV_WALL ?= 1800
EQUIV_RUN = sh $(TOOLS_DIR)/equiv.sh '$(1)' '$(2)' '$(3)' '$(4)' '$(strip $(5))' '$(6)' '$(7)' '$(8)' '$(9)' \
  $(EQUIV_WALL) $(SYNTH_THREADS)

# layout flow, run on the router in place of OpenROAD
ROUTER_FLOW_VARS = OPENROAD_EXE=$(shell command -v $(ROUTER))

# netlist run with the cell models' timing blocks off
SIM_GATE_RUN = $(call SIM_RUN,$(1),$(2),$(3)) -nospecify

# harness build on a netlist, with Verilator's options
SIM_VERILATE = $(SIM) verilate
