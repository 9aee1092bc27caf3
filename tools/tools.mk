# Commands of the team's tools. Everything that names them stays in this folder.

# Simulator: compile and run in one step, exit status 1 on $error, $fatal or a failed assertion.
# A second thread shortened a top-level case by 7% for 40% more processor time.
SIM_THREADS ?= 2
SIM_RUN := poppy sim --threads $(SIM_THREADS)
SIM_INCDIR = +incdir+$(1)
SIM_TOP = --top $(1)
SIM_SEED = --seed $(1)
SIM_PARAM = -G $(1)=$(2)
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)
# Compile and elaborate only, exit status 1 if the sources do not build
SIM_BUILD_ONLY := --lint-only
# End the run at its first error ($error, $fatal or a failed assertion)
SIM_FIRST_ERROR := --stop-after-errors 1

# Synthesis lint: refuses latches, combinational loops, undriven and multiply driven nets
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches -I $(2)

TOOLS_VERSIONS := poppy --version; gatesyn --version; eqcheck --version; laypnr -version

# Top-level test runner: the simulator command as a template, and a random start state for the block
SIM_TEMPLATE := poppy sim --threads $(SIM_THREADS) -f {args} --top {top} --seed {seed} {plusargs} {dut_opts}
SIM_DUT_RANDOM := --two-state=random:{seed} --two-state-module mt_conc

# Synthesis of the whole block by tools/synth.tcl; registers keep the polarity of the source
# $(call SYNTH_BLOCK,top,file list,include dir,sdc,output dir,liberty files,lef files,dont-use patterns,
#   defines,extra sources); macro Liberty files go last in the list
SYNTH_THREADS ?= 4
SYNTH_BLOCK = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(5) $(SYNTH_THREADS) "$(8)" "$(7)" "$(9)" "$(10)" $(6)
# Lines of the synthesis log worth showing: the layout estimate, a missed clock and the self-check
SYNTH_LOG_NOTES = grep -E '^(Note|Warning): \[(FLOW-040|FLOW-042|PROOF-001)\]'

# Equivalence of the synthesized netlist with the RTL, through tools/eqcheck.sh; only a proof passes
# $(call EQ_CHECK,top,work dir,netlist,stages dir,include dir,defines,extra sources,file list) liberty files..
EQ_CHECK = tools/eqcheck.sh $(1) $(2) $(3) $(4) $(5) "$(6)" "$(7)" $(8)

# Netlist runs: the kit's cell models with their specify blocks off, and a time
# unit for the netlist, which carries none. GATE_SIM_DUT_RANDOM starts every
# flop of the netlist at a random value, the way SIM_DUT_RANDOM starts the RTL;
# the two-state form of SIM_DUT_RANDOM ran the netlist at about 9 cycles a
# second. The empty GATE_SIM_DUT_X leaves every flop and RAM row at X.
GATE_SIM_TEMPLATE := poppy sim --threads 2 -nospecify --timescale 1ns/1ps -f {args} --top {top} --seed {seed} {plusargs} {dut_opts}
GATE_SIM_DUT_RANDOM := -initreg random:{seed}
GATE_SIM_DUT_X :=

# Layout: the stock OpenROAD flow with the router in OpenROAD's place and a
# netlist from SYNTH_BLOCK. The flow redoes every stage after its synthesis
# step unless make is told the copied netlist and SDC are old (-o), so every
# call after the first passes them. The flow's own make runs one stage at a
# time (-j1): its rules name some stage SDC files (2_1_floorplan.sdc,
# 5_1_grt.sdc) that a stage writes beside its result without a rule of their
# own, so a parallel make, such as a job slot handed down from `make -j pnr`,
# asks for them before the stage has run and stops on "No rule to make target".
# $(call LAYOUT_FLOW,design,netlist,config.mk,work dir,cores,flow targets)
LAYOUT_EXE := /usr/local/bin/laypnr
LAYOUT_RESULTS = $(4)/results/asap7/$(1)/base
LAYOUT_FLOW = results=$(call LAYOUT_RESULTS,$(1),$(2),$(3),$(4)); \
	old=""; [ -f $$results/1_2_yosys.v ] && old="-o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc"; \
	$(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile $$old DESIGN_CONFIG=$(abspath $(3)) DESIGN_NAME=$(1) \
	  WORK_HOME=$(4) OPENROAD_EXE=$(LAYOUT_EXE) SYNTH_NETLIST_FILES=$(abspath $(2)) NUM_CORES=$(5) $(6)
