# =============================================================================
# formal.mk : SymbiYosys proofs, one folder a proof
# =============================================================================

FORMAL_JOBS    ?= 2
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
