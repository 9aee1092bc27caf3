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

BLOCK_TESTS := tb_mt_dice_bit tb_mt_tmr_reg tb_mt_sync tb_mt_reset_sync tb_mt_ram_1r1w
UNIT_TESTS := tb_mt_time_base tb_mt_link_aligner tb_mt_unpack_calib tb_mt_normalizer tb_mt_conv_engine tb_mt_dense_quant tb_mt_packer tb_mt_cfg_rad
TOP_TESTS := zero_sum max_code encoder_long link_loss crossing_reset_off_wrap commit_live \
	bad_table target_3564 cancel write_in_window strobe_missing strobe_off_phase strobe_doubled \
	relock out_link_reset fcmd_invalid reset_mid_traffic tag_offset counters params
# Run in Verilator as well, for the line and branch coverage build
VERILATOR_TOP_TESTS := encoder_long
VERILATOR_UNIT_TESTS := tb_mt_cfg_rad
# Deliberate bugs in a copy of rtl/ that a bound assertion must catch
PLANTED_BUGS := token_before_lock commit_stays_armed
# Tests that fail today; each is listed in the README's known issues
KNOWN_FAIL :=

# Verilator builds of the testbenches. The generated C++ of the configuration
# bank needs clang++, which compiles it in a fraction of the memory of g++.
# Each C++ file is compiled on its own (--output-groups 0), because the default
# groups put several of tb_mt_cfg_rad's largest files into one compiler run.
VERILATOR_CXX := $(firstword $(foreach c,clang++ clang++-19 clang++-14,$(shell command -v $(c) 2>/dev/null)))
VERILATOR_SIM = verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH --x-assign unique --x-initial unique \
	-j 4 --output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 $(if $(VERILATOR_CXX),CXX=$(VERILATOR_CXX) LINK=$(VERILATOR_CXX) CFG_CXXFLAGS_COROUTINES=-std=gnu++20)"
VERILATOR_RUN = +verilator+seed+1 +verilator+rand+reset+2

.PHONY: all lint test elab clean test-blocks test-units test-aligner test-model test-top test-header summary \
	test-verilator test-planted verilator-all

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

# One line per test in $(RESULTS): PASS or FAIL and the name
define record
	@if ( $(2) ) > $(BUILD)/$(1).log 2>&1 && grep -q "^PASS" $(BUILD)/$(1).log; then \
	  echo "PASS $(1)" | tee -a $(RESULTS); \
	else \
	  echo "FAIL $(1) (log: $(BUILD)/$(1).log)" | tee -a $(RESULTS); tail -n 20 $(BUILD)/$(1).log; \
	fi
endef

test: $(BUILD)
	@rm -f $(RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) test-verilator test-header test-model test-blocks test-units test-aligner \
	  test-top test-planted
	@$(MAKE) --no-print-directory summary

test-header: $(BUILD)
	$(call record,register_header,$(PYTHON) dv/tests/check_regs_header.py)

test-model: $(BUILD)
	$(call record,model,PYTHONPYCACHEPREFIX=$(BUILD)/pycache $(PYTHON) -m pytest -q -p no:cacheprovider --basetemp $(BUILD)/pytest dv/model/tests && echo PASS model)

test-aligner: $(BUILD)
	$(call record,tb_aligner,$(SIM_RUN) $(call SIM_INCDIR,$(RTL_INC)) -f dv/tb/aligner/tb_aligner.f $(call SIM_TOP,tb_aligner) $(call SIM_SEED,1))

test-blocks: $(addprefix block-,$(BLOCK_TESTS))
test-units: $(addprefix unit-,$(UNIT_TESTS))
# The same test at the ends of the parameter ranges
TOP_PARAM_RUNS := 4,14 14,24

test-top: $(addprefix top-,$(TOP_TESTS)) $(addprefix params-,$(TOP_PARAM_RUNS))

block-%: $(BUILD)
	$(call record,$*,$(SIM_RUN) -f dv/tb/blocks/$*.f $(call SIM_TOP,$*) $(call SIM_SEED,1))

unit-%: $(BUILD)
	$(call record,$*,$(SIM_RUN) $(call SIM_INCDIR,$(RTL_INC)) -f dv/tb/units/$*.f $(call SIM_TOP,$*) $(call SIM_SEED,1))

params-%: $(BUILD)
	$(call record,top_params_$(subst $(comma),_,$*),$(PYTHON) dv/run_top_test.py --test params --seed 1 --build $(BUILD)/top_params_$(subst $(comma),_,$*) --max-links $(word 1,$(subst $(comma), ,$*)) --acc-w $(word 2,$(subst $(comma), ,$*)) --sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)" --timeout 1800)

top-%: $(BUILD)
	$(call record,top_$*,$(PYTHON) dv/run_top_test.py --test $* --seed 1 --build $(BUILD)/top --sim-cmd "$(SIM_TEMPLATE)" --sim-dut-opts "$(SIM_DUT_RANDOM)" --timeout 1800)

# Verilator runs, named *_verilator in $(RESULTS)
test-verilator: $(addprefix vtop-,$(VERILATOR_TOP_TESTS)) $(addprefix vunit-,$(VERILATOR_UNIT_TESTS))

vtop-%: $(BUILD)
	$(call record,top_$*_verilator,$(PYTHON) dv/run_top_test.py --test $* --seed 1 --sim verilator --build $(BUILD)/top_verilator --timeout 1800)

verilator_tb = $(call record,$(1)_verilator,mkdir -p $(BUILD)/verilator/$(1) && $(VERILATOR_SIM) -I$(RTL_INC) \
	-f dv/tb/$(2)/$(1).f --top-module $(1) -Mdir $(BUILD)/verilator/$(1) && $(BUILD)/verilator/$(1)/V$(1) $(VERILATOR_RUN))

vunit-%: $(BUILD)
	$(call verilator_tb,$*,units)

vblock-%: $(BUILD)
	$(call verilator_tb,$*,blocks)

valigner-%: $(BUILD)
	$(call verilator_tb,$*,aligner)

# Every unit, block and aligner testbench in Verilator (not part of make test)
verilator-all: $(BUILD)
	@rm -f $(RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix vblock-,$(BLOCK_TESTS)) $(addprefix vunit-,$(UNIT_TESTS)) valigner-tb_aligner
	@$(MAKE) --no-print-directory summary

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
