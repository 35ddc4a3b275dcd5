# Ingress testbench
TESTS += test-ingress
LINT_BUILDS += dv/ingress/tb.f

.PHONY: test-ingress
test-ingress:
	$(call run_tb,ingress,dv/ingress/tb.f)
