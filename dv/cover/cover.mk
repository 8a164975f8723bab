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
# dependencies, so its data are compared with the sources as well. Problems
# are collected in problems.txt, so that the figures are still printed.
coverage-data: $(TOP_VL_BIN) $(FAB_VL_BIN) $(DSP_VL_BIN)
	@mkdir -p $(COVER_DIR)
	@fresh() { ref=$$1; shift; for file; do [ -f "$$file" ] && [ "$$file" -nt "$$ref" ] || return 1; done; }; \
	listed() { awk -v dir=$$2 '!/^#/ && NF { print dir "/" $$1 "." $$2 ".dat" }' $$1; }; \
	problems=$(COVER_DIR)/problems.txt; : > $$problems; \
	for unit in $(UNITS); do \
	  dir=$(BUILD)/unit-vl; \
	  newest=$$(ls -t $$dir/$$unit/vtb $(COVER_CONFIG) rtl/*.sv dv/unit/$$unit/* 2>/dev/null | head -n 1); \
	  fresh $$newest $$dir/$$unit.dat $$dir/$$unit.pass || \
	    $(MAKE) --no-print-directory $$dir/$$unit.pass || echo "unit $$unit failed" >> $$problems; \
	done; \
	fresh $(TOP_VL_BIN) $$(listed $(TOP_TESTS) $(TOP_VL_DIR)/cov) || \
	  $(MAKE) --no-print-directory test-top-vl || echo "cluster runs failed" >> $$problems; \
	fresh $(FAB_VL_BIN) $$(listed $(FAB_TESTS) $(FAB_VL_DIR)/cov) || \
	  $(MAKE) --no-print-directory test-fab-vl || echo "fabric runs failed" >> $$problems; \
	fresh $(DSP_VL_BIN) $$(listed $(DSP_TESTS) $(DSP_VL_DIR)/cov) || \
	  $(MAKE) --no-print-directory test-dispatch-vl || echo "dispatcher runs failed" >> $$problems; \
	: > $(COVER_DIR)/files.txt; \
	for unit in $(UNITS); do \
	  echo $(BUILD)/unit-vl/$$unit.dat >> $(COVER_DIR)/files.txt; \
	done; \
	listed $(TOP_TESTS) $(TOP_VL_DIR)/cov >> $(COVER_DIR)/files.txt; \
	listed $(FAB_TESTS) $(FAB_VL_DIR)/cov >> $(COVER_DIR)/files.txt; \
	listed $(DSP_TESTS) $(DSP_VL_DIR)/cov >> $(COVER_DIR)/files.txt; \
	while read -r file; do \
	  [ -f "$$file" ] || echo "missing data file $$file" >> $$problems; \
	done < $(COVER_DIR)/files.txt; \
	sed 's/^/coverage: /' $$problems

# ============================================================================
# Merge and judge
# ============================================================================
# A source construct has one point per build and per configuration, told
# apart by the hierarchy and by the module name's parameter suffix. Both are
# dropped before the figures are taken, so that each construct counts once
# and is covered when any run reaches it. The functional check reads the
# merged data as written.
COVER_FLATTEN := s/\x01h\x02[^\x01']*//; \
                 s/(\x01page\x02v_[a-z]+\/[A-Za-z0-9]+(_[A-Za-z0-9]+)*)__[^\x01']*/\1/

coverage: coverage-data
	@rm -f $(COVER_DIR)/merged.dat $(COVER_DIR)/rtl.dat $(COVER_DIR)/merged.info $(COVER_DIR)/rtl.info
	@existing=$$(while read -r file; do [ -f "$$file" ] && echo $$file; done < $(COVER_DIR)/files.txt); \
	$(VERILATOR_COV) --write $(COVER_DIR)/merged.dat $$existing > $(COVER_DIR)/merge.log 2>&1 \
	  || { cat $(COVER_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }
	@LC_ALL=C sed -E "$(COVER_FLATTEN)" $(COVER_DIR)/merged.dat > $(COVER_DIR)/rtl.dat
	@$(VERILATOR_COV) --write-info $(COVER_DIR)/merged.info $(COVER_DIR)/rtl.dat >> $(COVER_DIR)/merge.log 2>&1 \
	  || { cat $(COVER_DIR)/merge.log; echo "coverage: info file not written"; exit 1; }
	@$(LCOV) $(LCOV_RC) --extract $(COVER_DIR)/merged.info '*rtl/*' \
	  -o $(COVER_DIR)/rtl.info > $(COVER_DIR)/extract.log 2>&1 \
	  || { cat $(COVER_DIR)/extract.log; echo "coverage: extract failed"; exit 1; }
	@$(LCOV) $(LCOV_RC) --summary $(COVER_DIR)/rtl.info > $(COVER_DIR)/summary.txt 2>&1; \
	$(GENHTML) $(LCOV_RC) --quiet --output-directory $(COVER_DIR)/html $(COVER_DIR)/rtl.info \
	  > $(COVER_DIR)/genhtml.log 2>&1 || echo "coverage: HTML report not written (genhtml.log)"; \
	$(VERILATOR_COV) --annotate $(COVER_DIR)/annotated --annotate-min 1 $(COVER_DIR)/rtl.dat \
	  > $(COVER_DIR)/annotate.log 2>&1 || echo "coverage: annotation not written (annotate.log)"; \
	status=0; \
	[ ! -s $(COVER_DIR)/problems.txt ] || { echo "coverage: incomplete data (problems.txt)"; status=1; }; \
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
