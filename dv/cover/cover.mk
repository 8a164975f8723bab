# ============================================================================
# cover.mk
# Line, branch and functional coverage
# ============================================================================

BUILD             ?= build
COVER_DIR         := $(BUILD)/cover
COVER_LINE_MIN    := 90
COVER_BRANCH_MIN  := 90
COVER_BINS_CHECK  := dv/cover/check_bins.py
COVER_BINS_EXCL   := dv/cover/bins_excluded.tsv
VERILATOR_COV     ?= verilator_coverage
LCOV              ?= lcov
GENHTML           ?= genhtml
LCOV_RC           := --rc branch_coverage=1

.PHONY: coverage coverage-data

# ============================================================================
# Data of the passing runs
# ============================================================================
# Every Verilator run of `make test` writes its own data file, and a run that
# fails leaves none. The runs are redone only when a file is missing or older
# than its binary, so CI runs each test once. A unit binary has no make
# dependencies, so its data are compared with the sources as well.
coverage-data: $(TOP_VL_BIN) $(FAB_VL_BIN)
	@mkdir -p $(COVER_DIR)
	@fresh() { ref=$$1; shift; for file; do [ -f "$$file" ] && [ "$$file" -nt "$$ref" ] || return 1; done; }; \
	listed() { awk -v dir=$$2 '!/^#/ && NF { print dir "/" $$1 "." $$2 ".dat" }' $$1; }; \
	status=0; \
	for unit in $(UNITS); do \
	  dir=$(BUILD)/unit-vl; \
	  newest=$$(ls -t $$dir/$$unit/vtb $(COVER_CONFIG) rtl/*.sv dv/unit/$$unit/* 2>/dev/null | head -n 1); \
	  fresh $$newest $$dir/$$unit.dat $$dir/$$unit.pass || \
	    $(MAKE) --no-print-directory $$dir/$$unit.pass || status=1; \
	done; \
	fresh $(TOP_VL_BIN) $$(listed $(TOP_TESTS) $(TOP_VL_DIR)/cov) || \
	  $(MAKE) --no-print-directory test-top-vl || status=1; \
	fresh $(FAB_VL_BIN) $$(listed $(FAB_TESTS) $(FAB_VL_DIR)/cov) || \
	  $(MAKE) --no-print-directory test-fab-vl || status=1; \
	: > $(COVER_DIR)/files.txt; \
	for unit in $(UNITS); do \
	  echo $(BUILD)/unit-vl/$$unit.dat >> $(COVER_DIR)/files.txt; \
	  [ -f $(BUILD)/unit-vl/$$unit.pass ] || { echo "coverage: unit $$unit has no passing run"; status=1; }; \
	done; \
	listed $(TOP_TESTS) $(TOP_VL_DIR)/cov >> $(COVER_DIR)/files.txt; \
	listed $(FAB_TESTS) $(FAB_VL_DIR)/cov >> $(COVER_DIR)/files.txt; \
	while read -r file; do \
	  [ -f "$$file" ] || { echo "coverage: missing data file $$file"; status=1; }; \
	done < $(COVER_DIR)/files.txt; \
	[ $$status -eq 0 ]

# ============================================================================
# Merge and judge
# ============================================================================
# Both checks run and report before the target fails. Figures count the
# design's own files under rtl/ only.
coverage: coverage-data
	@rm -f $(COVER_DIR)/merged.dat $(COVER_DIR)/merged.info $(COVER_DIR)/rtl.info
	@$(VERILATOR_COV) --write $(COVER_DIR)/merged.dat --write-info $(COVER_DIR)/merged.info \
	  $$(cat $(COVER_DIR)/files.txt) > $(COVER_DIR)/merge.log 2>&1 \
	  || { cat $(COVER_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }
	@$(LCOV) $(LCOV_RC) --extract $(COVER_DIR)/merged.info '*rtl/*' \
	  -o $(COVER_DIR)/rtl.info > $(COVER_DIR)/extract.log 2>&1 \
	  || { cat $(COVER_DIR)/extract.log; echo "coverage: extract failed"; exit 1; }
	@$(LCOV) $(LCOV_RC) --summary $(COVER_DIR)/rtl.info > $(COVER_DIR)/summary.txt 2>&1; \
	$(GENHTML) $(LCOV_RC) --quiet --output-directory $(COVER_DIR)/html $(COVER_DIR)/rtl.info \
	  > $(COVER_DIR)/genhtml.log 2>&1 || echo "coverage: HTML report not written (genhtml.log)"; \
	$(VERILATOR_COV) --annotate $(COVER_DIR)/annotated --annotate-min 1 $(COVER_DIR)/merged.dat \
	  > $(COVER_DIR)/annotate.log 2>&1 || echo "coverage: annotation not written (annotate.log)"; \
	status=0; \
	for kind in lines branches; do \
	  min=$(COVER_LINE_MIN); [ $$kind = lines ] || min=$(COVER_BRANCH_MIN); \
	  counts=$$(sed -n "s/^ *$$kind\.*: *[0-9.]*% (\([0-9]*\) of \([0-9]*\) $$kind)$$/\1 \2/p" \
	            $(COVER_DIR)/summary.txt); \
	  set -- $$counts; \
	  if [ $$# -ne 2 ] || [ "$$2" -eq 0 ]; then \
	    echo "coverage: no $$kind figure in $(COVER_DIR)/summary.txt"; status=1; continue; \
	  fi; \
	  percent=$$(awk -v hit=$$1 -v total=$$2 'BEGIN { printf "%.1f", 100 * hit / total }'); \
	  if [ $$(( $$1 * 100 )) -ge $$(( $$2 * min )) ]; then verdict=pass; else verdict=FAIL; status=1; fi; \
	  echo "coverage $$kind: $$percent % ($$1 of $$2), minimum $$min %, $$verdict"; \
	done; \
	if [ ! -f $(COVER_BINS_CHECK) ]; then \
	  echo "coverage: functional bins not checked, $(COVER_BINS_CHECK) is missing"; status=1; \
	elif ! python3 $(COVER_BINS_CHECK) --data $(COVER_DIR)/merged.dat --exclude $(COVER_BINS_EXCL); then \
	  echo "coverage: functional bins check failed"; status=1; \
	fi; \
	[ $$status -eq 0 ]
