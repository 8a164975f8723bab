# ============================================================================
# formal.mk
# Lock bank, dispatcher and shared L2 proofs and their covers
# ============================================================================

BUILD         ?= build
SBY           ?= sby
FORMAL_DIR    := $(BUILD)/formal
FORMAL_RUNS   := lock_mutex lock_order lock_tickets lock_handoff lock_cover
FORMAL_RUNS   += dispatch_reset dispatch_ends dispatch_offer dispatch_start dispatch_cover
FORMAL_RUNS   += l2_lines l2_answers l2_order l2_readmit l2_cover l2_drain l2_drain_cover

# Runs that fail on a known design fault. They run and are reported, and
# they do not fail the target.
L2_FORMAL_KNOWN :=
FORMAL_KNOWN    := $(L2_FORMAL_KNOWN)

.PHONY: formal

# Every run must end in PASS. A failed, undecided (UNKNOWN), timed-out or
# broken run fails the target, and the remaining runs still go ahead. Each
# run is its own make target, so runs go in parallel under make -j. A run
# of the known list is judged the same way and counted apart.
formal: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_RUNS)))
	@cat $^ > $(FORMAL_DIR)/summary.txt; \
	failed=0; known=0; mended=0; \
	while read -r run result rest; do \
	  case " $(FORMAL_KNOWN) " in \
	    *" $$run "*) if [ "$$result" = PASS ]; then mended=$$((mended + 1)); \
	                 else known=$$((known + 1)); fi ;; \
	    *) [ "$$result" = PASS ] || failed=$$((failed + 1)) ;; \
	  esac; \
	done < $(FORMAL_DIR)/summary.txt; \
	cat $(FORMAL_DIR)/summary.txt; \
	echo "$$known known failures seen, $$mended known failures passing" | tee -a $(FORMAL_DIR)/summary.txt; \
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
