# ============================================================================
# formal.mk
# Lock bank proofs and their covers
# ============================================================================

BUILD         ?= build
SBY           ?= sby
FORMAL_DIR    := $(BUILD)/formal
FORMAL_RUNS   := lock_mutex lock_order lock_tickets lock_handoff lock_cover
FORMAL_RUNS   += dispatch_reset dispatch_ends dispatch_offer dispatch_start dispatch_cover

.PHONY: formal

# Every run must end in PASS. A failed, undecided (UNKNOWN), timed-out or
# broken run fails the target, and the remaining runs still go ahead.
formal:
	@mkdir -p $(FORMAL_DIR)
	@failed=0; : > $(FORMAL_DIR)/summary.txt; \
	for run in $(FORMAL_RUNS); do \
	  start=$$(date +%s); \
	  $(SBY) -f -d $(FORMAL_DIR)/$$run dv/formal/$$run.sby > $(FORMAL_DIR)/$$run.log 2>&1; \
	  status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  result=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_DIR)/$$run.log | tail -n 1 | cut -c7-); \
	  [ -n "$$result" ] || result=ERROR; \
	  if [ $$status -ne 0 ] || [ "$$result" != PASS ]; then failed=$$((failed + 1)); fi; \
	  printf '%-14s %-8s %4d s\n' $$run $$result $$seconds | tee -a $(FORMAL_DIR)/summary.txt; \
	done; \
	echo "$$failed failed" | tee -a $(FORMAL_DIR)/summary.txt; \
	[ $$failed -eq 0 ]
