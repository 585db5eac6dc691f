# Netlists are taken as make synth left them, and the glue is synthesized only when it is missing.
override SYNTH_SOURCES :=
include syn/synth.mk
.DEFAULT_GOAL := gate

GATE_DIR := $(abspath $(BUILD))/gate
GATE_TESTS ?= dl_basic ul_basic
JOBS ?= 2

# CELLS AND MACROS
# Verilator takes no UDP tables, so its flops come from a model of our own. Icarus takes the
# sequential cells of the PDK as they are.
CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
COMB_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(CELL_DIR)/*RVT*.v))
SEQ_CELLS = $(wildcard $(CELL_DIR)/*SEQ_RVT*.v) $(CELL_DIR)/empty.v
MACRO_MODELS := dv/gate/asap7_fakeram.v

# NETLISTS
# The glue of gfh_top keeps the units as black boxes with parameter lists, which the unit netlists
# do not take. The second parameterizations are renamed as in sta-top.
NET_UNITS := $(filter-out $(TOP_VARIANTS),$(SYNTH_UNITS))
GATE_NETLISTS := $(GATE_DIR)/net/gfh_top.v $(foreach unit,$(TOP_VARIANTS),$(GATE_DIR)/net/$(unit).v) \
	$(foreach unit,$(NET_UNITS),$(call netlist,$(unit)))

GLUE_NETLIST := $(call netlist,gfh_top_glue)

$(GATE_DIR)/net/gfh_top.v: $(GLUE_NETLIST)
	mkdir -p $(dir $@)
	perl -0p -e 's/gfh_sect_table $(BOX_PARAMS)(\s*u_dl_sect_table \()/gfh_sect_table_dl$$1/;' \
		-e 's/gfh_weight_store $(BOX_PARAMS)(\s*u_ul_weights \()/gfh_weight_store_ul$$1/;' \
		-e 's/(gfh_\w+) $(BOX_PARAMS)(\s*u_\w+ \()/$$1$$2/g' \
		$(GLUE_NETLIST) > $@

$(foreach unit,$(TOP_VARIANTS),$(eval $(GATE_DIR)/net/$(unit).v: $(call netlist,$(unit))))
$(foreach unit,$(TOP_VARIANTS),$(GATE_DIR)/net/$(unit).v):
	mkdir -p $(dir $@)
	sed "s/^module \w*(/module $(basename $(notdir $@))(/" $< > $@

$(foreach unit,$(SYNTH_UNITS),$(call netlist,$(unit))):
	@echo "$@ is missing: run make synth first" >&2
	@exit 1

# TOP-LEVEL TEST ON THE NETLIST
# Verilator could not inline several unit netlists in one build here, so each netlist is verilated
# on its own as a hierarchical block. With GATE_WHOLE = 1 the glue netlist of gfh_top and every unit
# netlist replace the RTL. Otherwise the units of GATE_UNITS run as netlists under the RTL top. The
# coverage module of the testbench looks into the RTL hierarchy and is left out.
GATE_WHOLE ?= 0
GATE_UNITS ?= gfh_time_base gfh_csr gfh_ingress gfh_bfp_decomp gfh_dl_beamformer gfh_ul_combiner \
	gfh_playout gfh_egress gfh_tx_sched
empty :=
space := $(empty) $(empty)
RTL_LISTS := $(addprefix rtl/,$(filter-out -F,$(shell cat rtl/gfh.f)))
RTL_FILES := $(foreach list,$(RTL_LISTS),$(addprefix $(dir $(list)),$(shell cat $(list))))
ifeq ($(GATE_WHOLE),1)
GATE_BLOCKS := $(SYNTH_UNITS)
GATE_DUT := $(filter %_pkg.sv,$(RTL_FILES)) $(GATE_NETLISTS)
else
GATE_BLOCKS := $(GATE_UNITS)
GATE_VARIANTS := $(filter $(TOP_VARIANTS),$(GATE_UNITS))
UNIT_RTL := $(shell grep -l -E '^module ($(subst $(space),|,$(strip $(GATE_UNITS))))\b' $(RTL_FILES))
GATE_DUT := $(filter-out $(UNIT_RTL),$(RTL_FILES)) \
	$(foreach unit,$(filter-out $(GATE_VARIANTS),$(GATE_UNITS)),$(call netlist,$(unit))) \
	$(foreach unit,$(GATE_VARIANTS),$(GATE_DIR)/net/$(unit).v)
endif

# PARAMETERIZED UNITS
# Both instances of the section table, or of the weight store, must be netlists together, because
# the RTL and the netlist of the first run share one module name. The top is then copied with their
# parameter lists removed and the instance of the second run renamed, as in the glue netlist.
variant_base = $(patsubst %_dl,%,$(patsubst %_ul,%,$(1)))
VARIANT_INSTANCE_gfh_sect_table_dl := u_dl_sect_table
VARIANT_INSTANCE_gfh_weight_store_ul := u_ul_weights
variant_edits = -e 's/$(call variant_base,$(1)) $(BOX_PARAMS)(\s*$(VARIANT_INSTANCE_$(1)) \()/$(1)$$1/;' \
	-e 's/($(call variant_base,$(1))) $(BOX_PARAMS)(\s*u_\w+ \()/$$1$$2/;'
$(foreach unit,$(TOP_VARIANTS),$(if $(filter 1,$(words $(filter $(unit) $(call variant_base,$(unit)),\
	$(GATE_UNITS)))),$(error $(unit) and $(call variant_base,$(unit)) must be netlists together)))

ifneq ($(GATE_VARIANTS),)
TOP_RTL := $(filter %/gfh_top.sv,$(GATE_DUT))
GATE_DUT := $(filter-out $(TOP_RTL),$(GATE_DUT)) $(GATE_DIR)/top/gfh_top.sv

$(GATE_DIR)/top/gfh_top.sv: $(TOP_RTL) FORCE
	mkdir -p $(dir $@)
	perl -0p $(foreach unit,$(GATE_VARIANTS),$(call variant_edits,$(unit))) $(TOP_RTL) > $@.new
	cmp -s $@.new $@ || mv $@.new $@
endif

GATE_TB := dv/model/gfh_model_pkg.sv $(wildcard dv/tb/*_pkg.sv) \
	$(filter-out $(wildcard dv/tb/*_pkg.sv) dv/tb/gfh_tb_cover.sv,$(wildcard dv/tb/*.sv))
GATE_FLAGS := --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	--timescale 1ps/1ps --x-assign unique --x-initial unique --build-jobs $(JOBS) --hierarchical \
	--output-split-cfuncs 1000 -CFLAGS -std=c11 -Idv/model
GATE_OPT := OPT_FAST=-O1 OPT_GLOBAL=-O1

$(GATE_DIR)/top/hier.vlt: FORCE
	mkdir -p $(dir $@)
	{ echo '`verilator_config'; \
	  $(foreach unit,$(GATE_BLOCKS),echo 'hier_block -module "$(unit)"';) } > $@.new
	cmp -s $@.new $@ || mv $@.new $@

# Verilator gives the wrapper and the makefile of a block as two targets of one rule, so a parallel
# make verilates the block twice and compiles it while the second run rewrites it. The first call
# therefore only writes the hierarchy makefile (MAKE=true), whose rules then get grouped targets.
$(GATE_DIR)/top/Vtb_gate: $(GATE_DUT) $(GATE_TB) $(MACRO_MODELS) dv/gate/asap7_dff.v \
		$(GATE_DIR)/top/hier.vlt
	MAKE=true verilator $(GATE_FLAGS) -Mdir $(GATE_DIR)/top -o Vtb_gate $(GATE_DIR)/top/hier.vlt \
		$(filter %_pkg.sv,$(GATE_DUT)) $(GATE_TB) $(filter-out %_pkg.sv,$(GATE_DUT)) \
		$(wildcard dv/model/*.c) $(COMB_CELLS) dv/gate/asap7_dff.v $(MACRO_MODELS) \
		--top-module tb_top > $(GATE_DIR)/top/build.log 2>&1
	sed -i -E 's/^(\S+\.sv \S+\.mk):/\1 \&:/' $(GATE_DIR)/top/Vtb_top_hier.mk
	/usr/bin/time -v -o $(GATE_DIR)/top/build_time.txt \
		$(MAKE) -j $(JOBS) -C $(GATE_DIR)/top -f Vtb_top_hier.mk hier_build $(GATE_OPT) \
		>> $(GATE_DIR)/top/build.log 2>&1

.PHONY: gate gate-test gate-xcheck FORCE $(addprefix gate-test-,$(GATE_TESTS))
gate: gate-test gate-xcheck

gate-test: $(addprefix gate-test-,$(GATE_TESTS))

$(addprefix gate-test-,$(GATE_TESTS)): gate-test-%: $(GATE_DIR)/top/Vtb_gate
	seed=$$(awk '$$1 == "$*" { print $$2 }' dv/tb/tests.list); \
	/usr/bin/time -v -o $(GATE_DIR)/top/$*_time.txt \
		$< +test=$* +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
		> $(GATE_DIR)/top/$*.log 2>&1; \
	tail -5 $(GATE_DIR)/top/$*.log; \
	grep -q '^PASS $*$$' $(GATE_DIR)/top/$*.log

# X CHECK IN ICARUS
# Every flop and macro word starts at X. A failing output is listed by name.
$(GATE_DIR)/xcheck/xcheck.vvp: $(GATE_NETLISTS) $(MACRO_MODELS) dv/gate/tb_gate_xcheck.v
	mkdir -p $(dir $@)
	/usr/bin/time -v -o $(GATE_DIR)/xcheck/build_time.txt \
		iverilog -g2012 -o $@ -s tb_gate_xcheck dv/gate/tb_gate_xcheck.v $(GATE_NETLISTS) \
		$(COMB_CELLS) $(SEQ_CELLS) $(MACRO_MODELS) > $(GATE_DIR)/xcheck/build.log 2>&1

gate-xcheck: $(GATE_DIR)/xcheck/xcheck.vvp
	/usr/bin/time -v -o $(GATE_DIR)/xcheck/run_time.txt vvp -n $< > $(GATE_DIR)/xcheck/run.log 2>&1; \
	cat $(GATE_DIR)/xcheck/run.log; \
	grep -q '^PASS xcheck$$' $(GATE_DIR)/xcheck/run.log
