# Job engine testbench, and a C99 compile of the register header
TESTS += test-engine
LINT_BUILDS += dv/engine/tb.f

.PHONY: test-engine
test-engine:
	@echo "compile sw/include/ldg_regs.h"
	@$(CC) -std=c99 -pedantic -Wall -Wextra -Werror -fsyntax-only -x c sw/include/ldg_regs.h
	$(call run_tb,engine,dv/engine/tb.f)
