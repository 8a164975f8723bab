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
COVER_L2_FILES    := *rtl/sau_l2*
VERILATOR_COV     ?= verilator_coverage
LCOV              ?= lcov
GENHTML           ?= genhtml
LCOV_RC           := --rc branch_coverage=1

# Blocks whose runs are gathered. CI takes them all; a shorter list gives a
# quick look at one block, whose overall figures then fail.
COVER_BLOCKS      ?= unit top fab dispatch l2
COVER_BINS_NEEDED := $(if $(filter top,$(COVER_BLOCKS)),$(TOP_VL_BIN)) \
                     $(if $(filter fab,$(COVER_BLOCKS)),$(FAB_VL_BIN)) \
                     $(if $(filter dispatch,$(COVER_BLOCKS)),$(DSP_VL_BIN)) \
                     $(if $(filter l2,$(COVER_BLOCKS)),$(L2_VL_BIN))

.PHONY: coverage coverage-data

# ============================================================================
# Data of the passing runs
# ============================================================================
# Every Verilator run of `make test` writes its own data file, and a run that
# fails leaves none. The runs are redone only when a file is missing or older
# than its binary, so CI runs each test once. A unit binary has no make
# dependencies, so its data are compared with the sources as well. Problems
# are collected in problems.txt, so that the figures are still printed.
coverage-data: $(COVER_BINS_NEEDED)
	@mkdir -p $(COVER_DIR)
	@fresh() { ref=$$1; shift; for file; do [ -f "$$file" ] && [ "$$file" -nt "$$ref" ] || return 1; done; }; \
	listed() { awk -v dir=$$2 '!/^#/ && NF { print dir "/" $$1 "." $$2 ".dat" }' $$1; }; \
	wanted() { case " $(COVER_BLOCKS) " in *" $$1 "*) return 0 ;; esac; return 1; }; \
	problems=$(COVER_DIR)/problems.txt; : > $$problems; \
	: > $(COVER_DIR)/files.txt; \
	if wanted unit; then \
	  for unit in $(UNITS); do \
	    dir=$(BUILD)/unit-vl; \
	    newest=$$(ls -t $$dir/$$unit/vtb $(COVER_CONFIG) rtl/*.sv dv/unit/$$unit/* 2>/dev/null | head -n 1); \
	    fresh $$newest $$dir/$$unit.dat $$dir/$$unit.pass || \
	      $(MAKE) --no-print-directory $$dir/$$unit.pass || echo "unit $$unit failed" >> $$problems; \
	    echo $$dir/$$unit.dat >> $(COVER_DIR)/files.txt; \
	  done; \
	fi; \
	if wanted top; then \
	  fresh $(TOP_VL_BIN) $$(listed $(TOP_TESTS) $(TOP_VL_DIR)/cov) || \
	    $(MAKE) --no-print-directory test-top-vl || echo "cluster runs failed" >> $$problems; \
	  listed $(TOP_TESTS) $(TOP_VL_DIR)/cov >> $(COVER_DIR)/files.txt; \
	fi; \
	if wanted fab; then \
	  fresh $(FAB_VL_BIN) $$(listed $(FAB_TESTS) $(FAB_VL_DIR)/cov) || \
	    $(MAKE) --no-print-directory test-fab-vl || echo "fabric runs failed" >> $$problems; \
	  listed $(FAB_TESTS) $(FAB_VL_DIR)/cov >> $(COVER_DIR)/files.txt; \
	fi; \
	if wanted dispatch; then \
	  fresh $(DSP_VL_BIN) $$(listed $(DSP_TESTS) $(DSP_VL_DIR)/cov) || \
	    $(MAKE) --no-print-directory test-dispatch-vl || echo "dispatcher runs failed" >> $$problems; \
	  listed $(DSP_TESTS) $(DSP_VL_DIR)/cov >> $(COVER_DIR)/files.txt; \
	fi; \
	if wanted l2; then \
	  fresh $(L2_VL_BIN) $$(listed $(L2_TESTS) $(L2_VL_DIR)/cov) || \
	    $(MAKE) --no-print-directory test-l2-vl || echo "L2 runs failed" >> $$problems; \
	  listed $(L2_TESTS) $(L2_VL_DIR)/cov >> $(COVER_DIR)/files.txt; \
	fi; \
	[ -s $(COVER_DIR)/files.txt ] || echo "no block selected in COVER_BLOCKS" >> $$problems; \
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
# merged data as written. The L2's files are summed apart as well, once with
# every run and once with the L2 runs alone, and a summary that could not be
# written fails when it is judged.
COVER_FLATTEN := s/\x01h\x02[^\x01']*//; \
                 s/(\x01page\x02v_[a-z]+\/[A-Za-z0-9]+(_[A-Za-z0-9]+)*)__[^\x01']*/\1/

coverage: coverage-data
	@rm -f $(COVER_DIR)/merged.dat $(COVER_DIR)/rtl.dat $(COVER_DIR)/merged.info $(COVER_DIR)/rtl.info \
	  $(COVER_DIR)/summary.txt $(COVER_DIR)/l2.info $(COVER_DIR)/l2_summary.txt $(COVER_DIR)/l2_runs.dat \
	  $(COVER_DIR)/l2_runs.info $(COVER_DIR)/l2_runs_summary.txt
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
	  > $(COVER_DIR)/annotate.log 2>&1 || echo "coverage: annotation not written (annotate.log)"
	@if [ -n "$(filter l2,$(COVER_BLOCKS))" ]; then \
	  $(LCOV) $(LCOV_RC) --extract $(COVER_DIR)/rtl.info '$(COVER_L2_FILES)' -o $(COVER_DIR)/l2.info \
	    >> $(COVER_DIR)/extract.log 2>&1 && \
	  $(LCOV) $(LCOV_RC) --summary $(COVER_DIR)/l2.info > $(COVER_DIR)/l2_summary.txt 2>&1; \
	  l2_runs=$$(grep '^$(L2_VL_DIR)/' $(COVER_DIR)/files.txt | while read -r file; do [ -f "$$file" ] && echo $$file; done); \
	  $(VERILATOR_COV) --write $(COVER_DIR)/l2_runs.dat $$l2_runs >> $(COVER_DIR)/merge.log 2>&1 && \
	  LC_ALL=C sed -E "$(COVER_FLATTEN)" -i $(COVER_DIR)/l2_runs.dat && \
	  $(VERILATOR_COV) --write-info $(COVER_DIR)/l2_runs.info $(COVER_DIR)/l2_runs.dat >> $(COVER_DIR)/merge.log 2>&1 && \
	  $(LCOV) $(LCOV_RC) --extract $(COVER_DIR)/l2_runs.info '$(COVER_L2_FILES)' -o $(COVER_DIR)/l2_runs.info \
	    >> $(COVER_DIR)/extract.log 2>&1 && \
	  $(LCOV) $(LCOV_RC) --summary $(COVER_DIR)/l2_runs.info > $(COVER_DIR)/l2_runs_summary.txt 2>&1; \
	fi; true
	@status=0; \
	[ ! -s $(COVER_DIR)/problems.txt ] || { echo "coverage: incomplete data (problems.txt)"; status=1; }; \
	judge() { \
	  summary=$$1; label=$$2; judged=$$3; \
	  for kind in lines branches; do \
	    min=$(COVER_LINE_MIN); [ $$kind = lines ] || min=$(COVER_BRANCH_MIN); \
	    counts=$$(sed -n "s/^ *$$kind\.*: *[0-9.]*% (\([0-9]*\) of \([0-9]*\) $$kind)$$/\1 \2/p" $$summary 2>/dev/null); \
	    set -- $$counts; \
	    if [ $$# -ne 2 ] || [ "$$2" -eq 0 ]; then \
	      echo "coverage: no $$label$$kind figure in $$summary"; status=1; continue; \
	    fi; \
	    percent=$$(awk -v hit=$$1 -v total=$$2 'BEGIN { printf "%.1f", 100 * hit / total }'); \
	    if [ $$judged -eq 0 ]; then verdict="not judged"; \
	    elif [ $$(( $$1 * 100 )) -ge $$(( $$2 * min )) ]; then verdict="minimum $$min %, pass"; \
	    else verdict="minimum $$min %, FAIL"; status=1; fi; \
	    echo "coverage $$label$$kind: $$percent % ($$1 of $$2), $$verdict"; \
	  done; \
	}; \
	judge $(COVER_DIR)/summary.txt "" 1; \
	if [ -n "$(filter l2,$(COVER_BLOCKS))" ]; then \
	  judge $(COVER_DIR)/l2_summary.txt "L2 " 1; \
	  judge $(COVER_DIR)/l2_runs_summary.txt "L2 top-level runs alone, " 0; \
	fi; \
	if [ ! -f $(COVER_BINS_CHECK) ]; then \
	  echo "coverage: functional bins not checked, $(COVER_BINS_CHECK) is missing"; status=1; \
	elif ! python3 $(COVER_BINS_CHECK) --data $(COVER_DIR)/merged.dat --exclude $(COVER_BINS_EXCL); then \
	  echo "coverage: functional bins check failed"; status=1; \
	fi; \
	[ $$status -eq 0 ]
