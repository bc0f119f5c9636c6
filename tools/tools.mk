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
	@eqcheck --version
	@laypnr -version

SYNTH := tools/synth.sh
SYNTH_SDC ?= syn/mcx.sdc
SYNTH_THREADS ?= $(JOBS)
SYNTH_MEMORY_MAX_BITS ?= 4096
SYNTH_TOPS ?=
SYNTH_KEEP ?= mcx_gcm_lane
SYNTH_MOCK_LARGE_MEMORIES ?= 0
SYNTH_OPTIONS = --sdc $(SYNTH_SDC) --macros rtl/macros.f --threads $(SYNTH_THREADS) \
  --memory-bits $(SYNTH_MEMORY_MAX_BITS) $(if $(filter 1,$(SYNTH_MOCK_LARGE_MEMORIES)),--mock-memories)

# Synthesize and time the full design at the slow corner
.PHONY: synth
synth:
	@test -f rtl/mcx_top.f || { echo "synth: rtl/mcx_top.f is missing"; exit 1; }
	$(SYNTH) --top mcx_top $(SYNTH_OPTIONS) --keep $(SYNTH_KEEP) --out $(BUILD)/synth/mcx_top rtl/mcx_top.f

# Synthesize every unit top on its own, or those of SYNTH_TOPS
.PHONY: synth-units
synth-units:
	@builds=$$(scripts/builds.sh | grep -v '^mcx_top '); \
	test -n "$$builds" || { echo "synth-units: no builds found"; exit 1; }; \
	failed=0; count=0; \
	while read -r top lists; do \
	  case " $(SYNTH_TOPS) " in "  "|*" $$top "*) ;; *) continue ;; esac; \
	  count=$$((count + 1)); \
	  $(SYNTH) --top $$top $(SYNTH_OPTIONS) --out $(BUILD)/synth/$$top $$lists || failed=$$((failed + 1)); \
	done <<< "$$builds"; \
	echo "synth-units: $$count tops, $$failed failures"; \
	test $$failed = 0

PNR_BLOCKS ?=
PNR_CORES ?= 4
PNR_JOBS ?= 1

# Synthesize and lay out every block of pnr/blocks, or those of PNR_BLOCKS, PNR_JOBS at a time
.PHONY: pnr-layout
pnr-layout:
	tools/pnr_blocks.sh --jobs $(PNR_JOBS) --cores $(PNR_CORES) --build $(BUILD) --python $(PYTHON) \
	  --blocks "$(PNR_BLOCKS)"

# Equivalence and gate-level simulation, part of the layout sign-off
EQCHECK_DIR ?= $(BUILD)/pnr
EQCHECK_NETLIST ?= routed
EQCHECK_BLOCKS ?=
EQCHECK_WALL ?= 1800
EQCHECK_THREADS ?= 3
EQCHECK_MUTANT ?= yes
EQCHECK_JOBS ?= 1
GLS_NETLIST ?= $(BUILD)/synth/mcx_top/mcx_top.v
GLS_TEST ?= top_smoke_outbound
GLS_SEED ?= 1
GLS_THREADS ?= 3
GLS_MAX_CYCLES ?= 40000
GLS_UNITS ?=

# Prove every block netlist under EQCHECK_DIR equal to its RTL
.PHONY: eqcheck
eqcheck:
	tools/eqcheck_blocks.sh --dir $(EQCHECK_DIR) --out $(BUILD)/eqcheck --netlist $(EQCHECK_NETLIST) \
	  --blocks "$(EQCHECK_BLOCKS)" --wall $(EQCHECK_WALL) --threads $(EQCHECK_THREADS) \
	  --jobs $(EQCHECK_JOBS) --mutant $(EQCHECK_MUTANT)

# Run a top-level test on the netlist of mcx_top from unknown state
.PHONY: gls
gls:
	tools/gls.sh --netlist $(GLS_NETLIST) --test $(GLS_TEST) --seed $(GLS_SEED) --threads $(GLS_THREADS) \
	  --max-cycles $(GLS_MAX_CYCLES) --out $(BUILD)/gls/$(GLS_TEST)_s$(GLS_SEED)

# The same test and port check on the RTL, with the modules of the GLS_UNITS netlists in gates
.PHONY: gls-rtl
gls-rtl:
	tools/gls.sh --rtl $(foreach unit,$(GLS_UNITS),--unit $(unit)) --test $(GLS_TEST) --seed $(GLS_SEED) \
	  --threads $(GLS_THREADS) --max-cycles $(GLS_MAX_CYCLES) --out $(BUILD)/gls/$(GLS_TEST)_rtl$(if $(GLS_UNITS),_units)_s$(GLS_SEED)

# Layout sign-off: every block laid out and proved equal to its RTL, then the netlist test of make synth
.PHONY: pnr
pnr:
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory eqcheck EQCHECK_BLOCKS="$(PNR_BLOCKS)"
	$(MAKE) --no-print-directory gls
	$(MAKE) --no-print-directory gls GLS_TEST=top_smoke_chacha_outbound
