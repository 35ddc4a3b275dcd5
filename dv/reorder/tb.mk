# Reorder buffer testbench, at full size and at the size of the ordering proofs
TESTS += test-reorder
LINT_BUILDS += dv/reorder/tb.f dv/reorder/tb_small.f

.PHONY: test-reorder
test-reorder:
	$(call run_tb,reorder,dv/reorder/tb.f)
	$(call run_tb,reorder-small,dv/reorder/tb_small.f)
