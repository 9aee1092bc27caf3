# ASAP7 cell views for synthesis, read from the platform's own settings so the
# library list follows the flow: make -f syn/platform.mk print-VARIABLE
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
CORNER := WC
include $(PLATFORM_DIR)/config.mk

print-%:
	@echo $($*)
