# Line, branch and test-plan coverage over the coverage files that make test leaves behind.
# The unit files expected are those named in the dry run of TESTS. COVER_TOP is expanded late
# because TOP_DIR comes from a file included after this one.
COVER_DIR := $(BUILD_DIR)/coverage_report
COVER_TOP = $(if $(wildcard rtl/ldg_top.sv),--top-dir $(TOP_DIR) --top-index $(TOP_CASES)/index.txt \
  --top-known $(TOP_KNOWN) --top-groups "$(TOP_GROUPS)")

.PHONY: coverage
coverage:
	@units=$$($(MAKE) -n --no-print-directory $(TESTS) | grep -o '+verilator+coverage+file+[^ ]*' | \
	  grep -v '\$$' | sed 's/^+verilator+coverage+file+//' | sort -u); \
	test -n "$$units" || { echo "coverage: no unit-test coverage files named by make -n $(TESTS)"; exit 1; }; \
	$(PYTHON) dv/cover/coverage.py --out $(COVER_DIR) --exclusions dv/cover/exclusions.tsv \
	  --plan doc/test_plan.rst --lane-dir $(LANE_DIR) $(COVER_TOP) $$units
