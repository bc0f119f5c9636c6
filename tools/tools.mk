# Simulator and synthesis lint, included by the Makefile

SIM := tools/sim.sh
ELAB := tools/elab.sh

# Read the whole design of every shipped build with synthesis lint
.PHONY: elab
elab:
	@builds=$$(scripts/builds.sh); builds_status=$$?; \
	test -n "$$builds" || { echo "elab: no builds found"; exit 1; }; \
	failed=0; count=0; \
	while read -r top lists; do \
	  count=$$((count + 1)); \
	  if $(ELAB) --top $$top --macros rtl/macros.f --log $(BUILD)/elab/$$top.log $$lists; then \
	    echo "elab $$top: ok"; \
	  else \
	    echo "elab $$top: FAIL, see $(BUILD)/elab/$$top.log"; \
	    grep -E "ERROR|Warning" $(BUILD)/elab/$$top.log | head -20; \
	    failed=$$((failed + 1)); \
	  fi; \
	done <<< "$$builds"; \
	echo "elab: $$count builds, $$failed failures"; \
	test $$failed = 0 && test $$builds_status = 0

.PHONY: tool-versions
tool-versions:
	@poppy --version
	@gatesyn --version
	@verilator --version
	@slang --version
