# Lane testbench, one simulation per named test so that every test starts from random state
TESTS += test-lane
LINT_BUILDS += dv/lane/tb.f

LANE_DIR := $(BUILD_DIR)/lane_dv

.PHONY: test-lane
test-lane:
	@mkdir -p $(LANE_DIR)
	@echo "build lane"
	@$(VERILATOR) $(SIM_FLAGS) $(WAIVERS) -f dv/lane/tb.f --Mdir $(LANE_DIR)/obj -o sim \
	  > $(LANE_DIR)/build.log 2>&1 || { cat $(LANE_DIR)/build.log; exit 1; }
	@echo "run lane"
	@$(LANE_DIR)/obj/sim +list +verilator+coverage+file+$(LANE_DIR)/list.dat > $(LANE_DIR)/tests.txt
	@passed=0; failed=0; \
	for test in $$(sed -n 's/^test //p' $(LANE_DIR)/tests.txt); do \
	  if timeout $(SIM_TIMEOUT) $(LANE_DIR)/obj/sim +verilator+rand+reset+2 +test=$$test \
	       +verilator+coverage+file+$(LANE_DIR)/$$test.dat \
	       > $(LANE_DIR)/$$test.log 2>&1 \
	     && grep -q "^lane $$test: PASS" $(LANE_DIR)/$$test.log; then \
	    passed=$$((passed + 1)); echo "lane $$test: PASS"; \
	  else \
	    failed=$$((failed + 1)); echo "lane $$test: FAIL, see $(LANE_DIR)/$$test.log"; \
	    grep -E "^lane $$test: cycle|Assertion failed|%Error" $(LANE_DIR)/$$test.log | head -4 || true; \
	  fi; \
	done; \
	echo "lane: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
