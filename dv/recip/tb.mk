# Reciprocal unit testbench
TESTS += test-recip
LINT_BUILDS += dv/recip/tb.f

.PHONY: test-recip
test-recip:
	$(call run_tb,recip,dv/recip/tb.f)
