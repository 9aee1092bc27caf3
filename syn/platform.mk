# ASAP7 cell views for synthesis, read from the platform's own settings so the
# library list follows the flow: make -f syn/platform.mk print-VARIABLE
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
CORNER := WC

# Register-file macro behind mt_ram_1r1w (payload buffer) and SRAM macro behind
# mt_ram_1rw (pattern memory). Their Liberty files have one view only (TT,
# 0.7 V, 25 C), which we also use at the WC corner.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
MACRO_CELLS = $(basename $(notdir $(ADDITIONAL_LIBS)))

include $(PLATFORM_DIR)/config.mk

# Cell models for simulating the netlist: the RVT libraries synthesis maps to,
# and empty modules for the physical-only cells
CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v

print-%:
	@echo $($*)
