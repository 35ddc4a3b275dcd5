# Dispatcher testbench, at full size and at the size of the ordering proofs
TESTS += test-dispatch
LINT_BUILDS += dv/dispatch/tb.f dv/dispatch/tb_small.f

.PHONY: test-dispatch
test-dispatch:
	$(call run_tb,dispatch,dv/dispatch/tb.f)
	$(call run_tb,dispatch-small,dv/dispatch/tb_small.f)
