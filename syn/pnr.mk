include syn/synth.mk

# PARTS
# The config gives the parts of each glue run. A unit that has a glue run is laid out as its parts
# and its glue, and the other units whole.
PNR_GLUES := $(shell sed -n 's/^GFH_PARTS_\([a-z_]*\) = .*/\1/p' syn/config.mk)
pnr_parts = $(shell sed -n 's/^GFH_PARTS_$(1) = //p' syn/config.mk)
PNR_PARTS := $(sort $(foreach glue,$(PNR_GLUES),$(call pnr_parts,$(glue))))

PNR_UNITS ?= $(filter-out $(PNR_GLUES:_glue=),$(SYNTH_UNITS)) $(PNR_PARTS) $(PNR_GLUES)
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CORES ?= 2

# Two layouts at most run on the machine at once, whoever starts them. A unit waits for a free slot.
PNR_SLOTS ?= /tmp/gfh_pnr_slot1 /tmp/gfh_pnr_slot2

# The flow's own makefile must run serially, because some of its outputs are side effects of
# another target.
pnr_flow = $(MAKE) -j 1 --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) GFH_UNIT=$(1) GFH_LAYOUT=1 WORK_HOME=$(PNR_DIR)/$(1) \
	GFH_PART_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES)

# A part run also writes the abstract views (LEF and a timing model per corner) of its layout.
# A glue run is synthesized without those views, because Yosys refuses the parameters that the
# black boxes keep on a cell that a Liberty file defines. The netlist reader of OpenROAD takes no
# parameter lists on instances either, so they are removed before the rest of the flow, which links
# the black boxes to the views.
# A run that stopped continues from its last finished stage when its sources are those of the
# stamp in its folder, and starts again from a clean folder otherwise. The netlist of a glue run is
# rewritten only while it still holds parameter lists, so that a kept netlist keeps its time stamp
# and the later stages of the flow stay up to date.
PNR_STAMP := $(shell cat $(SYNTH_SOURCES) syn/pdn_glue.tcl | sha1sum | cut -c 1-40)
pnr_netlist = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
pnr_steps = { [ "$$(cat $(PNR_DIR)/$(1)/sources.sha1 2>/dev/null)" = $(PNR_STAMP) ] || \
	{ $(call pnr_flow,$(1)) clean_all && echo $(PNR_STAMP) > $(PNR_DIR)/$(1)/sources.sha1; }; } && \
	$(if $(call pnr_parts,$(1)),$(call pnr_flow,$(1)) GFH_PART_HOME= $(call pnr_netlist,$(1)) && \
	{ ! grep -qP "^ *gfh_\w+ \#\x28" $(call pnr_netlist,$(1)) || \
	perl -0pi -e "s/\n *gfh_\w+\K $(BOX_PARAMS)//g" $(call pnr_netlist,$(1)); } && ) \
	$(call pnr_flow,$(1)) finish$(if $(filter $(1),$(PNR_PARTS)), generate_abstract)

.PHONY: pnr
pnr: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/flow.done $(PNR_DIR)/$(unit)/pnr.txt)
	cat $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/pnr.txt) > $(PNR_DIR)/summary.txt
	cat $(PNR_DIR)/summary.txt
	! grep -q FAIL $(PNR_DIR)/summary.txt

# ONE UNIT
# A failed flow leaves no flow.done, so the next run starts the unit again. A glue run waits for
# its parts and fails without a flow of its own if one of them has no layout. It is also laid out
# again when the power grid script of the glue runs changes.
$(foreach glue,$(PNR_GLUES),$(eval $(PNR_DIR)/$(glue)/flow.done: syn/pdn_glue.tcl \
	$(foreach part,$(call pnr_parts,$(glue)),$(PNR_DIR)/$(part)/flow.done)))

$(PNR_DIR)/%/flow.done: $(SYNTH_SOURCES)
	mkdir -p $(PNR_DIR)/$*
	rm -f $(PNR_DIR)/$*/flow.failed
	for part in $(call pnr_parts,$*); do \
	  if [ ! -f $(PNR_DIR)/$$part/flow.done ]; then \
	    echo "$* FAIL part $$part has no layout" > $(PNR_DIR)/$*/flow.failed; \
	    exit 0; \
	  fi; \
	done; \
	while :; do \
	  for slot in $(PNR_SLOTS); do \
	    flock -n -E 75 $$slot sh -c '$(call pnr_steps,$*)' > $(PNR_DIR)/$*/flow.log 2>&1; \
	    status=$$?; \
	    if [ $$status -eq 0 ]; then touch $@; exit 0; fi; \
	    if [ $$status -ne 75 ]; then \
	      echo "$* FAIL flow stopped with status $$status, see flow.log" > $(PNR_DIR)/$*/flow.failed; \
	      exit 0; \
	    fi; \
	  done; \
	  sleep 60; \
	done

$(PNR_DIR)/%/pnr.txt: $(PNR_DIR)/%/flow.done syn/pnr_check.tcl syn/crossing.tcl
	if [ -f $(PNR_DIR)/$*/flow.failed ]; then \
	  cp $(PNR_DIR)/$*/flow.failed $@; \
	elif $(call pnr_flow,$*) run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) \
	  > $(PNR_DIR)/$*/check.log 2>&1; then \
	  cp $(PNR_DIR)/$*/reports/asap7/$*/base/pnr_check.txt $@; \
	else \
	  echo "$* FAIL check: $$(grep -m 1 '^pnr_check:' $(PNR_DIR)/$*/check.log)" > $@; \
	fi
