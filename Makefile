# Mountaintop-CONC: lint, test and synthesis-lint of the block
SHELL := /bin/bash
include tools/tools.mk

BUILD ?= build
PYTHON ?= python3
RTL_INC := rtl/include
RTL_F := rtl/mt_conc.f
RESULTS := $(BUILD)/results.txt
# Each simulation runs two threads
JOBS ?= $(shell n=$$(nproc); echo $$(( n > 3 ? n / 2 : 1 )))
comma := ,

# Build parameter sets that every shipped build is linted at
LINT_SETS := defaults small large
LINT_PARAMS_defaults :=
LINT_PARAMS_small := MAX_LINKS=4 ACC_W=14 BUF_DEPTH=4
LINT_PARAMS_large := MAX_LINKS=14 ACC_W=24 BUF_DEPTH=16
LINT_TOOLS := verilator slang
LINT_TARGETS := $(foreach tool,$(LINT_TOOLS),$(addprefix lint-$(tool)-,$(LINT_SETS)))

BLOCK_TESTS := tb_mt_dice_bit tb_mt_tmr_reg tb_mt_sync tb_mt_reset_sync tb_mt_ram_1r1w tb_mt_ram_1rw tb_mt_prereset tb_mt_event_counters
UNIT_TESTS := tb_mt_time_base tb_mt_link_aligner tb_mt_pattern_gen tb_mt_unpack_calib tb_mt_normalizer tb_mt_conv_engine tb_mt_dense_quant tb_mt_packer tb_mt_best_choice tb_mt_cfg_rad tb_mt_cfg_rad_modes \
	tb_mt_threshold_sel tb_mt_payload_buffer tb_mt_payload_buffer_min tb_mt_payload_buffer_max tb_mt_snapshot
# Top-level cases, each once, at its own seed and parameter set. The case at
# each of the small and large sets runs in the simulator, which costs less
# than a Verilator build of its own.
TOP_CASES := dv/tests/cases/top_tests.txt
TOP_SETS := small large
TOP_SIMULATOR_SETS := small large
# Testbenches that Verilator does not build in reasonable time; they run in the
# simulator, all others in Verilator with coverage
SIM_TESTBENCHES := tb_mt_cfg_rad tb_mt_cfg_rad_modes
# The aligner testbench's flipped-copy case is left out of Verilator builds, so
# that testbench also runs in the simulator, as tb_mt_link_aligner_sim
SIM_ALSO_TESTBENCHES := tb_mt_link_aligner
# Deliberate bugs in a copy of rtl/ that a bound assertion must catch
PLANTED_BUGS := token_before_lock commit_stays_armed relock_after_two_slots record_count_unchecked count_map_unflagged \
	auto_disagree_uncut auto_cut_unflagged self_check_unqualified report_wrong_region report_lost_in_training \
	queued_map_unchecked parity_unchecked prediction_unchecked snapshot_post_overrun
# Tests that fail today; each is listed in the README's known issues
KNOWN_FAIL := encoder_accuracy_b planted_record_count_unchecked
# Files of rtl/ (mt_x.v) and cover points of the test plan (group.point.bin, as
# the report prints them) below the coverage target today; each is listed in
# the README's known issues
KNOWN_COVERAGE_MISS := cg_snapshot_trigger.output_frames.self_check

# Verilator builds of the testbenches. The generated C++ of the configuration
# bank needs clang++, which compiles it in a fraction of the memory of g++.
# Each C++ file is compiled on its own (--output-groups 0), so the compile
# spreads over VERILATOR_JOBS. dv/verilator.vlt keeps the bank's mismatch
# vectors from being folded into a few huge expressions (doc/verification.rst,
# "Verilator builds"). Coverage builds have their own optimization
# (VERILATOR_COVERAGE_OPT), because their long top-level cases ran for about
# half an hour each at -O0. The top-level build serves every case at the
# defaults, so it compiles at -O2, which costs about 5 CPU-minutes more than
# -O1 and runs each case a sixth to a third faster. The unit, block and aligner
# testbenches run for seconds after minutes of compile, so their coverage
# builds compile the fast code at -O0 (VERILATOR_TB_COVERAGE_OPT).
VERILATOR_CXX := $(firstword $(foreach c,clang++ clang++-19 clang++-14,$(shell command -v $(c) 2>/dev/null)))
VERILATOR_JOBS ?= 4
VERILATOR_OPT ?= -O1
VERILATOR_COVERAGE_OPT ?= -O2
VERILATOR_TB_COVERAGE_OPT ?= -O0
VERILATOR_CONFIG := dv/verilator.vlt
verilator_sim = verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH --x-assign unique --x-initial unique \
	-j $(VERILATOR_JOBS) --output-groups 0 $(VERILATOR_CONFIG) \
	-MAKEFLAGS "OPT_FAST=$(1) OPT_SLOW=-O0 $(if $(VERILATOR_CXX),CXX=$(VERILATOR_CXX) LINK=$(VERILATOR_CXX) CFG_CXXFLAGS_COROUTINES=-std=gnu++20)"
VERILATOR_SIM = $(call verilator_sim,$(VERILATOR_OPT))
VERILATOR_RUN = +verilator+seed+1 +verilator+rand+reset+2

.PHONY: all lint test elab synth eqcheck clean test-blocks test-units test-aligner test-model test-top test-header summary \
	test-encoder encoder-accuracy test-testbenches test-planted verilator-all

all: lint test elab

# Every set and tool in parallel; -k lets each one finish and report
lint: $(BUILD)
	@$(MAKE) --no-print-directory -k -j$(words $(LINT_TARGETS)) $(LINT_TARGETS)

lint-verilator-%: $(BUILD)
	@echo "lint mt_conc $* (Verilator)"
	@verilator --lint-only -Wall -I$(RTL_INC) -f $(RTL_F) --top-module mt_conc \
	  $(addprefix -G,$(LINT_PARAMS_$*)) > $(BUILD)/lint_verilator_$*.log 2>&1 || { cat $(BUILD)/lint_verilator_$*.log; exit 1; }

lint-slang-%: $(BUILD)
	@echo "lint mt_conc $* (slang)"
	@slang --quiet -I $(RTL_INC) -f $(RTL_F) --top mt_conc \
	  $(addprefix -G ,$(LINT_PARAMS_$*)) > $(BUILD)/lint_slang_$*.log 2>&1 || { cat $(BUILD)/lint_slang_$*.log; exit 1; }

elab: $(BUILD)
	$(call ELAB_CHECK,mt_conc,$(RTL_INC)) -f $(RTL_F) > $(BUILD)/elab.log 2>&1 || { cat $(BUILD)/elab.log; exit 1; }
	@tail -n 3 $(BUILD)/elab.log

$(BUILD):
	@mkdir -p $(BUILD)

# Synthesis of the whole block at the slow ASAP7 corner, timing by unit, the
# count of hardened copies and of RAM macros against the elaborated RTL
SYN_DIR := $(BUILD)/synth
# Arrays over 4,096 bits go to the platform's register-file and SRAM macros
SYN_DEFINES := MT_RAM_MACRO
SYN_SOURCES := rtl/mt_ram_macro.v rtl/mt_ram_1rw_macro.v
SYN_PLATFORM = $$($(MAKE) -s --no-print-directory -f syn/platform.mk print-$(1))
# OpenROAD-flow-scripts, whose platform files synthesis and layout read; the
# machine's environment names it, and this is where it is installed here
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME
# Stages reported on their own: the frame CRC ends in the packer's output register
SYN_STAGES := CRC=^u_packer[./]link_data_reg

synth: $(BUILD)
	@mkdir -p $(SYN_DIR) && rm -rf $(SYN_DIR)/*.txt $(SYN_DIR)/*.json $(SYN_DIR)/mt_conc_net.v $(SYN_DIR)/stages
	@libs="$(call SYN_PLATFORM,WC_NLDM_LIB_FILES) $(call SYN_PLATFORM,ADDITIONAL_LIBS)"; \
	lefs="$(call SYN_PLATFORM,TECH_LEF) $(call SYN_PLATFORM,SC_LEF) $(call SYN_PLATFORM,ADDITIONAL_LEFS)"; \
	dont_use="$(call SYN_PLATFORM,DONT_USE_CELLS)"; \
	[ -n "$$libs" ] || { echo "no slow-corner Liberty files found"; exit 1; }; \
	echo "$$libs" > $(SYN_DIR)/liberty.txt; \
	start=$$(date +%s); \
	$(call SYNTH_BLOCK,mt_conc,$(RTL_F),$(RTL_INC),syn/mt_conc.sdc,$(SYN_DIR),$$libs,$$lefs,$$dont_use,$(SYN_DEFINES),$(SYN_SOURCES)) \
	  > $(SYN_DIR)/synth.log 2>&1 || { tail -n 30 $(SYN_DIR)/synth.log; echo "synthesis failed"; exit 1; }; \
	echo "synthesis took $$(( $$(date +%s) - start )) s"; \
	$(SYNTH_LOG_NOTES) $(SYN_DIR)/synth.log || true
	yosys -q -p "read_slang --keep-hierarchy -I $(RTL_INC) -f $(RTL_F) --top mt_conc; hierarchy -top mt_conc; \
	  memory_collect; delete t:\$$* t:\$$mem_v2 %d; write_json $(SYN_DIR)/elab.json" > $(SYN_DIR)/elab_rtl.log 2>&1 || { cat $(SYN_DIR)/elab_rtl.log; exit 1; }
	set -o pipefail; $(PYTHON) syn/count_hardened.py --top mt_conc --elab $(SYN_DIR)/elab.json \
	  --netlist $(SYN_DIR)/mt_conc_net.v --lib $$(cat $(SYN_DIR)/liberty.txt) | tee $(SYN_DIR)/hardened.txt
	set -o pipefail; $(PYTHON) syn/check_macros.py --elab $(SYN_DIR)/elab.json --netlist $(SYN_DIR)/mt_conc_net.v \
	  --endpoints $(SYN_DIR)/endpoints.txt --macro-cells $(call SYN_PLATFORM,MACRO_CELLS) | tee $(SYN_DIR)/macros.txt
	set -o pipefail; $(PYTHON) syn/unit_timing.py --summary $(SYN_DIR)/results.txt \
	  --endpoints $(SYN_DIR)/endpoints.txt --paths $(SYN_DIR)/paths.txt $(foreach stage,$(SYN_STAGES),--stage '$(stage)') \
	  | tee $(SYN_DIR)/unit_timing.txt

# Equivalence of the netlist of make synth with the RTL it was built from
eqcheck: synth
	$(call EQ_CHECK,mt_conc,$(BUILD)/eqcheck,$(SYN_DIR)/mt_conc_net.v,$(SYN_DIR)/stages,$(RTL_INC),$(SYN_DEFINES),$(SYN_SOURCES),$(RTL_F)) \
	  $$(cat $(SYN_DIR)/liberty.txt)

# Gate-level runs of the netlist of make synth, outside CI because they need
# the netlist and take many minutes each. The netlist's top is renamed so that
# dv/tb/gate/mt_conc_gate.sv can stand in for mt_conc with its parameters.
# report_modes commits every mode once with the frame CRC and the upset report
# on, so every unit's result, the CRC stage and the report field reach the
# frames, the payload buffer's RAM included.
GATE_DIR := $(BUILD)/gate
GATE_TEST ?= report_modes
GATE_SEED ?= 192
GATE_TIMEOUT ?= 43200

$(SYN_DIR)/mt_conc_net.v:
	@echo "no netlist in $(SYN_DIR), run make synth first"; exit 1

$(GATE_DIR)/rtl/mt_conc.f: $(SYN_DIR)/mt_conc_net.v syn/platform.mk
	@mkdir -p $(GATE_DIR)/rtl
	sed -e 's/^module mt_conc(/module mt_conc_netlist(/' $< > $(GATE_DIR)/mt_conc_netlist.v
	@[ "$$(grep -c '^module mt_conc_netlist(' $(GATE_DIR)/mt_conc_netlist.v)" = 1 ] || { echo "netlist has no single top mt_conc"; exit 1; }
	@models="$(call SYN_PLATFORM,CELL_MODELS)"; \
	for model in $$models; do [ -f "$$model" ] || { echo "no cell model $$model"; exit 1; }; echo "-v $$model"; done > $@.tmp; \
	[ -s $@.tmp ] || { echo "no cell models found"; exit 1; }; \
	echo "$(abspath $(GATE_DIR))/mt_conc_netlist.v" >> $@.tmp && mv $@.tmp $@

# $(call gate_run,name,testbench list,start state options)
define gate_run
	@mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	$(PYTHON) dv/run_top_test.py --test $(GATE_TEST) --seed $(GATE_SEED) --build $(GATE_DIR)/$(1) \
	  --rtl-root $(GATE_DIR) --tb-list $(2) --sim-cmd "$(GATE_SIM_TEMPLATE)" --sim-dut-opts "$(3)" \
	  --timeout $(GATE_TIMEOUT) > $(GATE_DIR)/$(1).log 2>&1; status=$$?; \
	cat $(GATE_DIR)/$(1).log; \
	grep -h "^x check" $(GATE_DIR)/$(1)/$(GATE_TEST)_$(GATE_SEED)/pass_b.log 2>/dev/null; \
	echo "$(1) took $$(( $$(date +%s) - start )) s"; \
	[ $$status -eq 0 ] && grep -q "^PASS" $(GATE_DIR)/$(1).log
endef

# One top-level test on the netlist from a random start, checked word for word
# against the model like the RTL
.PHONY: gate-test gate-xstart gate-xstart-planted
gate-test: $(GATE_DIR)/rtl/mt_conc.f
	$(call gate_run,gate_test,dv/tb/gate/mt_conc_gate_tb.f,$(GATE_SIM_DUT_RANDOM))

# The same test from X in every flop and RAM row: every output must be known
# from the second rising edge after rst_n falls
gate-xstart: $(GATE_DIR)/rtl/mt_conc.f
	$(call gate_run,gate_xstart,dv/tb/gate/mt_conc_xstart_tb.f,$(GATE_SIM_DUT_X))

# The unknown-value check must see a planted X: in a copy of the netlist the
# output flop of bit 0 of link 0 loads its own output, so it never leaves X.
# The target passes only when the run fails and names that link.
GATE_PLANTED_TEST ?= zero_sum
GATE_PLANTED_SEED ?= 3
GATE_PLANTED_EDIT := s/(\\u_packer\.link_data_reg\[0\]\$$\S*\s+\(\s*\.QN\((\w+)\),\s*\.CLK\(clk\),\s*\.D\()\w+\)/$$1$$2)/

gate-xstart-planted: $(GATE_DIR)/rtl/mt_conc.f
	@mkdir -p $(GATE_DIR)/planted/rtl
	perl -0777 -pe '$$n = $(GATE_PLANTED_EDIT); END { exit($$n == 1 ? 0 : 1) }' \
	  $(GATE_DIR)/mt_conc_netlist.v > $(GATE_DIR)/planted/mt_conc_netlist.v \
	  || { echo "output flop of link 0 bit 0 not found once in the netlist"; exit 1; }
	sed -e 's|$(abspath $(GATE_DIR))/mt_conc_netlist.v|$(abspath $(GATE_DIR))/planted/mt_conc_netlist.v|' \
	  $(GATE_DIR)/rtl/mt_conc.f > $(GATE_DIR)/planted/rtl/mt_conc.f
	@! $(PYTHON) dv/run_top_test.py --test $(GATE_PLANTED_TEST) --seed $(GATE_PLANTED_SEED) \
	  --build $(GATE_DIR)/planted/run --rtl-root $(GATE_DIR)/planted --tb-list dv/tb/gate/mt_conc_xstart_tb.f \
	  --sim-cmd "$(GATE_SIM_TEMPLATE)" --sim-dut-opts "$(GATE_SIM_DUT_X)" --timeout $(GATE_TIMEOUT) \
	  > $(GATE_DIR)/planted.log 2>&1 || { cat $(GATE_DIR)/planted.log; echo "planted X not caught"; exit 1; }
	@cat $(GATE_DIR)/planted.log
	@grep "^x check" $(GATE_DIR)/planted/run/$(GATE_PLANTED_TEST)_$(GATE_PLANTED_SEED)/pass_b.log
	@grep -q "^x check: m_link_data link 0 unknown" \
	  $(GATE_DIR)/planted/run/$(GATE_PLANTED_TEST)_$(GATE_PLANTED_SEED)/pass_b.log \
	  || { echo "the run failed, but not on link 0"; exit 1; }
	@echo "PASS planted X caught"

# One line per test in $(RESULTS): PASS or FAIL and the name. The CPU time of
# the test goes to $(CPU_TIMES), as bash's times gives it for the recipe's
# children (user, then system). times must not run in a pipe, whose subshell
# would report its own zero times.
CPU_TIMES := $(BUILD)/cpu_times.txt
define record
	@if ( $(2) ) > $(BUILD)/$(1).log 2>&1 && grep -q "^PASS" $(BUILD)/$(1).log; then \
	  echo "PASS $(1)" | tee -a $(RESULTS); \
	else \
	  echo "FAIL $(1) (log: $(BUILD)/$(1).log)" | tee -a $(RESULTS); tail -n 20 $(BUILD)/$(1).log; \
	fi; \
	times > $(BUILD)/$(1).times; echo "$(1) $$(tail -n 1 $(BUILD)/$(1).times)" >> $(CPU_TIMES)
endef

# The fingerprint of the files that make test ran on, and the record, test and
# command of each of its simulator runs of a unit testbench. It is kept only when
# the files did not change during make test, and make mutants takes those runs'
# verdicts instead of running the same tests again.
TEST_SOURCES := $(BUILD)/test_sources.txt
SOURCES_FINGERPRINT := $(PYTHON) dv/mutants/run_mutants.py --fingerprint
SIM_UNIT_RUNS = $(filter $(SIM_TESTBENCHES),$(UNIT_TESTS))

# Everything runs once: the top-level cases and most testbenches in Verilator
# with coverage, so make coverage only merges and reports their data. The
# top-level list goes first, because it takes longest, and it runs TOP_JOBS
# cases at once in one of make's jobs.
test: $(BUILD)
	@rm -f $(RESULTS) $(CPU_TIMES) $(COVERAGE_DIR)/collected $(TEST_SOURCES) $(TEST_SOURCES).part
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_RUNTIME) && mkdir -p $(COVERAGE_DIR)/data
	@{ printf 'sources\t%s\n' "$$($(SOURCES_FINGERPRINT))"; \
	  $(foreach tb,$(SIM_UNIT_RUNS),printf '%s\t%s\t%s\n' $(tb) $(tb) '$(call unit_command,$(tb))';) \
	  $(foreach tb,$(SIM_ALSO_TESTBENCHES),printf '%s\t%s\t%s\n' $(tb)_sim $(tb) '$(call unit_command,$(tb))';) \
	  } > $(TEST_SOURCES).part
	@$(MAKE) --no-print-directory -j$(JOBS) test-top test-header test-model test-encoder test-testbenches \
	  test-planted
	@touch $(COVERAGE_DIR)/collected
	@[ "$$($(SOURCES_FINGERPRINT))" = "$$(sed -n 's/^sources\t//p' $(TEST_SOURCES).part)" ] \
	  && mv $(TEST_SOURCES).part $(TEST_SOURCES) || echo "sources changed during make test"
	@$(MAKE) --no-print-directory summary

test-header: $(BUILD)
	$(call record,register_header,$(PYTHON) dv/tests/check_regs_header.py)

test-model: $(BUILD)
	$(call record,model,PYTHONPYCACHEPREFIX=$(BUILD)/pycache $(PYTHON) -m pytest -q -p no:cacheprovider --basetemp $(BUILD)/pytest dv/model/tests && echo PASS model)

# Encoder against the integer ONNX graph and the floating-point network
ENCODER_ENV := PYTHONPATH=dv/model:dv/encoder PYTHONPYCACHEPREFIX=$(BUILD)/pycache

test-encoder: $(BUILD)
	$(call record,encoder_units,$(ENCODER_ENV) $(PYTHON) -m pytest -q -p no:cacheprovider --basetemp $(BUILD)/pytest-encoder dv/encoder/tests && echo PASS encoder_units)
	$(call record,encoder_onnx,$(ENCODER_ENV) $(PYTHON) -m mtencoder.sums)
	$(call record,encoder_accuracy,$(ENCODER_ENV) $(PYTHON) -m mtencoder.accuracy --topology A)
	$(call record,encoder_accuracy_b,$(ENCODER_ENV) $(PYTHON) -m mtencoder.accuracy --topology B)

encoder-accuracy: $(BUILD)
	$(ENCODER_ENV) $(PYTHON) -m mtencoder.accuracy --all-widths

test-aligner: $(BUILD)
	$(call record,tb_aligner,$(SIM_RUN) $(call SIM_INCDIR,$(RTL_INC)) -f dv/tb/aligner/tb_aligner.f $(call SIM_TOP,tb_aligner) $(call SIM_SEED,1))

# Simulator runs of the testbenches, for make mutants and by hand
test-blocks: $(addprefix block-,$(BLOCK_TESTS))
test-units: $(addprefix unit-,$(UNIT_TESTS))

# make test's runs of the testbenches, under the same names in $(RESULTS)
COVERAGE_BLOCKS := $(filter-out $(SIM_TESTBENCHES),$(BLOCK_TESTS))
COVERAGE_UNITS := $(filter-out $(SIM_TESTBENCHES),$(UNIT_TESTS))
COVERAGE_TESTBENCHES := $(COVERAGE_BLOCKS) $(COVERAGE_UNITS) tb_aligner
test-testbenches: $(addprefix cblock-,$(COVERAGE_BLOCKS)) $(addprefix cunit-,$(COVERAGE_UNITS)) caligner-tb_aligner \
	$(addprefix block-,$(filter $(SIM_TESTBENCHES),$(BLOCK_TESTS))) $(addprefix unit-,$(filter $(SIM_TESTBENCHES),$(UNIT_TESTS))) \
	$(addprefix simunit-,$(SIM_ALSO_TESTBENCHES))


# A mutated copy stops its simulation at the first error it reports
SIM_STOP = $(if $(filter 1,$(STOP_AT_FIRST_ERROR)),$(SIM_FIRST_ERROR))
unit_command = $(strip $(SIM_RUN) $(SIM_STOP) $(call SIM_INCDIR,$(RTL_INC)) -f dv/tb/units/$(1).f $(call SIM_TOP,$(1)) $(call SIM_SEED,1))

simunit-%: $(BUILD)
	$(call record,$*_sim,$(call unit_command,$*))

block-%: $(BUILD)
	$(call record,$*,$(strip $(SIM_RUN) $(SIM_STOP) -f dv/tb/blocks/$*.f $(call SIM_TOP,$*) $(call SIM_SEED,1)))

unit-%: $(BUILD)
	$(call record,$*,$(call unit_command,$*))

# One top-level test at one seed in the simulator, for make mutants and by hand
TOP_SEED ?= 1
top-%: $(BUILD)
	$(call record,top_$*,$(PYTHON) dv/run_top_test.py --test $* --seed $(TOP_SEED) --build $(BUILD)/top_sim --sim-cmd "$(strip $(SIM_TEMPLATE) $(SIM_STOP))" --sim-dut-opts "$(SIM_DUT_RANDOM)" --timeout 1800 \
	  $(if $(SIM_STOP),--stop-at-first-error))

# Every case of $(TOP_CASES) at the defaults in Verilator with coverage, the
# stimulus pass in the simulator, and the cases at $(TOP_SIMULATOR_SETS) in
# the simulator alone. Cases that never run the encoder leave its weights at
# reset in bring-up. A case without a verdict line, or a list that does not
# read, fails.
TOP_DIR := $(BUILD)/top
TOP_JOBS ?= $(JOBS)
TOP_TIMEOUT ?= 3600
TOP_LIST = $(PYTHON) dv/run_top_test.py --all --cases $(TOP_CASES) $(foreach set,$(TOP_SETS),--set "$(set):$(LINT_PARAMS_$(set))") \
	--simulator-sets "$(subst $(eval) ,$(comma),$(strip $(TOP_SIMULATOR_SETS)))"

test-top: $(BUILD)
	@$(TOP_LIST) --coverage --sim verilator --stim-sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)" \
	  --verilator-opt=$(VERILATOR_COVERAGE_OPT) --lean-bring-up \
	  --build-jobs $(VERILATOR_JOBS) --jobs $(TOP_JOBS) --build $(TOP_DIR) --results $(RESULTS) \
	  --timeout $(TOP_TIMEOUT) > $(BUILD)/top.log 2>&1; \
	grep -E '^(PASS|FAIL) ' $(BUILD)/top.log; \
	names=$$($(TOP_LIST) --names) || { echo "FAIL top_case_list (log: $(BUILD)/top.log)" | tee -a $(RESULTS); exit 0; }; \
	for name in $$names; do \
	  grep -qE "^(PASS|FAIL) top_$$name( |$$)" $(RESULTS) || echo "FAIL top_$$name (no verdict, log: $(BUILD)/top.log)" | tee -a $(RESULTS); \
	done

verilator_tb = $(call record,$(1)_verilator,mkdir -p $(BUILD)/verilator/$(1) && $(VERILATOR_SIM) -I$(RTL_INC) \
	-f dv/tb/$(2)/$(1).f --top-module $(1) -Mdir $(BUILD)/verilator/$(1) && $(BUILD)/verilator/$(1)/V$(1) $(VERILATOR_RUN))

vunit-%: $(BUILD)
	$(call verilator_tb,$*,units)

vblock-%: $(BUILD)
	$(call verilator_tb,$*,blocks)

valigner-%: $(BUILD)
	$(call verilator_tb,$*,aligner)

# Line, branch and cover-point coverage of rtl/ from make test's own runs: the
# Verilator runs of every top-level case and of every testbench but
# $(SIM_TESTBENCHES). make coverage reports on the data of the last make test,
# or runs the collection itself when make test has not finished in $(BUILD).
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_RESULTS := $(COVERAGE_DIR)/results.txt
# A testbench build that has not finished by then fails, rather than holding the run
COVERAGE_BUILD_TIMEOUT ?= 1800

.PHONY: coverage coverage-collect coverage-report

coverage: $(BUILD)
	@if [ ! -e $(COVERAGE_DIR)/collected ]; then \
	  echo "no coverage data of a finished make test in $(COVERAGE_DIR), collecting it"; \
	  rm -rf $(COVERAGE_DIR)/data $(COVERAGE_RUNTIME) $(COVERAGE_RESULTS) && mkdir -p $(COVERAGE_DIR)/data; \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j$(JOBS) RESULTS=$(COVERAGE_RESULTS) coverage-collect; \
	  echo "coverage runs took $$(( $$(date +%s) - start )) s"; \
	  $(MAKE) --no-print-directory RESULTS=$(COVERAGE_RESULTS) summary; \
	  touch $(COVERAGE_DIR)/collected; \
	fi
	@$(MAKE) --no-print-directory coverage-report

coverage-collect: test-top $(addprefix cblock-,$(COVERAGE_BLOCKS)) $(addprefix cunit-,$(COVERAGE_UNITS)) caligner-tb_aligner

# Every data file that the runs must have left, merged; a missing one fails. A
# listed known failure leaves no data and is named instead.
coverage-report:
	@names=$$($(TOP_LIST) --coverage-names) || { echo "FAIL the case list does not read"; exit 1; }; \
	files=""; missing=0; \
	for name in $$names; do \
	  if [[ " $(KNOWN_FAIL) " == *" top_$$name "* ]]; then echo "known issue: top_$$name left out, no coverage data of a failing run"; \
	  else files="$$files $(TOP_DIR)/$$name/coverage.dat"; fi; \
	done; \
	for tb in $(COVERAGE_TESTBENCHES); do files="$$files $(COVERAGE_DIR)/data/$$tb.dat"; done; \
	for file in $$files; do \
	  [ -s $$file ] || { echo "FAIL no coverage data $$file"; missing=$$((missing + 1)); }; \
	done; \
	[ $$missing -eq 0 ] || { echo "FAIL $$missing coverage data files missing (failed or unfinished runs)"; exit 1; }; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$files > $(COVERAGE_DIR)/merge.log 2>&1 || \
	  { cat $(COVERAGE_DIR)/merge.log; echo "FAIL verilator_coverage could not merge the data"; exit 1; }; \
	echo "merged $$(echo $$files | wc -w) coverage data files"
	@[ -z "$(strip $(KNOWN_COVERAGE_MISS))" ] || echo "known coverage misses: $(strip $(KNOWN_COVERAGE_MISS))"
	$(PYTHON) dv/coverage/report.py $(COVERAGE_DIR)/merged.dat --exclusions dv/coverage/exclusions.txt \
	  --known-miss "$(strip $(KNOWN_COVERAGE_MISS))" --table $(COVERAGE_DIR)/table.txt --misses $(COVERAGE_DIR)/misses.txt

# Verilator's run-time library for the testbench builds, compiled once from a
# probe module and copied into every build, where make -o keeps it. Each build
# spent about 50 CPU-seconds compiling it again.
COVERAGE_RUNTIME := $(COVERAGE_DIR)/runtime
RUNTIME_OBJECTS := $(addsuffix .o,verilated verilated_dpi verilated_cov verilated_covergroup verilated_timing verilated_threads)

$(COVERAGE_RUNTIME)/done:
	@rm -rf $(COVERAGE_RUNTIME) && mkdir -p $(COVERAGE_RUNTIME)
	@printf 'module coverage_runtime;\n  initial begin\n    #1;\n    $$finish;\n  end\nendmodule\n' > $(COVERAGE_RUNTIME)/coverage_runtime.sv
	@$(call verilator_sim,$(VERILATOR_TB_COVERAGE_OPT)) --coverage-line $(COVERAGE_RUNTIME)/coverage_runtime.sv \
	  --top-module coverage_runtime -Mdir $(COVERAGE_RUNTIME) > $(COVERAGE_RUNTIME)/build.log 2>&1 && \
	$(MAKE) --no-print-directory -C $(COVERAGE_RUNTIME) -f Vcoverage_runtime.mk OPT_FAST=$(VERILATOR_TB_COVERAGE_OPT) OPT_SLOW=-O0 \
	  $(if $(VERILATOR_CXX),CXX=$(VERILATOR_CXX) LINK=$(VERILATOR_CXX) CFG_CXXFLAGS_COROUTINES=-std=gnu++20) \
	  $(RUNTIME_OBJECTS) >> $(COVERAGE_RUNTIME)/build.log 2>&1 || { tail -n 30 $(COVERAGE_RUNTIME)/build.log; exit 1; }
	@touch $@

# Testbenches whose checkers hold cover points of the test plan, which
# --coverage-user counts
COVER_POINT_TESTBENCHES := tb_mt_conv_engine tb_mt_dense_quant

# A testbench's data is kept only when its run passed
coverage_tb = $(call record,$(1),mkdir -p $(COVERAGE_DIR)/verilator/$(1) $(COVERAGE_DIR)/data && rm -f $(COVERAGE_DIR)/data/$(1).dat && \
	cp -p $(addprefix $(COVERAGE_RUNTIME)/,$(RUNTIME_OBJECTS) $(RUNTIME_OBJECTS:.o=.d)) $(COVERAGE_DIR)/verilator/$(1)/ && \
	timeout $(COVERAGE_BUILD_TIMEOUT) $(call verilator_sim,$(VERILATOR_TB_COVERAGE_OPT)) --coverage-line \
	$(if $(filter $(COVER_POINT_TESTBENCHES),$(1)),--coverage-user) \
	-MAKEFLAGS "$(addprefix -o ,$(RUNTIME_OBJECTS))" \
	$(if $(filter tb_mt_dice_bit,$(1)),,dv/coverage/hardened_cell_off.vlt) -I$(RTL_INC) -f dv/tb/$(2)/$(1).f --top-module $(1) \
	-Mdir $(COVERAGE_DIR)/verilator/$(1) > $(COVERAGE_DIR)/verilator/$(1)/build.log 2>&1 || \
	{ tail -n 30 $(COVERAGE_DIR)/verilator/$(1)/build.log; echo "FAIL Verilator build of $(1)"; exit 1; }; \
	$(COVERAGE_DIR)/verilator/$(1)/V$(1) $(VERILATOR_RUN) +verilator+coverage+file+$(COVERAGE_DIR)/data/$(1).dat.part \
	> $(COVERAGE_DIR)/verilator/$(1)/run.log 2>&1; status=$$?; cat $(COVERAGE_DIR)/verilator/$(1)/run.log; \
	[ $$status -eq 0 ] && grep -q "^PASS" $(COVERAGE_DIR)/verilator/$(1)/run.log && \
	mv $(COVERAGE_DIR)/data/$(1).dat.part $(COVERAGE_DIR)/data/$(1).dat)

cunit-%: $(BUILD) $(COVERAGE_RUNTIME)/done
	$(call coverage_tb,$*,units)

cblock-%: $(BUILD) $(COVERAGE_RUNTIME)/done
	$(call coverage_tb,$*,blocks)

caligner-%: $(BUILD) $(COVERAGE_RUNTIME)/done
	$(call coverage_tb,$*,aligner)

# Antecedent hits of the checkers' implications, added over the simulator's logs
# in $(BUILD) of the last make test or of single test targets
.PHONY: antecedents
antecedents:
	set -o pipefail; $(PYTHON) dv/coverage/antecedents.py $(BUILD) --table $(BUILD)/antecedents.txt \
	  | tee $(BUILD)/antecedents_summary.txt

# Every unit, block and aligner testbench in Verilator (not part of make test)
verilator-all: $(BUILD)
	@rm -f $(RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix vblock-,$(BLOCK_TESTS)) $(addprefix vunit-,$(UNIT_TESTS)) valigner-tb_aligner
	@$(MAKE) --no-print-directory summary

# Soak runs: every case of dv/tests/cases/soak_tests.txt, at its seed and build
# parameters. Outside CI, since each case takes about 3 to 5 minutes; make test
# runs both soak tests at seed 1.
SOAK_CASES := dv/tests/cases/soak_tests.txt
SOAK_JOBS ?= 2
SOAK_RUN = $(PYTHON) dv/run_top_test.py --all --cases $(SOAK_CASES) --build $(BUILD)/soak \
	--sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)" --timeout 1800

.PHONY: soak
soak: $(BUILD)
	$(SOAK_RUN) --jobs $(SOAK_JOBS)

# Sign-off regression, outside CI: the top-level cases of REGRESS_CASES in
# Verilator without coverage, one build for each of their parameter sets, and
# the soak list in the simulator. Each run leaves a line in REGRESS_RESULTS,
# and summary.txt beside it gives the count and the commit it ran on.
REGRESS_CASES := dv/tests/cases/regress_tests.txt
REGRESS_SETS := small large spare
REGRESS_PARAMS_small := $(LINT_PARAMS_small)
REGRESS_PARAMS_large := $(LINT_PARAMS_large)
REGRESS_PARAMS_spare := MAX_LINKS=11
REGRESS_JOBS ?= 2
REGRESS_DIR := $(BUILD)/regress
REGRESS_RESULTS := $(REGRESS_DIR)/results.txt
REGRESS_LIST = $(PYTHON) dv/run_top_test.py --all --cases $(REGRESS_CASES) \
	$(foreach set,$(REGRESS_SETS),--set "$(set):$(REGRESS_PARAMS_$(set))")

# $(call verdicts,case list command,log): a FAIL line for every case of the list without a verdict
verdicts = names=$$($(1) --names) || { echo "FAIL case_list (log: $(2))" | tee -a $(RESULTS); exit 0; }; \
	for name in $$names; do \
	  grep -qE "^(PASS|FAIL) top_$$name( |$$)" $(RESULTS) || echo "FAIL top_$$name (no verdict, log: $(2))" | tee -a $(RESULTS); \
	done

.PHONY: regress regress-top regress-soak regress-voters
regress: $(BUILD)
	@rm -rf $(REGRESS_RESULTS) && mkdir -p $(REGRESS_DIR)
	@commit=$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl dv || echo ' with local changes'); \
	echo "make regress on commit $$commit" | tee $(REGRESS_DIR)/commit.txt; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -k RESULTS=$(REGRESS_RESULTS) regress-top regress-soak regress-voters; \
	echo "make regress took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory RESULTS=$(REGRESS_RESULTS) summary | tee $(REGRESS_DIR)/summary.txt; \
	status=$${PIPESTATUS[0]}; echo "make regress on commit $$commit" >> $(REGRESS_DIR)/summary.txt; exit $$status

regress-top: $(BUILD)
	@mkdir -p $(REGRESS_DIR)
	@$(REGRESS_LIST) --sim verilator --stim-sim-cmd "$(SIM_TEMPLATE)" --verilator-opt=$(VERILATOR_OPT) --lean-bring-up \
	  --build-jobs $(VERILATOR_JOBS) --jobs $(REGRESS_JOBS) --build $(REGRESS_DIR)/top --results $(RESULTS) \
	  --timeout $(TOP_TIMEOUT) > $(REGRESS_DIR)/top.log 2>&1; \
	grep -E '^(PASS|FAIL) ' $(REGRESS_DIR)/top.log; \
	$(call verdicts,$(REGRESS_LIST),$(REGRESS_DIR)/top.log)

regress-soak: $(BUILD)
	@mkdir -p $(REGRESS_DIR)
	@$(SOAK_RUN) --jobs $(REGRESS_JOBS) --results $(RESULTS) > $(REGRESS_DIR)/soak.log 2>&1; \
	grep -E '^(PASS|FAIL) ' $(REGRESS_DIR)/soak.log; \
	$(call verdicts,$(PYTHON) dv/run_top_test.py --all --cases $(SOAK_CASES),$(REGRESS_DIR)/soak.log)

# The voter check at the lint sets that make formal leaves out, one verdict for all of them
regress-voters: $(BUILD)
	@mkdir -p $(REGRESS_DIR)
	$(call record,voter_readers_$(subst $(eval) ,_,$(REGRESS_VOTER_SETS)),$(PYTHON) dv/formal/run_formal.py \
	  --build $(REGRESS_DIR)/formal --jobs $(REGRESS_JOBS) --timeout $(FORMAL_TIMEOUT) voter_readers \
	  $(foreach set,$(REGRESS_VOTER_SETS),--voter-set "$(set):$(LINT_PARAMS_$(set))") && echo PASS)

test-planted: $(addprefix planted-,$(PLANTED_BUGS))

planted-%: $(BUILD)
	$(call record,planted_$*,$(PYTHON) dv/run_planted_bug.py --bug $* --build $(BUILD)/planted --sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)")

summary:
	@passed=$$(grep -c '^PASS' $(RESULTS) || true); failed=0; known=0; \
	while read -r verdict name rest; do \
	  [ "$$verdict" = FAIL ] || continue; \
	  if [[ " $(KNOWN_FAIL) " == *" $$name "* ]]; then known=$$((known+1)); echo "known issue: $$name"; \
	  else failed=$$((failed+1)); fi; \
	done < $(RESULTS); \
	echo "$$passed passed, $$failed failed"; \
	[ $$known -eq 0 ] || echo "$$known failing tests are listed known issues"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD)

# Mutant runs: every row of dv/mutants/table.tsv for these units, each on its own
# copy of the tree under $(BUILD)/mutants
MUTANT_UNITS := time_base link_aligner unpack_calib normalizer conv_engine dense_quant threshold_sel best_choice stc_repeater payload_buffer packer cfg_rad \
	reset_sync pattern_gen snapshot
MUTANT_TIMEOUT ?= 900

# Formal proofs at small sizes and the check of the voted cells' readers at the defaults: one
# line each, and any that fails, times out or is undecided fails the target. make regress runs the
# voter check at the other lint sets.
FORMAL_JOBS ?= 3
FORMAL_TIMEOUT ?= 1200
VOTER_SETS := defaults
REGRESS_VOTER_SETS := $(filter-out $(VOTER_SETS),$(LINT_SETS))

.PHONY: formal
formal: $(BUILD)
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) \
	  $(foreach set,$(VOTER_SETS),--voter-set "$(set):$(LINT_PARAMS_$(set))")

# Proofs outside CI: those that take a quarter of an hour or more, and those that a CI proof covers
FORMAL_SLOW_TIMEOUT ?= 3600

.PHONY: formal-slow
formal-slow: $(BUILD)
	$(PYTHON) dv/formal/run_formal.py --slow --build $(BUILD)/formal-slow --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_SLOW_TIMEOUT)

# Long bounded proofs, outside CI: each result line (passed, failed or undecided, the last step
# checked, the time) is printed and written to FORMAL_LONG_RESULT, and a timeout or an undecided
# run fails the target. FORMAL_LONG_RTL runs them on another RTL folder, such as an export of a
# commit, which FORMAL_LONG_LABEL should then name, and FORMAL_LONG_ENGINE replaces the bmc engine
# of the proof files (for trials).
FORMAL_LONG_TIMEOUT ?= 14400
FORMAL_LONG_RTL ?= rtl
FORMAL_LONG_BUILD ?= $(BUILD)/formal-long
FORMAL_LONG_RESULT ?= $(FORMAL_LONG_BUILD)/result.txt
FORMAL_LONG_ENGINE ?=
FORMAL_LONG_LABEL ?= RTL last changed in commit $(shell git log -1 --format=%h -- rtl)$(shell git diff --quiet HEAD -- rtl || echo ' with local changes')

.PHONY: formal-long
formal-long: $(BUILD)
	$(PYTHON) dv/formal/run_formal.py --long --build $(FORMAL_LONG_BUILD) --rtl $(FORMAL_LONG_RTL) \
	  --timeout $(FORMAL_LONG_TIMEOUT) --result $(FORMAL_LONG_RESULT) --label "$(FORMAL_LONG_LABEL)" \
	  $(if $(FORMAL_LONG_ENGINE),--engine "$(FORMAL_LONG_ENGINE)")

.PHONY: mutants
mutants: $(BUILD)
	$(PYTHON) dv/mutants/run_mutants.py --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants \
	  --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --make "$(MAKE)" \
	  --test-results $(RESULTS) --test-sources $(TEST_SOURCES) --unit-command '$(call unit_command,{test})'

# A mutant that does not build is a build failure of its row, never a kill
mutant-build-tb_aligner:
	$(SIM_RUN) $(SIM_BUILD_ONLY) $(call SIM_INCDIR,$(RTL_INC)) -f dv/tb/aligner/tb_aligner.f $(call SIM_TOP,tb_aligner)

mutant-build-tb_%:
	$(SIM_RUN) $(SIM_BUILD_ONLY) $(call SIM_INCDIR,$(RTL_INC)) -f dv/tb/units/tb_$*.f $(call SIM_TOP,tb_$*)

# Block testbenches build as block-% runs them
$(addprefix mutant-build-,$(BLOCK_TESTS)): mutant-build-%:
	$(SIM_RUN) $(SIM_BUILD_ONLY) -f dv/tb/blocks/$*.f $(call SIM_TOP,$*)

mutant-build-top_%:
	$(SIM_RUN) $(SIM_BUILD_ONLY) $(call SIM_INCDIR,$(RTL_INC)) -f $(RTL_F) $(call SIM_TOP,mt_conc)

# Single-upset campaign: every copy flop of mt_dice_bit and mt_tmr_reg and
# every flop of the reset synchronizer in the elaborated block, forced to its
# inverse for one cycle in pass B of a top-level test, which must then report
# it in the upset report of its frame and change nothing else. The short run
# takes a seeded sample of UPSET_SAMPLE flops, UPSET_ALL=1 takes the whole
# list. A few unprotected datapath flops run as a second list, which must
# show wrong words. The seeds below draw tables with the upset report and
# frame CRC fields on (make upsets-seeds finds such seeds again).
UPSET_DIR := $(BUILD)/upsets
UPSET_SAMPLE ?= 300
UPSET_SAMPLE_SEED ?= 1
UPSET_TEST ?= encoder_long
UPSET_SEED ?= 2
UPSET_ALL ?= 0
UPSET_NAME ?= protected
# A regular expression of instance paths that restricts the protected list
UPSET_INSTANCES ?=
# Wall seconds of one simulation before it counts as hung
UPSET_TIMEOUT ?= 3600
UPSET_PER_SIM ?= 150
# One injection per simulation anywhere in a test with register writes and
# commits under traffic, I2C reads checked as well
UPSET_LIVE ?= 24
UPSET_LIVE_TEST ?= commit_live
UPSET_LIVE_SEED ?= 8
UPSET_RUN = $(PYTHON) dv/upset/run_upsets.py --test $(UPSET_TEST) --seed $(UPSET_SEED) --jobs $(UPSET_JOBS) --timeout $(UPSET_TIMEOUT) \
	--sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)"
# One injection per simulation into the unit that handles a relock, crossing
# reset, output link reset, link loss or commit, while it handles it (test:seed)
UPSET_EVENT_TESTS ?= relock:2 crossing_reset_off_wrap:2 out_link_reset:2 threshold_out_link_reset:8 \
	link_loss:2 threshold_shrink_p:1
UPSET_EVENT_RUNS ?= 6
UPSET_JOBS ?= 3
# A seeded sample of every unprotected flop, once in each mode. Threshold-sum
# injections are spaced further apart, because a record that took the flip may
# leave up to BUF_DEPTH + 1 crossings later (13 at the default build).
UPSET_DATAPATH_SAMPLE ?= 1000
# A flip that shifts the threshold-sum stream spoils every later window of its
# simulation, whose injections are then run again, so those simulations are short
UPSET_DATAPATH_PER_SIM ?= 334
UPSET_THRESHOLD_PER_SIM ?= 100
# Every bit of the output register joins the sample in both modes. Its tests
# must enable the frame CRC, whose failure makes a wrong frame detected, and
# these seeds draw tables with the CRC and upset report fields on.
UPSET_OUTPUT_REGISTER ?= u_packer.link_data_reg
UPSET_ENCODER_SEED ?= 8
UPSET_THRESHOLD_SEED ?= 8
# Rounds for injections judged again. A flip that moves the record stream
# spoils every later window of its simulation, and threshold_long at seed 44
# needed 9 rounds to judge every injection.
UPSET_DATAPATH_ROUNDS ?= 16
UPSET_DATAPATH_RUN = $(PYTHON) dv/upset/run_upsets.py --datapath --jobs $(UPSET_JOBS) --timeout $(UPSET_TIMEOUT) \
	--sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)" --list $(UPSET_DIR)/unprotected.txt \
	--sample $(UPSET_DATAPATH_SAMPLE) --sample-seed $(UPSET_SAMPLE_SEED) --rounds $(UPSET_DATAPATH_ROUNDS) \
	$(foreach register,$(UPSET_OUTPUT_REGISTER),--output-register $(register))
# Earlier threshold-sum findings, each flop alone at its cycle in threshold_long
# (seed 40), judged by records up to UPSET_FIXED_SPAN crossings later. The
# span reaches the later frames that the count flip once spoiled.
UPSET_FIXED_FLOPS ?= u_threshold_sel.partial_reg[43]
UPSET_FIXED_AT ?= 118075
UPSET_FIXED_SPAN ?= 180
# Every flop of the registers that handle an event, flipped while the event
# runs, by the groups of the cases file. Batched injections lie
# UPSET_EVENT_GAP cycles apart.
UPSET_EVENT_FLOPS ?= dv/tests/cases/upset_events.txt
UPSET_EVENT_GAP ?= 3

# The whole protected list runs once in each of these tests (test:seed).
# upset_pattern keeps the report and CRC fields at any seed, and runs the
# pattern generator and an armed snapshot through its injections.
UPSET_WHOLE_TESTS ?= encoder_long:2 threshold_long:8 auto_long:1 encoder_b_long:4 upset_pattern:311

.PHONY: upsets upsets-flops upsets-protected upsets-datapath upsets-live upsets-events upsets-event-flops \
	upsets-unprotected upsets-campaign upsets-seeds upsets-check
# Each step also runs on its own. The event runs and the unprotected sample
# run after the rest, with -k, so that a failing verdict of one still lets the
# other finish
upsets: upsets-flops
	@$(MAKE) --no-print-directory UPSET_FLOPS_DONE=1 upsets-protected upsets-datapath upsets-live
	@$(MAKE) --no-print-directory -k UPSET_FLOPS_DONE=1 upsets-events upsets-event-flops upsets-unprotected

# Every step of the campaign with the whole protected list in each test of
# UPSET_WHOLE_TESTS, the event steps and the unprotected sample with -k
upsets-campaign: upsets-flops
	@$(MAKE) --no-print-directory -k UPSET_FLOPS_DONE=1 UPSET_ALL=1 \
	  $(foreach case,$(UPSET_WHOLE_TESTS),upsets-whole-$(subst :,-,$(case))) upsets-datapath upsets-live upsets-events \
	  upsets-event-flops upsets-unprotected

upsets-whole-%:
	@$(MAKE) --no-print-directory UPSET_FLOPS_DONE=1 UPSET_ALL=1 UPSET_TEST=$(word 1,$(subst -, ,$*)) \
	  UPSET_SEED=$(word 2,$(subst -, ,$*)) UPSET_NAME=protected_$(subst -,_,$*) upsets-protected

upsets-protected: $(if $(UPSET_FLOPS_DONE),,upsets-flops)
	$(UPSET_RUN) --list $(UPSET_DIR)/flops.txt --build $(UPSET_DIR)/$(UPSET_NAME) --out $(UPSET_DIR)/$(UPSET_NAME).tsv \
	  $(if $(filter 1,$(UPSET_ALL)),,--sample $(UPSET_SAMPLE) --sample-seed $(UPSET_SAMPLE_SEED) --per-sim $(UPSET_PER_SIM)) \
	  $(if $(UPSET_INSTANCES),--instances '$(UPSET_INSTANCES)')
	set -o pipefail; $(PYTHON) dv/upset/write_table.py $(UPSET_DIR)/$(UPSET_NAME).tsv \
	  --listing $(UPSET_DIR)/$(UPSET_NAME)_listing.tsv | tee $(UPSET_DIR)/$(UPSET_NAME)_table.txt

# Seeds whose every table has the upset report and frame CRC fields on, for
# the tests of the campaign, after a change to the testbench's random draws
UPSET_SEED_TESTS ?= encoder_long threshold_long auto_long encoder_b_long commit_live \
	$(foreach case,$(UPSET_EVENT_TESTS),$(word 1,$(subst :, ,$(case))))
upsets-seeds: $(BUILD)
	$(PYTHON) dv/upset/pick_seeds.py $(UPSET_SEED_TESTS) --jobs $(UPSET_JOBS) --sim-cmd "$(SIM_TEMPLATE)" \
	  --build $(UPSET_DIR)/seeds

upsets-datapath: $(if $(UPSET_FLOPS_DONE),,upsets-flops)
	$(UPSET_RUN) --list $(UPSET_DIR)/datapath.txt --repeat 8 --alone --build $(UPSET_DIR)/datapath --out $(UPSET_DIR)/datapath.tsv
	set -o pipefail; $(PYTHON) dv/upset/write_table.py $(UPSET_DIR)/datapath.tsv --expect-propagated \
	  | tee $(UPSET_DIR)/datapath_table.txt

upsets-live: $(if $(UPSET_FLOPS_DONE),,upsets-flops)
	$(PYTHON) dv/upset/run_upsets.py --single --test $(UPSET_LIVE_TEST) --seed $(UPSET_LIVE_SEED) --jobs $(UPSET_JOBS) \
	  --timeout $(UPSET_TIMEOUT) \
	  --sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)" --list $(UPSET_DIR)/flops.txt \
	  --sample $(UPSET_LIVE) --sample-seed $(UPSET_SAMPLE_SEED) --build $(UPSET_DIR)/live --out $(UPSET_DIR)/live.tsv
	set -o pipefail; $(PYTHON) dv/upset/write_table.py $(UPSET_DIR)/live.tsv --listing $(UPSET_DIR)/live_listing.tsv \
	  | tee $(UPSET_DIR)/live_table.txt

# The runner's report rule on frames worked out by hand, before any simulation
upsets-check: $(BUILD)
	PYTHONPYCACHEPREFIX=$(BUILD)/pycache $(PYTHON) -m pytest -q -p no:cacheprovider --basetemp $(BUILD)/pytest-upsets \
	  dv/upset/test_reports.py

upsets-flops: upsets-check
	@mkdir -p $(UPSET_DIR)
	yosys -q -p "read_slang --keep-hierarchy -I $(RTL_INC) -f $(RTL_F) --top mt_conc; hierarchy -top mt_conc; \
	  opt_clean; delete t:\$$* t:\$$*dff* %d; write_json $(UPSET_DIR)/elab.json" > $(UPSET_DIR)/elab.log 2>&1 || { cat $(UPSET_DIR)/elab.log; exit 1; }
	$(PYTHON) dv/upset/list_flops.py --elab $(UPSET_DIR)/elab.json --out $(UPSET_DIR)/flops.txt \
	  --datapath dv/tests/cases/upset_datapath.txt --datapath-out $(UPSET_DIR)/datapath.txt \
	  --unprotected-out $(UPSET_DIR)/unprotected.txt

upsets-events: $(if $(UPSET_FLOPS_DONE),,upsets-flops)
	$(PYTHON) dv/upset/run_upsets.py --event-tests "$(UPSET_EVENT_TESTS)" --event-runs $(UPSET_EVENT_RUNS) \
	  --jobs $(UPSET_JOBS) --timeout $(UPSET_TIMEOUT) --sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)" \
	  --list $(UPSET_DIR)/flops.txt --sample-seed $(UPSET_SAMPLE_SEED) --build $(UPSET_DIR)/events --out $(UPSET_DIR)/events.tsv
	set -o pipefail; $(PYTHON) dv/upset/write_table.py $(UPSET_DIR)/events.tsv --by-test \
	  --listing $(UPSET_DIR)/events_listing.tsv | tee $(UPSET_DIR)/events_table.txt

upsets-event-flops: $(if $(UPSET_FLOPS_DONE),,upsets-flops)
	$(PYTHON) dv/upset/event_flops.py --groups $(UPSET_EVENT_FLOPS) --gap $(UPSET_EVENT_GAP) --jobs $(UPSET_JOBS) \
	  --timeout $(UPSET_TIMEOUT) --sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)" --list $(UPSET_DIR)/flops.txt \
	  --sample-seed $(UPSET_SAMPLE_SEED) --build $(UPSET_DIR)/event_flops --out $(UPSET_DIR)/event_flops.tsv
	set -o pipefail; $(PYTHON) dv/upset/write_table.py $(UPSET_DIR)/event_flops.tsv --by-test \
	  --listing $(UPSET_DIR)/event_flops_listing.tsv --runs $(UPSET_DIR)/event_flops_runs.tsv | tee $(UPSET_DIR)/event_flops_table.txt

upsets-unprotected: $(if $(UPSET_FLOPS_DONE),,upsets-flops)
	@rm -f $(UPSET_DIR)/unprotected_encoder.failed $(UPSET_DIR)/unprotected_fixed.failed
	$(PYTHON) dv/upset/run_upsets.py --datapath --records --jobs $(UPSET_JOBS) --timeout $(UPSET_TIMEOUT) \
	  --sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)" --list $(UPSET_DIR)/unprotected.txt \
	  --test threshold_long --seed 40 $(foreach flop,$(UPSET_FIXED_FLOPS),--flop '$(flop)') --at $(UPSET_FIXED_AT) \
	  --spacing $(UPSET_FIXED_SPAN) --build $(UPSET_DIR)/unprotected_fixed --out $(UPSET_DIR)/unprotected_fixed.tsv
	set -o pipefail; $(PYTHON) dv/upset/write_table.py $(UPSET_DIR)/unprotected_fixed.tsv --datapath \
	  | tee $(UPSET_DIR)/unprotected_fixed_table.txt || touch $(UPSET_DIR)/unprotected_fixed.failed
	$(UPSET_DATAPATH_RUN) --test encoder_long --seed $(UPSET_ENCODER_SEED) --spacing 12 --per-sim $(UPSET_DATAPATH_PER_SIM) \
	  --build $(UPSET_DIR)/unprotected_encoder --out $(UPSET_DIR)/unprotected_encoder.tsv
	set -o pipefail; $(PYTHON) dv/upset/write_table.py $(UPSET_DIR)/unprotected_encoder.tsv --datapath \
	  --listing $(UPSET_DIR)/unprotected_encoder_listing.tsv | tee $(UPSET_DIR)/unprotected_encoder_table.txt \
	  || touch $(UPSET_DIR)/unprotected_encoder.failed
	$(UPSET_DATAPATH_RUN) --test threshold_long --seed $(UPSET_THRESHOLD_SEED) --spacing 24 --records \
	  --per-sim $(UPSET_THRESHOLD_PER_SIM) \
	  --build $(UPSET_DIR)/unprotected_threshold --out $(UPSET_DIR)/unprotected_threshold.tsv
	set -o pipefail; $(PYTHON) dv/upset/write_table.py $(UPSET_DIR)/unprotected_threshold.tsv --datapath \
	  --listing $(UPSET_DIR)/unprotected_threshold_listing.tsv | tee $(UPSET_DIR)/unprotected_threshold_table.txt
	@test ! -e $(UPSET_DIR)/unprotected_encoder.failed
	@test ! -e $(UPSET_DIR)/unprotected_fixed.failed

# Layout, unit by unit, each from the same configuration and SDC at the
# default parameters. A unit is synthesized on its own, placed and routed by
# the stock flow at the WC and BC corners, its routed netlist proved equal to
# its RTL and its hardened copies counted again.
PNR_UNITS := mt_reset_sync mt_time_base mt_unpack_calib mt_normalizer mt_conv_engine mt_dense_quant mt_best_choice \
	mt_stc_repeater mt_threshold_sel mt_link_aligner mt_payload_buffer mt_packer mt_cfg_rad mt_pattern_gen mt_snapshot
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CONFIG := syn/config.mk
PNR_SDC := syn/unit.sdc
PNR_CORES ?= 4
PNR_JOBS ?= 2
RTL_FILES := $(filter rtl/%,$(shell cat $(RTL_F))) $(wildcard $(RTL_INC)/*.vh) $(SYN_SOURCES)
PNR_NETLIST = $(PNR_DIR)/$(1)/synth/netlist.v
PNR_RESULTS = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base

.PHONY: pnr eqcheck-pnr
.SECONDARY:

# The table covers every unit, also after a unit's synthesis, layout or check
# stopped, and the target fails on such a stop as well, so the reports of an
# earlier layout never stand in for a unit that was not laid out again.
pnr: $(BUILD)
	@mkdir -p $(PNR_DIR)
	@units=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || units=1; \
	set -o pipefail; $(PYTHON) syn/signoff.py --dir $(PNR_DIR) $(PNR_UNITS) | tee $(PNR_DIR)/signoff.txt; table=$$?; \
	[ $$units -eq 0 ] || echo "FAIL: make stopped on at least one unit (see above)"; \
	[ $$units -eq 0 ] && [ $$table -eq 0 ]

eqcheck-pnr: $(addprefix $(PNR_DIR)/,$(addsuffix /eqcheck.txt,$(PNR_UNITS)))

pnr-%: $(PNR_DIR)/%/eqcheck.txt $(PNR_DIR)/%/hardened.txt
	$(PYTHON) syn/signoff.py --dir $(PNR_DIR) $*

# Synthesis of one unit, with the layout SDC. A netlist that comes out the same
# as the last one keeps its date, so a change in another unit's RTL does not
# restart this unit's layout.
$(PNR_DIR)/%/synth/done: $(RTL_FILES) $(PNR_SDC) syn/platform.mk tools/synth.tcl
	@mkdir -p $(@D) && rm -rf $@ $(@D)/new && mkdir -p $(@D)/new
	@libs="$(call SYN_PLATFORM,WC_NLDM_LIB_FILES) $(call SYN_PLATFORM,ADDITIONAL_LIBS)"; \
	lefs="$(call SYN_PLATFORM,TECH_LEF) $(call SYN_PLATFORM,SC_LEF) $(call SYN_PLATFORM,ADDITIONAL_LEFS)"; \
	dont_use="$(call SYN_PLATFORM,DONT_USE_CELLS)"; \
	[ -n "$$libs" ] || { echo "no slow-corner Liberty files found"; exit 1; }; \
	echo "$$libs" > $(@D)/new/liberty.txt; \
	start=$$(date +%s); \
	$(call SYNTH_BLOCK,$*,$(RTL_F),$(RTL_INC),$(PNR_SDC),$(@D)/new,$$libs,$$lefs,$$dont_use,$(SYN_DEFINES),$(SYN_SOURCES)) \
	  > $(@D)/new/synth.log 2>&1 || { tail -n 30 $(@D)/new/synth.log; echo "synthesis of $* failed"; exit 1; }; \
	echo "synthesis of $* took $$(( $$(date +%s) - start )) s"
	@if cmp -s $(@D)/new/$*_net.v $(@D)/netlist.v; then \
	  echo "netlist of $* unchanged"; rm -rf $(@D)/new; \
	else \
	  rm -rf $(@D)/stages && mv $(@D)/new/stages $(@D)/stages && mv $(@D)/new/* $(@D)/ && rmdir $(@D)/new && \
	  cp $(@D)/$*_net.v $(@D)/netlist.v; \
	fi
	@date +%s > $@

$(PNR_DIR)/%/synth/netlist.v: $(PNR_DIR)/%/synth/done
	@test -f $@ || { echo "no netlist for $*: remove $< and run again"; exit 1; }

# Placement and routing. A netlist, configuration, SDC or hook whose content
# differs from the last run starts the unit's flow folder afresh; otherwise the
# flow goes on from its last finished stage. The stamp keeps its date unless
# the routed result changes, so the checks after it are not run again.
PNR_INPUTS := $(PNR_CONFIG) $(PNR_SDC) syn/signoff_report.tcl syn/hold_repair.tcl syn/macro_place.tcl tools/tools.mk

$(PNR_DIR)/%/flow/done: $(PNR_DIR)/%/synth/netlist.v $(PNR_INPUTS)
	@used=$(@D)/inputs; \
	for input in $^; do \
	  cmp -s $$input $$used/$$(basename $$input) || { echo "layout of $* starts afresh"; rm -rf $(@D); break; }; \
	done
	@mkdir -p $(@D)/inputs && cp $^ $(@D)/inputs/
	@start=$$(date +%s); \
	( $(call LAYOUT_FLOW,$*,$(call PNR_NETLIST,$*),$(PNR_CONFIG),$(@D),$(PNR_CORES),finish) ) > $(@D)/flow.log 2>&1 \
	  || { tail -n 30 $(@D)/flow.log; echo "layout of $* failed"; exit 1; }; \
	echo "layout of $* took $$(( $$(date +%s) - start )) s"
	@results=$(call PNR_RESULTS,$*); reports=$(@D)/reports/asap7/$*/base; \
	sha1sum $$results/6_final.v $$reports/6_signoff.rpt $$reports/5_route_drc.rpt > $@.new; \
	if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

# Routed netlist against the RTL of the unit, checked again on any change of
# the RTL or the check, also when the netlist came out the same
$(PNR_DIR)/%/eqcheck.txt: $(PNR_DIR)/%/flow/done $(RTL_FILES) tools/eqcheck.sh
	@rm -f $@
	set -o pipefail; $(call EQ_CHECK,$*,$(PNR_DIR)/$*/eqcheck,$(call PNR_RESULTS,$*)/6_final.v,$(PNR_DIR)/$*/synth/stages,$(RTL_INC),$(SYN_DEFINES),$(SYN_SOURCES),$(RTL_F)) \
	  $$(cat $(PNR_DIR)/$*/synth/liberty.txt) | tee $@.part
	@mv $@.part $@

# Three flops per RTL bit in every hardened cell of the routed netlist
$(PNR_DIR)/%/hardened.txt: $(PNR_DIR)/%/flow/done $(RTL_FILES) syn/count_hardened.py
	@rm -f $@
	yosys -q -p "read_slang --keep-hierarchy -I $(RTL_INC) -f $(RTL_F) --top $*; hierarchy -top $*; \
	  memory_collect; delete t:\$$* t:\$$mem_v2 %d; write_json $(PNR_DIR)/$*/elab.json" > $(PNR_DIR)/$*/elab.log 2>&1 \
	  || { cat $(PNR_DIR)/$*/elab.log; exit 1; }
	set -o pipefail; $(PYTHON) syn/count_hardened.py --top $* --elab $(PNR_DIR)/$*/elab.json --flat \
	  --netlist $(call PNR_RESULTS,$*)/6_final.v --lib $$(cat $(PNR_DIR)/$*/synth/liberty.txt) | tee $@.part
	@mv $@.part $@
