# ============================================================================
# formal.mk : SymbiYosys proofs, one .sby per property set
# ============================================================================

FORMAL_DIR := $(BUILD)/formal
FORMAL_SBY := $(notdir $(wildcard dv/formal/*.sby))
SBY        ?= sby

.PHONY: formal

# A failed, undecided or timed-out task makes sby return non-zero.
formal:
	@mkdir -p $(FORMAL_DIR); rc=0; \
	for job in $(FORMAL_SBY:.sby=); do \
	  echo "formal: $$job"; \
	  ( cd dv/formal && TMPDIR=/tmp $(SBY) -f -j $(JOBS) --prefix $(abspath $(FORMAL_DIR))/$$job \
	      $$job.sby > $(abspath $(FORMAL_DIR))/$$job.log 2>&1 ) || rc=1; \
	  grep -hE 'DONE|failed assertion|returned' $(FORMAL_DIR)/$$job.log \
	    | grep -v 'Status returned' | sed 's/^SBY [0-9:]* //'; \
	done; \
	[ $$rc = 0 ] && echo "formal: PASS" || { echo "formal: FAIL"; exit 1; }
