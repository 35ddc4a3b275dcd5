# Reorder buffer testbench, at full size, at the size of the ordering proofs and with three lanes
TESTS += test-reorder
LINT_BUILDS += dv/reorder/tb.f dv/reorder/tb_small.f dv/reorder/tb_odd.f

.PHONY: test-reorder
test-reorder:
	$(call run_tb,reorder,dv/reorder/tb.f)
	$(call run_tb,reorder-small,dv/reorder/tb_small.f)
	$(call run_tb,reorder-odd,dv/reorder/tb_odd.f)
