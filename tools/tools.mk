# =============================================================================
# tools.mk : gatesyn and Poppy command lines
# =============================================================================

GATESYN       ?= gatesyn
POPPY         ?= poppy
CHECK_RECORD  := $(PYTHON) tools/check_record.py

FLOW_HOME     ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# The profile RAM is the platform's one-port macro, read after the cells
# because its file is in nanoseconds, and kept as a box with its own timing.
# ERU_RAM_MACRO makes the RAM wrapper place it instead of the model.
SYN_MACRO_LIBS    := $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib
SYN_MACRO_DEFINES := ERU_RAM_MACRO

# Slow corner, RVT. The sequential file goes first because the first file
# read sets the time unit.
SYN_LIBS      := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 $(SYN_MACRO_LIBS)

# =============================================================================
# Elaboration check
# =============================================================================

ELAB_FLAGS    := --rules chip --no-latches --blackbox eru_clock_gate

# $(call elab_check,name,extra flags)
define elab_check
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/$(1).json
	@rc=0; $(GATESYN) --run-record $(ELAB_DIR)/$(1).json lint --top $(TOP) $(ELAB_FLAGS) $(2) -f $(RTL_LIST) \
	    > $(ELAB_DIR)/$(1).log 2>&1 || rc=$$?; \
	  $(CHECK_RECORD) --rc $$rc --check ran --check lint_rules --refuse LINT $(ELAB_DIR)/$(1).json \
	  || { grep -E '^(ERROR|Warning)' $(ELAB_DIR)/$(1).log | head -n 40; exit 1; }
endef

.PHONY: elab-shipped elab-reduced
elab-shipped:
	$(call elab_check,shipped,)

elab-reduced:
	$(call elab_check,reduced,-D ERU_REDUCED)

# =============================================================================
# Synthesis
# =============================================================================

# Wall time in seconds and peak memory in kB of a run
SYN_TIME      := /usr/bin/time -f '%e %M'

# The memory list is cut from the log between the script's markers, and a
# line there that does not read as a memory fails the unit.
synth-unit-%:
	@mkdir -p $(SYN_DIR)/$*
	@rm -f $(SYN_DIR)/$*/{status,summary,memories,time}.txt $(SYN_DIR)/$*/record.json
	@echo "synth $*"
	@rc=0; (ulimit -v $(SYN_MEMORY_KB); $(SYN_TIME) -o $(SYN_DIR)/$*/time.txt $(GATESYN) \
	    --run-record $(SYN_DIR)/$*/record.json tools/synth.tcl $* $(SYN_DIR)/$* $(SYN_SDC) \
	    $(SYN_THREADS) -lib $(SYN_LIBS) -rtl $(SYN_SOURCES) -define $(SYN_MACRO_DEFINES) \
	    > $(SYN_DIR)/$*/synth.log 2> $(SYN_DIR)/$*/messages.log) || rc=$$?; \
	  if ! $(CHECK_RECORD) --rc $$rc --check netlist_written --slack-to $(SYN_DIR)/$*/summary.txt \
	        $(SYN_DIR)/$*/record.json > $(SYN_DIR)/$*/check.txt; then \
	    echo "fail: $$(sed "s/^FAIL [^ ]*: //" $(SYN_DIR)/$*/check.txt | paste -sd ";" | cut -c1-200)" > $(SYN_DIR)/$*/status.txt; \
	  elif ! awk '/^=== memories$$/ {on = 1; seen = 1; next} /^=== end$$/ {on = 0; done = 1; next} \
	        on && /^[^ ]+ [^ ]+: [0-9]+ x [0-9]+ = [0-9]+ bits/ {sub(/:$$/, "", $$2); print $$1 "." $$2, $$7; next} \
	        on {bad = 1} END {exit !(seen && done && !bad)}' \
	        $(SYN_DIR)/$*/synth.log > $(SYN_DIR)/$*/memories.txt; then \
	    echo "fail: memory report unparsed" > $(SYN_DIR)/$*/status.txt; \
	  else echo pass > $(SYN_DIR)/$*/status.txt; fi

# Hierarchical runs keep the units of SYN_KEEP_<name>, so that repeated
# units share one netlist, and time the whole design in one run. The
# estimate's slack goes to the summary with whether it covers the borders of
# the kept units, and the boundary file gives the slack of each border by
# ideal clocks.
synth-top-%:
	@mkdir -p $(SYN_DIR)/$*
	@rm -f $(SYN_DIR)/$*/{status,summary,memories,boundaries,time}.txt $(SYN_DIR)/$*/record.json
	@echo "synth $* ($(SYN_TOP_$*))"
	@rc=0; (ulimit -v $(SYN_MEMORY_KB); $(SYN_TIME) -o $(SYN_DIR)/$*/time.txt $(GATESYN) \
	    --run-record $(SYN_DIR)/$*/record.json tools/synth.tcl $(SYN_TOP_$*) $(SYN_DIR)/$* $(SYN_SDC) \
	    $(SYN_TOP_THREADS) -lib $(SYN_LIBS) -rtl $(SYN_TOP_SOURCES) -keep $(SYN_KEEP_$*) \
	    -define $(SYN_MACRO_DEFINES) $(SYN_DEFINES_$*) -cache $(SYN_DIR)/cache \
	    $(if $(SYN_BOUNDARIES_$*),-boundaries $(SYN_BOUNDARIES_$*)) \
	    > $(SYN_DIR)/$*/synth.log 2> $(SYN_DIR)/$*/messages.log) || rc=$$?; \
	  if ! $(CHECK_RECORD) --rc $$rc --check netlist_written --slack-to $(SYN_DIR)/$*/summary.txt --borders \
	        $(SYN_DIR)/$*/record.json > $(SYN_DIR)/$*/check.txt; then \
	    echo "fail: $$(sed "s/^FAIL [^ ]*: //" $(SYN_DIR)/$*/check.txt | paste -sd ";" | cut -c1-200)" > $(SYN_DIR)/$*/status.txt; \
	  elif ! awk '/^=== memories$$/ {on = 1; seen = 1; next} /^=== end$$/ {on = 0; done = 1; next} \
	        on && /^[^ ]+ [^ ]+: [0-9]+ x [0-9]+ = [0-9]+ bits/ {sub(/:$$/, "", $$2); print $$1 "." $$2, $$7; next} \
	        on {bad = 1} END {exit !(seen && done && !bad)}' \
	        $(SYN_DIR)/$*/synth.log > $(SYN_DIR)/$*/memories.txt; then \
	    echo "fail: memory report unparsed" > $(SYN_DIR)/$*/status.txt; \
	  else echo pass > $(SYN_DIR)/$*/status.txt; fi

# =============================================================================
# Whole-path timing
# =============================================================================

# The shipped netlist is timed whole by laypnr's static timer, linked from
# Liberty alone with ideal clocks and no wire load. Linked whole it needs more
# than the memory bound, so each neighbourhood of the neighbourhood file is
# linked with the other units boxed, and every path is timed whole in at
# least one of them.
synth-timing-%:
	@mkdir -p $(TIMING_DIR)/$*
	@rm -f $(TIMING_DIR)/$*/{status,timing,paths,time}.txt $(TIMING_DIR)/$*/netlist.v
	@echo "synth timing $*"
	@set -f; fail() { echo "fail: $$1" > $(TIMING_DIR)/$*/status.txt; cat $(TIMING_DIR)/$*/status.txt; exit 1; }; \
	  grep -qx pass $(TIMING_SOURCE)/status.txt 2>/dev/null && test -f $(TIMING_NETLIST) || fail "no shipped netlist"; \
	  rules=$$(sed -e 's/#.*//' $(TIMING_HOODS) | awk -v name=$* '$$1 == name {$$1 = ""; print}'); \
	  [ -n "$$rules" ] || fail "no neighbourhood $*"; \
	  rc=0; $(PYTHON) syn/neighbourhood.py $(TIMING_NETLIST) eru_top $(TIMING_DIR)/$*/netlist.v $$rules \
	    > $(TIMING_DIR)/$*/units.txt 2>&1 || rc=$$?; \
	  [ $$rc -eq 0 ] || fail "netlist not stitched, exit $$rc"; \
	  rc=0; ( ulimit -v $(TIMING_MEMORY_KB); env MALLOC_ARENA_MAX=1 TIMING_TOP=eru_top \
	    TIMING_NETLIST=$(TIMING_DIR)/$*/netlist.v TIMING_SDC=$(SYN_SDC) TIMING_LIBS="$(SYN_LIBS)" \
	    TIMING_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	    TIMING_BORDERS=$(SYN_BOUNDARIES_shipped) TIMING_BUDGETS=$(PNR_SDC) TIMING_PORT_PATHS=$(TIMING_PORT_PATHS) \
	    TIMING_OUT=$(TIMING_DIR)/$* TIMING_THREADS=$(TIMING_THREADS) \
	    $(SYN_TIME) -o $(TIMING_DIR)/$*/time.txt $(LAYPNR) -exit syn/timing.tcl \
	    > $(TIMING_DIR)/$*/timing.log 2>&1 ) || rc=$$?; \
	  [ $$rc -eq 0 ] || fail "timer exit $$rc, see $(TIMING_DIR)/$*/timing.log"; \
	  test -s $(TIMING_DIR)/$*/timing.txt || fail "no timing report"; \
	  echo pass > $(TIMING_DIR)/$*/status.txt; cat $(TIMING_DIR)/$*/status.txt

# =============================================================================
# Netlist simulation
# =============================================================================

# The kit's cell models run without their timing, from unknown state.
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS   := $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
POPPY_GATE    := -nospecify $(addprefix -v ,$(GATE_MODELS))

# $(call gate_run,status name,time-out,name on the PASS line,arguments)
define gate_run
	@mkdir -p $(GATE_DIR)
	@(ulimit -v $(SYN_MEMORY_KB); $(call judge,$(POPPY) sim --seed $(SEED) $(POPPY_GATE) $(4) +seed=$(SEED),$(GATE_DIR)/$(1),$(2),$(3),$(POPPY_FAIL)))
	@echo "$(1): $$(cat $(GATE_DIR)/$(1).status)"
endef

# =============================================================================
# Testbenches in Poppy
# =============================================================================

SVA_DIR       := $(BUILD)/sva
POPPY_CACHE   := $(SVA_DIR)/cache

# Reports of the simulator and of the testbench that fail a run
POPPY_FAIL    := ^(ERROR|FATAL)\b|: error:

# $(call poppy_run,status name,time-out,name on the PASS line,arguments)
define poppy_run
	@mkdir -p $(STATUS_DIR)
	@$(call judge,$(LOW_PRIORITY) $(POPPY) sim --seed $(SEED) $(4) +seed=$(SEED),$(STATUS_DIR)/$(1),$(2),$(3),$(POPPY_FAIL))
	@echo "$(1): $$(cat $(STATUS_DIR)/$(1).status)"
endef

sva-unit-%:
	$(call poppy_run,sva_unit_$*,$(UNIT_TIMEOUT),tb_$*,-f dv/unit/$*/tb.f --top tb_$*)

# The first run compiles the full-size model into the cache and the later
# runs reuse that work.
.PHONY: sva-top-run
sva-top-run:
	$(call poppy_run,sva_top_$(TEST_NAME),$(TOP_TIMEOUT),,--cache $(POPPY_CACHE) -f $(RTL_LIST) -f dv/tb/tb.f --top tb_top $(TEST_ARGS))

# =============================================================================
# Layout
# =============================================================================

include tools/pnr.mk
