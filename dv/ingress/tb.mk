# Ingress testbench
TESTS += test-ingress
LINT_BUILDS += dv/ingress/tb.f

# Cases that run an error count past its 16-bit limit, each in a simulation of its own
INGRESS_COUNT_CASES := saturating_framing saturating_tags

define run_ingress_case
	@echo "run ingress-$(1)"
	@timeout $(SIM_TIMEOUT) $(BUILD_DIR)/ingress/obj/sim +verilator+rand+reset+2 +case=$(1) \
	  +verilator+coverage+file+$(BUILD_DIR)/ingress/$(1).dat 2>&1 | tee $(BUILD_DIR)/ingress/$(1).log
	@grep -qx PASS $(BUILD_DIR)/ingress/$(1).log

endef

.PHONY: test-ingress
test-ingress:
	$(call run_tb,ingress,dv/ingress/tb.f)
	$(foreach name,$(INGRESS_COUNT_CASES),$(call run_ingress_case,$(name)))
