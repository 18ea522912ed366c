# ============================================================================
# mutants.mk : mutation check of the enabled units
# ============================================================================

# Units whose own tests pass, each with its share of the table
MUTANT_UNITS    ?= cmd bsr cavlc cabac mbp itq ref mci ipr dbf axi
MUTANT_TABLE    := dv/mutants/mutants.tsv
MUTANT_RESULTS  := $(BUILD)/mutants/results.tsv
MUTANT_PARALLEL ?= $(JOBS)
MUTANT_TIMEOUT  ?= 1800

.PHONY: mutants mutant-proofs

# Killed mutants pass. A survivor fails unless its row carries a waiver.
mutants:
	@BUILD=$(BUILD) MUTANT_PARALLEL=$(MUTANT_PARALLEL) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  dv/mutants/run.sh --units "$(MUTANT_UNITS)"
	@awk -F'\t' ' \
	  NR == FNR { if ($$1 ~ /^M/ && $$10 != "-" && $$10 != "") { waiver[$$1] = $$10; waivers++ } next } \
	  { cpu += $$5 } \
	  $$1 ~ /^base-/ { if ($$3 != "passed" && $$3 != "no-rows") { print $$1 ": unmutated test " $$3; broken++ } next } \
	  $$3 == "killed" { passed++; next } \
	  $$3 == "survived" && ($$1 in waiver) { waived++; print $$1 ": survived, waived (" waiver[$$1] ")"; next } \
	  { failed++; print $$1 " (" $$2 "): " $$3 } \
	  END { \
	    if (waivers > 2) { print waivers " waivers in the table, at most 2 allowed"; broken++ } \
	    printf "mutants: %d passed, %d failed, %d waived, %d processor seconds\n", passed, failed, waived, cpu; \
	    exit (failed + broken > 0) \
	  }' $(MUTANT_TABLE) $(MUTANT_RESULTS)

# Equivalence proofs of the survivors whose waiver names eqy or equiv_make.
# They take long on a loaded machine, so they run here and not in CI.
mutant-proofs:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/mutants/prove.sh \
	  $$(awk -F'\t' '$$1 ~ /^M/ && $$10 ~ /eqy|equiv_make/ { print $$1 }' $(MUTANT_TABLE))
