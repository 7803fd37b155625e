# ============================================================================
# check.mk : presence of the simulator and synthesis tools
# ============================================================================
include tools/flow.mk

.PHONY: check
check:
	@command -v $(SIMULATOR) >/dev/null || { echo "ci: $(SIMULATOR) not found"; exit 1; }
	@command -v $(SYNTHESIS) >/dev/null || { echo "ci: $(SYNTHESIS) not found"; exit 1; }
