# =============================================================================
# pnr.mk : gatesyn and laypnr command lines for layout
# =============================================================================

LAYPNR        ?= $(shell command -v laypnr)

# Module of a layout, which is the layout's name unless PNR_TOP_<name> gives
# another
pnr_top = $(or $(PNR_TOP_$(1)),$(1))

# Same line as the flow writes at the end of each step
TIME_STEP     := /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'

# Layout netlists are built against the layout constraints and without the
# flow's barred cells. A constraint that the synthesis tool cannot apply is
# only a warning there, so SDC warnings fail the unit.
pnr-synth-%:
	@mkdir -p $(PNR_DIR)/$*/synth
	@rm -f $(PNR_DIR)/$*/synth/{netlist.v,$(call pnr_top,$*).v,record.json,check.txt,summary.txt,time.txt}
	@echo "pnr synth $*"
	@rc=0; $(TIME_STEP) -o $(PNR_DIR)/$*/synth/time.txt $(GATESYN) --run-record $(PNR_DIR)/$*/synth/record.json \
	    tools/synth.tcl $(call pnr_top,$*) $(PNR_DIR)/$*/synth $(PNR_SDC) $(PNR_THREADS) -lib $(SYN_LIBS) \
	    -rtl $(SYN_SOURCES) -dont_use $(foreach cell,$(PNR_DONT_USE),'$(cell)') \
	    $(if $(PNR_PARAMS_$*),-param $(PNR_PARAMS_$*)) \
	    > $(PNR_DIR)/$*/synth/synth.log 2> $(PNR_DIR)/$*/synth/messages.log || rc=$$?; \
	  $(CHECK_RECORD) --rc $$rc --check netlist_written --refuse SDC --slack-to $(PNR_DIR)/$*/synth/summary.txt \
	    $(PNR_DIR)/$*/synth/record.json > $(PNR_DIR)/$*/synth/check.txt || { cat $(PNR_DIR)/$*/synth/check.txt; exit 1; }
	@mv $(PNR_DIR)/$*/synth/$(call pnr_top,$*).v $(PNR_DIR)/$*/synth/netlist.v

# The stock flow runs with the router in place of OpenROAD and takes the
# netlist as it is.
pnr-unit-%:
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/status.txt
	@rc=0; $(MAKE) --no-print-directory pnr-synth-$* || rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "fail: synthesis" > $(PNR_DIR)/$*/status.txt; exit 1; fi
	@echo "pnr $*"
	@rc=0; env MAKEFLAGS= MAKELEVEL= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) UNIT=$* TOP=$(call pnr_top,$*) NETLIST=$(abspath $(PNR_DIR)/$*/synth/netlist.v) \
	    WORK_HOME=$(abspath $(PNR_DIR)/$*) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_THREADS) \
	    finish > $(PNR_DIR)/$*/flow.log 2>&1 || rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "fail: flow exit $$rc, see $(PNR_DIR)/$*/flow.log" > $(PNR_DIR)/$*/status.txt; \
	  else echo pass > $(PNR_DIR)/$*/status.txt; fi; \
	  cat $(PNR_DIR)/$*/status.txt
