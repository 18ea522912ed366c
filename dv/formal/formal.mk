# ============================================================================
# formal.mk : SymbiYosys proofs, one .sby per property set
# ============================================================================

FORMAL_DIR   := $(BUILD)/formal
FORMAL_SBY   := $(notdir $(wildcard dv/formal/*.sby))
FORMAL_KNOWN := dv/tests/known_issues.txt
SBY          ?= sby

.PHONY: formal

# Each task runs on its own. A failed, undecided or timed-out task fails the
# target, unless the known-issues list names it as formal-<job>-<task>, in
# which case it counts as XFAIL. A listed task that passes counts as XPASS.
formal:
	@mkdir -p $(FORMAL_DIR); rc=0; \
	for job in $(FORMAL_SBY:.sby=); do \
	  tasks=$$(awk '/^\[tasks\]/ { t = 1; next } /^\[/ { t = 0 } t && NF { print $$1 }' dv/formal/$$job.sby); \
	  for task in $${tasks:-whole}; do \
	    name=formal-$$job; arg=; \
	    [ -n "$$tasks" ] && { name=$$name-$$task; arg=$$task; }; \
	    log=$(abspath $(FORMAL_DIR))/$$name.log; \
	    ( cd dv/formal && TMPDIR=/tmp $(SBY) -f -j $(JOBS) --prefix $(abspath $(FORMAL_DIR))/$$job \
	        $$job.sby $$arg > $$log 2>&1 ); status=$$?; \
	    listed=0; awk -v t=$$name '$$1 == t { f = 1 } END { exit !f }' $(FORMAL_KNOWN) && listed=1; \
	    if [ $$status = 0 ] && [ $$listed = 0 ]; then verdict=PASS; \
	    elif [ $$status = 0 ]; then verdict=XPASS; \
	    elif [ $$listed = 1 ]; then verdict=XFAIL; \
	    else verdict=FAIL; rc=1; fi; \
	    echo "$$verdict $$name"; \
	    grep -hE 'DONE|failed assertion|returned' $$log | grep -v 'Status returned' | sed 's/^SBY [0-9:]* /  /'; \
	  done; \
	done; \
	[ $$rc = 0 ] && echo "formal: PASS" || { echo "formal: FAIL"; exit 1; }
