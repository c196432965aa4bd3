# =============================================================================
# formal.mk : SymbiYosys proofs, one folder a proof
# =============================================================================

# One proof a core, so the longest proof bounds the run
FORMAL_JOBS    ?= $(JOBS)
FORMAL_TIMEOUT ?= 600
FORMAL_PROOFS  := $(sort $(patsubst dv/formal/%/,%,$(dir $(wildcard dv/formal/*/*.sby))))
FORMAL_RUN     := $(PYTHON) dv/formal/prove.py

# A proof passes only on sby's own PASS. A counterexample, an undecided or
# failed engine, a time-out and a missing status all fail the target.
.PHONY: formal formal-proof
formal:
	@mkdir -p $(OUT)/formal
	@rm -f $(addprefix $(OUT)/formal/,$(addsuffix .status,$(FORMAL_PROOFS)))
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-run-,$(FORMAL_PROOFS)) > /dev/null || true
	@$(FORMAL_RUN) summary $(OUT)/formal $(FORMAL_PROOFS)

formal-run-%:
	@$(MAKE) --no-print-directory formal-proof PROOF=$*

formal-proof:
	@test -n "$(PROOF)" || { echo "formal-proof: give PROOF=<name>"; exit 1; }
	@$(FORMAL_RUN) run $(PROOF) --src $(SRC) --out $(OUT)/formal --timeout $(FORMAL_TIMEOUT)

# =============================================================================
# Trellis spread, step by step
# =============================================================================

# One job for every direction, step and legal L of both builds, written into
# the build folder by the spread proof's generator and run outside make
# formal. Each job has its own time limit, and the target fails unless every
# job passes.
FORMAL_SPREAD_JOBS    ?= $(shell nproc)
FORMAL_SPREAD_TIMEOUT ?= 3600
FORMAL_SPREAD_SIZES   ?= reduced full
FORMAL_SPREAD_LENGTHS ?=
FORMAL_SPREAD_DIR      = $(OUT)/formal-spread
FORMAL_SPREAD_LIST     = $(FORMAL_SPREAD_DIR)/jobs.txt

.PHONY: formal-spread formal-spread-runs
formal-spread:
	@rm -rf $(FORMAL_SPREAD_DIR) && mkdir -p $(FORMAL_SPREAD_DIR)
	@$(PYTHON) dv/formal/spread/jobs.py $(FORMAL_SPREAD_DIR)/jobs --sizes $(FORMAL_SPREAD_SIZES) \
	  $(if $(FORMAL_SPREAD_LENGTHS),--lengths $(FORMAL_SPREAD_LENGTHS)) \
	  > $(FORMAL_SPREAD_LIST) || { echo "formal-spread: FAIL job files not written"; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(FORMAL_SPREAD_JOBS) formal-spread-runs \
	  FORMAL_SPREAD_NAMES="$$(cat $(FORMAL_SPREAD_LIST))" > $(FORMAL_SPREAD_DIR)/runs.log 2>&1 || true
	@$(FORMAL_RUN) summary --label formal-spread $(FORMAL_SPREAD_DIR) $$(cat $(FORMAL_SPREAD_LIST))

formal-spread-runs: $(addprefix formal-spread-run-,$(FORMAL_SPREAD_NAMES))

formal-spread-run-%:
	@$(FORMAL_RUN) run $* --job $(FORMAL_SPREAD_DIR)/jobs/$*.sby --src $(SRC) --out $(FORMAL_SPREAD_DIR) \
	  --timeout $(FORMAL_SPREAD_TIMEOUT)
