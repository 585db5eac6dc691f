# Gascoyne-FH build, lint and test entry points.
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := gfh_top
RTL_F := rtl/gfh.f
export TMPDIR ?= /tmp

VERILATOR ?= verilator
# C++ optimization of the per-cycle code of simulation builds. Start-up code stays at -O0, and the
# simulator runtime is always -O2, so that every build of a run shares one compile of it. Functions
# are split at 1,000 statements because GCC takes four times as long on the unsplit ones at -O2.
SIM_OPT ?= -O2
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --build-jobs $(JOBS) --output-split-cfuncs 1000 \
	-CFLAGS -std=c11 $(if $(SIM_OPT),-MAKEFLAGS "OPT_FAST=$(SIM_OPT) OPT_GLOBAL=-O2") \
	-Idv/model $(SIM_EXTRA)

# COMPILER CACHE
# Every Verilator build of every target goes through one ccache in the build folder, which the
# generated makefiles read from OBJCACHE. Paths are hashed relative to the clone, so that the mutant
# copies hit on the files that their fault leaves unchanged.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif
MODEL_C := $(wildcard dv/model/*.c)
MODEL_SV := dv/model/gfh_model_pkg.sv
UNIT_TESTS := $(notdir $(wildcard dv/unit/*))

.PHONY: all ci lint elab test sim-build numerics full-load coverage clean

all: lint elab test

# LINT
# The full size and the reduced sizes of the layout runs
lint:
	$(VERILATOR) --lint-only -Wall -F $(RTL_F) rtl/lint.vlt --top-module $(TOP)
	slang -F $(RTL_F) --top $(TOP) -q
	$(VERILATOR) --lint-only -Wall -DGFH_LAYOUT_REDUCED -F $(RTL_F) rtl/lint.vlt --top-module $(TOP)
	slang -F $(RTL_F) --top $(TOP) -q -D GFH_LAYOUT_REDUCED

# ELABORATION CHECKS
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# SIMULATION BUILDS
TOP_DEPS := $(shell cat $(RTL_F) >/dev/null; find rtl dv/tb dv/model -name '*.sv' -o -name '*.c' -o -name '*.h' -o -name '*.f')
TOP_SOURCES := -F $(RTL_F) $(MODEL_SV) $(wildcard dv/tb/*_pkg.sv) \
	$(filter-out $(wildcard dv/tb/*_pkg.sv),$(wildcard dv/tb/*.sv)) $(MODEL_C) --top-module tb_top

$(BUILD)/top/Vtb_top: $(TOP_DEPS)
	mkdir -p $(BUILD)/top
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/top -o Vtb_top $(TOP_SOURCES)

# The top level at the reduced layout sizes, with the C model at the same sizes, at -O1 to keep the
# build short
REDUCED_FLAGS := $(subst OPT_FAST=$(SIM_OPT),OPT_FAST=-O1,$(SIM_FLAGS)) +define+GFH_LAYOUT_REDUCED \
	-CFLAGS -DGFH_LAYOUT_REDUCED
$(BUILD)/top_reduced/Vtb_top: $(TOP_DEPS)
	mkdir -p $(BUILD)/top_reduced
	$(VERILATOR) $(REDUCED_FLAGS) -Mdir $(BUILD)/top_reduced -o Vtb_top $(TOP_SOURCES)

$(BUILD)/unit/%/Vtb: $(shell find rtl dv/unit dv/model -name '*.sv' -o -name '*.c' -o -name '*.h' -o -name '*.f')
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/unit/$* -o Vtb -F $(RTL_F) $(MODEL_SV) \
		$(wildcard dv/unit/$*/*.sv) $(MODEL_C) --top-module tb_$*

sim-build: $(BUILD)/top/Vtb_top $(foreach u,$(UNIT_TESTS),$(BUILD)/unit/$(u)/Vtb)

# TESTS
# The unit testbenches, the register check and the reduced top level build beside the top level,
# three builds at a time, so that the 40-slot run starts sooner.
test:
	$(MAKE) -j 3 sim-build regs-build $(BUILD)/top_reduced/Vtb_top
	dv/run_tests.sh $(BUILD) $(JOBS)

.PHONY: regs-build
regs-build:
	$(MAKE) -C dv/regs BUILD=$(abspath $(BUILD))/regs $(abspath $(BUILD))/regs/gfh_regs_tb
	$(MAKE) -C dv/regs BUILD=$(abspath $(BUILD))/regs_reduced DEFINES=-DGFH_LAYOUT_REDUCED \
		$(abspath $(BUILD))/regs_reduced/gfh_regs_tb

# Numerical accuracy target of the C model against NumPy
numerics:
	python3 dv/model/numerics.py

# The 40-slot full-load run of both carriers and directions alone, which make test also runs
full-load: $(BUILD)/top/Vtb_top
	$(BUILD)/top/Vtb_top +test=full_load +seed=46 +verilator+rand+reset+2 +verilator+seed+46

# One-line RTL faults of dv/mutants/mutants.tsv, each built on a copy of the RTL and run against its test.
# A fault that changes the design's main header misses the compiler cache in every file, so the
# mutant builds take -O1, which compiles about three times faster than -O2.
MUTANT_FLAGS := $(subst OPT_FAST=$(SIM_OPT),OPT_FAST=-O1,$(SIM_FLAGS))
.PHONY: mutants
mutants:
	dv/mutants/run.sh $(BUILD)/mutants $(JOBS) $(MUTANT_FLAGS)

# Line, branch and cover-point coverage of every unit and top-level test, in a build of its own at
# -O1 to keep that build short. The unit testbenches build beside the top level, three builds at a
# time, because one unit build keeps few cores busy.
COV_FLAGS := --coverage-line --coverage-user +define+GFH_COVERAGE
coverage:
	$(MAKE) -j 3 BUILD=$(BUILD)/coverage SIM_OPT=-O1 SIM_EXTRA="$(COV_FLAGS)" sim-build
	rm -rf $(BUILD)/coverage/data
	mkdir -p $(BUILD)/coverage/data
	status=0; \
	COVERAGE_DIR=$(abspath $(BUILD))/coverage/data dv/run_tests.sh $(BUILD)/coverage $(JOBS) || status=1; \
	python3 dv/coverage_report.py --data $(BUILD)/coverage/data --out $(BUILD)/coverage/report || status=1; \
	exit $$status

# SymbiYosys proofs of formal/*.sby at small sizes, every task run even after a failure
FORMAL_JOBS := jb_bitmap shaper_bound egr_seq
.PHONY: formal
formal:
	mkdir -p $(BUILD)/formal
	status=0; \
	for job in $(FORMAL_JOBS); do \
		(cd formal && sby -f -j 2 --prefix $(abspath $(BUILD))/formal/$$job $$job.sby) || status=1; \
	done; \
	exit $$status

# CI
# The six CI targets run side by side, each as it runs alone and each to its end, and a failure of any
# fails ci. Test, lint, elab and formal start at once at the normal priority. The last three are short
# and end while test builds. Coverage and the mutants run beside each other at the lowest priority on
# the cores that the others leave idle, so they do not slow down the 40-slot run that test starts
# first. The output of each target is printed in one block when it ends, and the verdict of every
# target at the end.
CI_TARGETS := test lint elab formal coverage mutants
ci:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/ci.txt
	$(MAKE) -k -j 5 --output-sync=recurse ci-test ci-lint ci-elab ci-formal ci-background; \
	status=$$?; cat $(BUILD)/ci.txt; exit $$status

.PHONY: ci-background $(addprefix ci-,$(CI_TARGETS))
ci-background:
	nice -n 19 $(MAKE) -k -j 2 ci-coverage ci-mutants

$(addprefix ci-,$(CI_TARGETS)): ci-%:
	@echo "make $*"
	@if $(MAKE) -j 1 $*; then echo "PASS make $*" >>$(BUILD)/ci.txt; \
	else echo "FAIL make $*" | tee -a $(BUILD)/ci.txt; exit 1; fi

# Synthesis and timing of every unit on ASAP7, outside CI
.PHONY: synth
synth:
	$(MAKE) -j 2 -f syn/synth.mk BUILD=$(BUILD)

# Timing of the paths between units, on the unit netlists linked under the top level, outside CI
.PHONY: sta-top
sta-top:
	$(MAKE) -j 2 -f syn/synth.mk BUILD=$(BUILD) sta-top

# One top-level test and the X check from reset on the netlists of make synth, outside CI. Each
# hierarchical block of the netlist build takes about 3 GB, so two run at a time by default.
GATE_JOBS ?= 2
.PHONY: gate
gate:
	$(MAKE) -k -f syn/gate.mk BUILD=$(BUILD) JOBS=$(GATE_JOBS)

# Layout of every unit on ASAP7, two at a time, outside CI
.PHONY: pnr
pnr:
	$(MAKE) -j 2 -f syn/pnr.mk BUILD=$(BUILD) pnr

clean:
	rm -rf $(BUILD)
