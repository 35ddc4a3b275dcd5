# Output side testbench: demapper, precoder output and formatter
TESTS += test-demap
LINT_BUILDS += dv/demap/tb.f

.PHONY: test-demap
test-demap:
	$(call run_tb,demap,dv/demap/tb.f)
