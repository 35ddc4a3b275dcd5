# Formal proofs at LDG_CFG_FORMAL
FORMAL_JOBS ?= 3
FORMAL_TASKS := order:kind chan:kind order:cover chan:cover

.PHONY: formal
formal:
	@dv/formal/run_proofs.sh $(BUILD_DIR)/formal $(FORMAL_JOBS) $(FORMAL_TASKS)
