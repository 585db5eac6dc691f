# Gascoyne-FH build, lint and test entry points.
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := gfh_top
RTL_F := rtl/gfh.f
export TMPDIR ?= /tmp

VERILATOR ?= verilator
# C++ optimization of simulation builds: -O1 keeps CI builds short, the full-load run uses -O2
SIM_OPT ?= -O1
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --build-jobs $(JOBS) \
	-CFLAGS "$(SIM_OPT) -std=c11" -Idv/model
MODEL_C := $(wildcard dv/model/*.c)
MODEL_SV := dv/model/gfh_model_pkg.sv
UNIT_TESTS := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint elab test sim-build numerics full-load clean

all: lint elab test

# LINT
lint:
	$(VERILATOR) --lint-only -Wall -F $(RTL_F) rtl/lint.vlt --top-module $(TOP)
	slang -F $(RTL_F) --top $(TOP) -q

# ELABORATION CHECKS
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# SIMULATION BUILDS
$(BUILD)/top/Vtb_top: $(shell cat $(RTL_F) >/dev/null; find rtl dv/tb dv/model -name '*.sv' -o -name '*.c' -o -name '*.h' -o -name '*.f')
	mkdir -p $(BUILD)/top
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/top -o Vtb_top -F $(RTL_F) $(MODEL_SV) \
		$(wildcard dv/tb/*_pkg.sv) $(filter-out $(wildcard dv/tb/*_pkg.sv),$(wildcard dv/tb/*.sv)) \
		$(MODEL_C) --top-module tb_top

$(BUILD)/unit/%/Vtb: $(shell find rtl dv/unit dv/model -name '*.sv' -o -name '*.c' -o -name '*.h' -o -name '*.f')
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/unit/$* -o Vtb -F $(RTL_F) $(MODEL_SV) \
		$(wildcard dv/unit/$*/*.sv) $(MODEL_C) --top-module tb_$*

sim-build: $(BUILD)/top/Vtb_top $(foreach u,$(UNIT_TESTS),$(BUILD)/unit/$(u)/Vtb)

# TESTS
test: sim-build
	$(MAKE) -C dv/regs BUILD=$(abspath $(BUILD))/regs $(abspath $(BUILD))/regs/gfh_regs_tb
	dv/run_tests.sh $(BUILD) $(JOBS)

# Numerical accuracy target of the C model against NumPy
numerics:
	python3 dv/model/numerics.py

# The 40-slot full-load run of both carriers and directions, outside CI
full-load:
	$(MAKE) BUILD=$(BUILD)/fast SIM_OPT=-O2 $(BUILD)/fast/top/Vtb_top
	$(BUILD)/fast/top/Vtb_top +test=full_load +seed=46 +verilator+rand+reset+2 +verilator+seed+46

# Synthesis and timing of every unit on ASAP7, outside CI
.PHONY: synth
synth:
	$(MAKE) -j 2 -f syn/synth.mk BUILD=$(BUILD)

clean:
	rm -rf $(BUILD)
