BUILD ?= build
SYNTH_DIR := $(abspath $(BUILD))/synth
FLOW_HOME ?= $(error FLOW_HOME must point to the OpenROAD flow directory)
export TMPDIR ?= /tmp

SYNTH_UNITS ?= gfh_time_base gfh_csr gfh_ingress gfh_bfp_decomp gfh_sect_table gfh_dl_jb \
	gfh_weight_store gfh_dl_beamformer gfh_ul_combiner gfh_playout gfh_ul_capture gfh_tx_sched \
	gfh_egress

SYNTH_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.f') syn/config.mk syn/constraint.sdc \
	syn/sta.tcl
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
	GFH_UNIT=$* WORK_HOME=$(SYNTH_DIR)/$* NUM_CORES=1

.PHONY: synth
synth: $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/$(unit)/summary.txt)
	cat $^ > $(SYNTH_DIR)/summary.txt
	cat $(SYNTH_DIR)/summary.txt

# ONE UNIT
$(SYNTH_DIR)/%/summary.txt: $(SYNTH_SOURCES)
	mkdir -p $(SYNTH_DIR)/$*
	$(ORFS) clean_synth > $(SYNTH_DIR)/$*/flow.log 2>&1
	$(ORFS) synth >> $(SYNTH_DIR)/$*/flow.log 2>&1
	$(ORFS) run RUN_SCRIPT=$(abspath syn/sta.tcl) >> $(SYNTH_DIR)/$*/flow.log 2>&1
	{ grep -E '^ +[0-9]+ +[0-9.E+]+ +cells$$' $(SYNTH_DIR)/$*/reports/asap7/$*/base/synth_stat.txt \
		| sed 's/^ */$* /'; \
	  awk '/fake/ { n += $$1 } END { print "$* " n + 0 " macros" }' \
		$(SYNTH_DIR)/$*/reports/asap7/$*/base/synth_stat.txt; \
	  sed 's/^/$* /' $(SYNTH_DIR)/$*/reports/asap7/$*/base/synth_timing.txt; } > $@
