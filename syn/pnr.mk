include syn/synth.mk

PNR_UNITS ?= $(SYNTH_UNITS)
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CORES ?= 2

# Two layouts at most run on the machine at once, whoever starts them. A unit waits for a free slot.
PNR_SLOTS ?= /tmp/gfh_pnr_slot1 /tmp/gfh_pnr_slot2

# The flow's own makefile must run serially, because some of its outputs are side effects of
# another target.
pnr_flow = $(MAKE) -j 1 --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(abspath syn/config.mk) GFH_UNIT=$(1) GFH_LAYOUT=1 WORK_HOME=$(PNR_DIR)/$(1) \
	NUM_CORES=$(PNR_CORES)

.PHONY: pnr
pnr: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/flow.done $(PNR_DIR)/$(unit)/pnr.txt)
	cat $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/pnr.txt) > $(PNR_DIR)/summary.txt
	cat $(PNR_DIR)/summary.txt
	! grep -q FAIL $(PNR_DIR)/summary.txt

# ONE UNIT
# A failed flow leaves no flow.done, so the next run starts the unit again.
$(PNR_DIR)/%/flow.done: $(SYNTH_SOURCES)
	mkdir -p $(PNR_DIR)/$*
	rm -f $(PNR_DIR)/$*/flow.failed
	while :; do \
	  for slot in $(PNR_SLOTS); do \
	    flock -n -E 75 $$slot sh -c '$(call pnr_flow,$*) clean_all && $(call pnr_flow,$*) finish' \
	      > $(PNR_DIR)/$*/flow.log 2>&1; \
	    status=$$?; \
	    if [ $$status -eq 0 ]; then touch $@; exit 0; fi; \
	    if [ $$status -ne 75 ]; then \
	      echo "$* FAIL flow stopped with status $$status, see flow.log" > $(PNR_DIR)/$*/flow.failed; \
	      exit 0; \
	    fi; \
	  done; \
	  sleep 60; \
	done

$(PNR_DIR)/%/pnr.txt: $(PNR_DIR)/%/flow.done syn/pnr_check.tcl
	if [ -f $(PNR_DIR)/$*/flow.failed ]; then \
	  cp $(PNR_DIR)/$*/flow.failed $@; \
	elif $(call pnr_flow,$*) run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) \
	  > $(PNR_DIR)/$*/check.log 2>&1; then \
	  cp $(PNR_DIR)/$*/reports/asap7/$*/base/pnr_check.txt $@; \
	else \
	  echo "$* FAIL check: $$(grep -m 1 '^pnr_check:' $(PNR_DIR)/$*/check.log)" > $@; \
	fi
