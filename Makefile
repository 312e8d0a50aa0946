# Narva-LDPC build and verification

SHELL := /bin/bash
PYTHON ?= python3
CORES := $(shell nproc)
TEST_JOBS ?= $(shell echo $$(( $(CORES) > 4 ? $(CORES) / 2 : 2 )))
export NRV_BUILD_JOBS ?= 2
BUILDS ?= lookaside inline
LANES_PNR ?= 16

TOP_lookaside := nrv_ldpc_lookaside_top
TOP_inline := nrv_ldpc_inline_top
TOP_core := nrv_dec_core
SVA_lookaside := rtl/sva.f
SVA_inline := rtl/sva_inline.f

export TMPDIR := /tmp
export PYTHONPATH := $(CURDIR)/dv:$(CURDIR)/dv/model:$(PYTHONPATH)

.PHONY: all ci lint test test-long elab fer synth pnr gate formal mutants coverage clean gen

all: lint test elab

# Everything the per-landing CI runs. The proofs start first and run beside the other targets,
# because the three scoreboard proofs keep a core busy for five to seven minutes each. Each step
# reports its processor time, which stays meaningful on a shared machine.
CI_STEPS := lint test coverage elab mutants
CI_TIME = TIMEFORMAT="ci: $(1) took %0R s of wall time, %0U s user and %0S s system processor time"

ci:
	@mkdir -p build
	@echo "ci: formal started beside $(CI_STEPS)"
	@$(call CI_TIME,formal); { time $(MAKE) --no-print-directory formal > build/formal.log 2>&1; } \
	  2> build/formal.time & formal=$$!; \
	  status=0; \
	  for step in $(CI_STEPS); do \
	    $(call CI_TIME,$$step); time $(MAKE) --no-print-directory $$step || { status=1; break; }; \
	  done; \
	  echo "ci: waiting for formal"; wait $$formal || status=1; \
	  cat build/formal.log build/formal.time; exit $$status

# Generated constant tables
gen:
	$(PYTHON) scripts/gen_bg_rom.py rtl/core/nrv_bg_rom.v
	$(PYTHON) scripts/gen_schedule.py

# Verilator -Wall and slang on every shipped build
lint: $(addprefix lint-,$(BUILDS))
	@echo "lint: passed"

lint-%:
	@echo "lint: verilator $*"
	verilator --lint-only -Wall -Irtl/common rtl/lint_waivers.vlt -f rtl/$*.f --top-module $(TOP_$*)
	@echo "lint: verilator $* with checkers"
	verilator --lint-only -Wall -Irtl/common rtl/lint_waivers.vlt -f rtl/$*.f -f $(SVA_$*) --top-module $(TOP_$*)
	@echo "lint: slang $*"
	slang -q -Irtl/common -f rtl/$*.f -f $(SVA_$*) --top $(TOP_$*)

# Self-checking unit and top-level tests; every build also writes coverage data
test:
	@mkdir -p build/sim
	rm -f build/sim/*/coverage_*.dat build/sim/timing.tsv
	$(PYTHON) -m pytest -p no:cacheprovider -n $(TEST_JOBS) --dist loadgroup -rfE --durations=15 -m "not long" dv/tests
	@echo "test: model, step, wall seconds, processor seconds"
	@sort -t$$'\t' -k4,4 -rn build/sim/timing.tsv

# Tests too long for every landing (the 16-bit ring index wrap and the 384-lane inline multi-block case)
test-long:
	$(PYTHON) -m pytest -p no:cacheprovider -rfE -m long dv/tests

# Yosys reads each build and rejects latches, loops, undriven and multiply driven nets, builds side by side
elab:
	@$(MAKE) --no-print-directory -j 2 $(addprefix elab-,$(BUILDS))
	@echo "elab: passed"

elab-%:
	@mkdir -p build/elab
	@echo "elab: $*"
	yosys -q -l build/elab/$*.log -p "read_slang -Irtl/common -f rtl/$*.f --top $(TOP_$*); \
	  hierarchy -check -top $(TOP_$*); proc; flatten; opt_clean; check -assert -nolatches"

# Frame error rate of the fixed-point model against the floating-point peer
fer:
	$(PYTHON) dv/fer.py

# SymbiYosys proofs at small sizes
FORMAL_JOBS := $(basename $(notdir $(wildcard formal/*.sby)))

# Run the proofs side by side, longest first, each in its own folder
formal:
	@$(MAKE) --no-print-directory -j $(CORES) $(addprefix formal-,scoreboard_cover scoreboard_stream scoreboard \
	  $(filter-out scoreboard scoreboard_cover scoreboard_stream,$(FORMAL_JOBS)))
	@echo "formal: passed"

formal-%:
	@mkdir -p build/formal
	@echo "formal: $* started"
	@sby -f -d build/formal/$* formal/$*.sby > build/formal/$*.log 2>&1 || \
	  { tail -n 30 build/formal/$*.log; echo "formal: $* failed"; exit 1; }
	@grep -h "DONE" build/formal/$*.log | tail -n 1

# Line, branch and cover-point coverage from the data that make test left
coverage:
	$(PYTHON) scripts/coverage.py

# One-line RTL faults of the units whose own tests pass
mutants:
	$(PYTHON) scripts/mutants.py run

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr LANES=$(LANES_PNR)

gate:
	$(MAKE) -C syn gate LANES=$(LANES_PNR)

clean:
	rm -rf build
