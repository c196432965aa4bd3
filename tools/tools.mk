# =============================================================================
# tools.mk : gatesyn and Poppy command lines
# =============================================================================

GATESYN       ?= gatesyn
POPPY         ?= poppy
CHECK_RECORD  := $(PYTHON) tools/check_record.py

FLOW_HOME     ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow corner, RVT. The sequential file goes first because the first file
# read sets the time unit.
SYN_LIBS      := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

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

# The memory list is cut from the log between the script's markers, and a
# line there that does not read as a memory fails the unit.
synth-unit-%:
	@mkdir -p $(SYN_DIR)/$*
	@rm -f $(SYN_DIR)/$*/{status,summary,memories}.txt $(SYN_DIR)/$*/record.json
	@echo "synth $*"
	@rc=0; $(GATESYN) --run-record $(SYN_DIR)/$*/record.json tools/synth.tcl $* $(SYN_DIR)/$* $(SYN_SDC) \
	    $(SYN_THREADS) -lib $(SYN_LIBS) -rtl $(SYN_SOURCES) \
	    > $(SYN_DIR)/$*/synth.log 2> $(SYN_DIR)/$*/messages.log || rc=$$?; \
	  if ! $(CHECK_RECORD) --rc $$rc --check netlist_written --slack-to $(SYN_DIR)/$*/summary.txt \
	        $(SYN_DIR)/$*/record.json > $(SYN_DIR)/$*/check.txt; then \
	    echo "fail: $$(sed "s/^FAIL [^ ]*: //" $(SYN_DIR)/$*/check.txt | paste -sd ";" | cut -c1-200)" > $(SYN_DIR)/$*/status.txt; \
	  elif ! awk '/^=== memories$$/ {on = 1; seen = 1; next} /^=== end$$/ {on = 0; done = 1; next} \
	        on && /^[^ ]+ [^ ]+: [0-9]+ x [0-9]+ = [0-9]+ bits/ {sub(/:$$/, "", $$2); print $$1 "." $$2, $$7; next} \
	        on {bad = 1} END {exit !(seen && done && !bad)}' \
	        $(SYN_DIR)/$*/synth.log > $(SYN_DIR)/$*/memories.txt; then \
	    echo "fail: memory report unparsed" > $(SYN_DIR)/$*/status.txt; \
	  else echo pass > $(SYN_DIR)/$*/status.txt; fi

# =============================================================================
# Unit testbenches in Poppy
# =============================================================================

SVA_DIR       := $(BUILD)/sva

sva-unit-%:
	@mkdir -p $(SVA_DIR)/$*
	@rc=0; $(POPPY) sim -f dv/unit/$*/tb.f --top tb_$* --seed $(SEED) +seed=$(SEED) \
	    > $(SVA_DIR)/$*/run.log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS tb_$*' $(SVA_DIR)/$*/run.log; then echo "sva $*: PASS"; \
	  else echo "sva $*: FAIL exit $$rc, see $(SVA_DIR)/$*/run.log"; exit 1; fi
