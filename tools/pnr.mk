# =============================================================================
# pnr.mk : gatesyn and laypnr command lines for layout
# =============================================================================

LAYPNR        ?= $(shell command -v laypnr)
EQCHECK       ?= eqcheck

# Memory bound of every synthesis, flow and equivalence run, in KB
PNR_MEMORY_KB ?= 10000000

# Wall-clock budget of one equivalence run, in seconds
PNR_EQ_WALL   ?= 3600

PNR_EQ_RSS_GB := $(shell echo $$(( $(PNR_MEMORY_KB) / 1048576 - 1 )))
pnr_empty     :=
pnr_space     := $(pnr_empty) $(pnr_empty)
pnr_comma     := ,

# Sources of a layout, with any file that PNR_SOURCES_<name> puts in front
pnr_sources = $(PNR_SOURCES_$(1)) $(SYN_SOURCES)

# Module of a layout, which is the layout's name unless PNR_TOP_<name> gives
# another
pnr_top = $(or $(PNR_TOP_$(1)),$(1))

# Same line as the flow writes at the end of each step
TIME_STEP     := /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'

# =============================================================================
# Synthesis for layout
# =============================================================================

# Layout netlists are built against the layout constraints and without the
# flow's barred cells. A constraint that the synthesis tool cannot apply is
# only a warning there, so SDC warnings fail the unit. The stages of the
# build are kept for the equivalence check.
pnr-synth-%:
	@mkdir -p $(PNR_DIR)/$*/synth
	@rm -rf $(PNR_DIR)/$*/synth/{netlist.v,$(call pnr_top,$*).v,record.json,check.txt,summary.txt,time.txt,stages}
	@echo "pnr synth $*"
	@rc=0; ( ulimit -v $(PNR_MEMORY_KB); $(TIME_STEP) -o $(PNR_DIR)/$*/synth/time.txt \
	    $(GATESYN) --run-record $(PNR_DIR)/$*/synth/record.json \
	    tools/pnr_synth.tcl $(call pnr_top,$*) $(PNR_DIR)/$*/synth $(PNR_SDC) $(PNR_THREADS) -lib $(SYN_LIBS) \
	    -rtl $(call pnr_sources,$*) -dont_use $(foreach cell,$(PNR_DONT_USE),'$(cell)') \
	    -define $(SYN_MACRO_DEFINES) $(if $(PNR_PARAMS_$*),-param $(PNR_PARAMS_$*)) \
	    > $(PNR_DIR)/$*/synth/synth.log 2> $(PNR_DIR)/$*/synth/messages.log ) || rc=$$?; \
	  $(CHECK_RECORD) --rc $$rc --check netlist_written --refuse SDC --slack-to $(PNR_DIR)/$*/synth/summary.txt \
	    $(PNR_DIR)/$*/synth/record.json > $(PNR_DIR)/$*/synth/check.txt || { cat $(PNR_DIR)/$*/synth/check.txt; exit 1; }
	@test -d $(PNR_DIR)/$*/synth/stages || { echo "pnr synth $*: no stages written"; exit 1; }
	@mv $(PNR_DIR)/$*/synth/$(call pnr_top,$*).v $(PNR_DIR)/$*/synth/netlist.v

# =============================================================================
# Layout
# =============================================================================

# The stock flow runs with the router in place of OpenROAD and takes the
# netlist as it is.
pnr-unit-%:
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/status.txt
	@rc=0; $(MAKE) --no-print-directory pnr-synth-$* || rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "fail: synthesis" > $(PNR_DIR)/$*/status.txt; exit 1; fi
	@echo "pnr $*"
	@rc=0; ( ulimit -v $(PNR_MEMORY_KB); env MAKEFLAGS= MAKELEVEL= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) UNIT=$* TOP=$(call pnr_top,$*) NETLIST=$(abspath $(PNR_DIR)/$*/synth/netlist.v) \
	    WORK_HOME=$(abspath $(PNR_DIR)/$*) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_THREADS) \
	    finish > $(PNR_DIR)/$*/flow.log 2>&1 ) || rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "fail: flow exit $$rc, see $(PNR_DIR)/$*/flow.log" > $(PNR_DIR)/$*/status.txt; \
	  else echo pass > $(PNR_DIR)/$*/status.txt; fi; \
	  cat $(PNR_DIR)/$*/status.txt

# =============================================================================
# Equivalence of the routed netlist
# =============================================================================

# The checker refuses inputs in its working folder and paths through a
# symbolic link, so the inputs are copied one folder below the real working
# folder. The stages of the layout synthesis guide the search. Only exit 0
# passes, because a fault can also end as 2, no answer. A reference that
# holds an unknown, undriven or case-completed value (an index past the end
# of an array, say) fails the unit before the proof, because the RTL then
# leaves a result open. An unknown that the findings miss is taken as an
# input, which the netlist must match for every value.
PNR_EQ_X      := ^(x|z|undriven|full_case|parallel_case) 

pnr-eq-%:
	@rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in
	@echo "pnr eq $*"
	@set -e; eq=$$(realpath $(PNR_DIR)/$*/eq); routed=$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v; \
	  fail() { echo "fail: $$1" > $$eq/status.txt; cat $$eq/status.txt; exit 1; }; \
	  grep -qx pass $(PNR_DIR)/$*/status.txt 2>/dev/null || fail "no layout"; \
	  test -f $$routed || fail "no routed netlist"; \
	  test -d $(PNR_DIR)/$*/synth/stages || fail "no synthesis stages"; \
	  cp $$routed $$eq/in/netlist.v; \
	  cp -r $(PNR_DIR)/$*/synth/stages $$eq/in/stages; \
	  rc=0; ( ulimit -v $(PNR_MEMORY_KB); $(GATESYN) ref --top $(call pnr_top,$*) $(foreach lib,$(SYN_LIBS),--lib $(lib)) \
	    $(foreach define,$(SYN_MACRO_DEFINES),-D $(define)) $(foreach param,$(PNR_PARAMS_$*),-G $(param)) \
	    -o $$eq/in/reference.v --findings $$eq/in/findings.txt \
	    $(call pnr_sources,$*) ) > $$eq/reference.log 2>&1 || rc=$$?; \
	  [ $$rc -eq 0 ] && [ -f $$eq/in/reference.v ] || fail "reference not written, exit $$rc"; \
	  test -f $$eq/in/findings.txt || fail "no reference findings"; \
	  unknowns=$$(grep -E '$(PNR_EQ_X)' $$eq/in/findings.txt | paste -sd ';' | cut -c1-120 || true); \
	  [ -z "$$unknowns" ] || fail "reference holds unknowns ($$unknowns)"; \
	  { echo "input_paths:"; \
	    echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	    echo "  - ['in/netlist.v', 'in/reference.v.boxes']"; \
	    echo "verilog_design1_top: '$(call pnr_top,$*)'"; \
	    echo "verilog_design2_top: '$(call pnr_top,$*)'"; \
	    echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(foreach lib,$(SYN_LIBS),'$(lib)'))]"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['i_clk']"; \
	    echo "hints: ['in/stages']"; \
	    echo "threads: $(PNR_THREADS)"; \
	    echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	    echo "budget_rss_gb: $(PNR_EQ_RSS_GB)"; \
	    echo "report_json: 'report.json'"; } > $$eq/job.yaml; \
	  rc=0; ( cd $$eq && ulimit -v $(PNR_MEMORY_KB) && $(TIME_STEP) -o time.txt $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 ) || rc=$$?; \
	  verdict=$$(grep -m1 -o 'Verdict: .*' $$eq/eqcheck.log | cut -c1-160 || true); \
	  [ $$rc -eq 0 ] || fail "exit $$rc: $${verdict:-no verdict}"; \
	  grep -q 'Verdict: EQUIVALENT (exit 0)' $$eq/eqcheck.log || fail "exit 0 without an equivalent verdict"; \
	  echo pass > $$eq/status.txt; cat $$eq/status.txt
