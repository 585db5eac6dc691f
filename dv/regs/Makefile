# Register header check: include/gfh_regs.h against gfh_pkg and the reset state of the CSR block.
ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/regs
VERILATOR ?= verilator
# Build defines, such as -DGFH_LAYOUT_REDUCED
DEFINES ?=
RTL_F := $(ROOT)/rtl/common/common.f $(ROOT)/rtl/time/time.f $(ROOT)/rtl/csr/csr.f
SOURCES := $(CURDIR)/gfh_regs_tb.sv $(CURDIR)/gfh_regs_dpi.c

.PHONY: run

run: $(BUILD)/gfh_regs_tb
	$(BUILD)/gfh_regs_tb

$(BUILD)/gfh_regs_tb: $(SOURCES) $(ROOT)/include/gfh_regs.h $(RTL_F) $(shell find $(ROOT)/rtl/common $(ROOT)/rtl/time $(ROOT)/rtl/csr -name '*.sv')
	$(VERILATOR) --binary --timing -Wno-fatal --build-jobs 2 -Mdir $(BUILD) -o gfh_regs_tb $(DEFINES) \
		-CFLAGS -I$(ROOT)/include $(foreach f,$(RTL_F),-F $(f)) $(SOURCES) --top-module gfh_regs_tb
