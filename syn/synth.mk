BUILD ?= build
SYNTH_DIR := $(abspath $(BUILD))/synth
FLOW_HOME ?= $(error FLOW_HOME must point to the OpenROAD flow directory)
export TMPDIR ?= /tmp

SYNTH_UNITS ?= gfh_time_base gfh_csr gfh_ingress gfh_bfp_decomp gfh_sect_table \
	gfh_sect_table_dl gfh_dl_jb gfh_weight_store gfh_weight_store_ul gfh_dl_beamformer \
	gfh_ul_combiner gfh_playout gfh_ul_capture gfh_tx_sched gfh_egress

SYNTH_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.f') syn/config.mk syn/constraint.sdc \
	syn/sta.tcl
orfs = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
	GFH_UNIT=$(1) WORK_HOME=$(SYNTH_DIR)/$(1) NUM_CORES=1
netlist = $(SYNTH_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
SUMMARIES := $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/$(unit)/summary.txt)

.PHONY: synth sta-top
synth: $(SUMMARIES)
	cat $^ > $(SYNTH_DIR)/summary.txt
	cat $(SYNTH_DIR)/summary.txt

# ONE UNIT
$(SYNTH_DIR)/%/summary.txt: $(SYNTH_SOURCES) syn/crossing.tcl
	mkdir -p $(SYNTH_DIR)/$*
	$(call orfs,$*) clean_synth > $(SYNTH_DIR)/$*/flow.log 2>&1
	$(call orfs,$*) synth >> $(SYNTH_DIR)/$*/flow.log 2>&1
	$(call orfs,$*) run RUN_SCRIPT=$(abspath syn/sta.tcl) >> $(SYNTH_DIR)/$*/flow.log 2>&1
	{ grep -E '^ +[0-9]+ +[0-9.E+]+ +cells$$' $(SYNTH_DIR)/$*/reports/asap7/$*/base/synth_stat.txt \
		| sed 's/^ */$* /'; \
	  awk '/fake/ { n += $$1 } END { print "$* " n + 0 " macros" }' \
		$(SYNTH_DIR)/$*/reports/asap7/$*/base/synth_stat.txt; \
	  sed 's/^/$* /' $(SYNTH_DIR)/$*/reports/asap7/$*/base/synth_timing.txt; } > $@

# TOP LEVEL
# The glue run keeps every unit as a black box. The unit netlists of the runs above are linked under
# it, and the runs of a second parameterization are renamed to the name of their run.
TOP_DIR := $(SYNTH_DIR)/gfh_top_glue
TOP_VARIANTS := gfh_sect_table_dl gfh_weight_store_ul
TOP_NETLISTS := $(TOP_DIR)/gfh_top.v $(foreach unit,$(TOP_VARIANTS),$(TOP_DIR)/$(unit).v) \
	$(foreach unit,$(filter-out $(TOP_VARIANTS),$(SYNTH_UNITS)),$(call netlist,$(unit)))

$(call netlist,gfh_top_glue): $(SYNTH_SOURCES)
	mkdir -p $(TOP_DIR)
	$(call orfs,gfh_top_glue) clean_synth > $(TOP_DIR)/flow.log 2>&1
	$(call orfs,gfh_top_glue) $@ >> $(TOP_DIR)/flow.log 2>&1

# The netlist reader of OpenSTA takes no parameter lists on instances.
BOX_PARAMS := \#\((?:[^()]|\([^()]*\))*\)

sta-top: $(SUMMARIES) $(call netlist,gfh_top_glue)
	perl -0p -e 's/gfh_sect_table $(BOX_PARAMS)(\s*u_dl_sect_table \()/gfh_sect_table_dl$$1/;' \
		-e 's/gfh_weight_store $(BOX_PARAMS)(\s*u_ul_weights \()/gfh_weight_store_ul$$1/;' \
		-e 's/(gfh_\w+) $(BOX_PARAMS)(\s*u_\w+ \()/$$1$$2/g' \
		$(call netlist,gfh_top_glue) > $(TOP_DIR)/gfh_top.v
	for unit in $(TOP_VARIANTS); do \
		sed "s/^module \w*(/module $$unit(/" $(SYNTH_DIR)/$$unit/results/asap7/$$unit/base/1_2_yosys.v \
			> $(TOP_DIR)/$$unit.v; \
	done
	GFH_NETLISTS="$(TOP_NETLISTS)" $(call orfs,gfh_top_glue) run \
		RUN_SCRIPT=$(abspath syn/sta_top.tcl) > $(TOP_DIR)/sta.log 2>&1
	cat $(TOP_DIR)/reports/asap7/gfh_top_glue/base/top_timing.txt
