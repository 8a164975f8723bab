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
# broken run fails the target, and the remaining runs still go ahead. Each
# run is its own make target, so runs go in parallel under make -j.
formal: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_RUNS)))
	@cat $^ > $(FORMAL_DIR)/summary.txt; \
	failed=$$(grep -cv ' PASS ' $(FORMAL_DIR)/summary.txt); \
	cat $(FORMAL_DIR)/summary.txt; \
	echo "$$failed failed" | tee -a $(FORMAL_DIR)/summary.txt; \
	[ $$failed -eq 0 ]

$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	$(SBY) -f -d $(FORMAL_DIR)/$* dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_DIR)/$*.log | tail -n 1 | cut -c7-); \
	[ -n "$$result" ] || result=ERROR; \
	[ $$status -eq 0 ] || [ "$$result" != PASS ] || result=ERROR; \
	printf '%-14s %-8s %4d s\n' $* $$result $$seconds > $@
