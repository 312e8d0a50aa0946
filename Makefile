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

# Everything the per-landing CI runs. Each step uses every core, and the proofs run beside the steps
# at the lowest priority, so they take the cores that a step leaves idle and finish on all cores at the
# end. The proofs get a session of their own because the kernel shares processor time between sessions
# (autogroups) before it looks at nice values, and each mutant test runs in a session of its own. Each step
# is timed in a subshell of its own, so that the proofs' processor time is never counted in the step during
# which they end.
CI_STEPS := lint elab test coverage mutants
CI_TIME = TIMEFORMAT="ci: $(1) took %0R s of wall time, %0U s user and %0S s system processor time"

ci:
	@mkdir -p build
	@rm -f build/ci_times.log
	@echo "ci: $(CI_STEPS) on $(CORES) cores, formal beside them at the lowest priority"
	@$(call CI_TIME,formal); { time setsid -w bash -c 'echo 19 > /proc/self/autogroup 2> /dev/null; \
	  exec nice -n 19 $(MAKE) --no-print-directory formal' > build/formal.log 2>&1; } 2> build/formal.time & formal=$$!; \
	  status=0; \
	  for step in $(CI_STEPS); do \
	    ( $(call CI_TIME,$$step); time $(MAKE) --no-print-directory $$step 2>&3 ) 3>&2 2>> build/ci_times.log || status=1; \
	    tail -n 1 build/ci_times.log; \
	    [ $$status = 0 ] || { echo "ci: $$step failed"; break; }; \
	  done; \
	  echo "ci: waiting for formal"; wait $$formal || status=1; \
	  cat build/formal.log; cat build/formal.time >> build/ci_times.log; \
	  echo "ci: step times"; cat build/ci_times.log; \
	  awk -v wall=$$SECONDS '{ user += $$9; sys_time += $$13 } END { printf "ci: total %d s of wall time, %d s user and %d s system processor time\n", wall, user, sys_time }' build/ci_times.log; \
	  exit $$status

# Generated constant tables
gen:
	$(PYTHON) scripts/gen_bg_rom.py rtl/core/nrv_bg_rom.v
	$(PYTHON) scripts/gen_schedule.py

# Verilator -Wall and slang on every shipped build, the runs side by side
LINT_RUNS := $(foreach build,$(BUILDS),$(addprefix lint-$(build).,rtl checkers slang))

lint:
	@$(MAKE) --no-print-directory -j $(CORES) -O $(LINT_RUNS)
	@echo "lint: passed"

lint-%: lint-%.rtl lint-%.checkers lint-%.slang ;

lint-%.rtl:
	@echo "lint: verilator $*"
	verilator --lint-only -Wall -Irtl/common rtl/lint_waivers.vlt -f rtl/$*.f --top-module $(TOP_$*)

lint-%.checkers:
	@echo "lint: verilator $* with checkers"
	verilator --lint-only -Wall -Irtl/common rtl/lint_waivers.vlt -f rtl/$*.f -f $(SVA_$*) --top-module $(TOP_$*)

lint-%.slang:
	@echo "lint: slang $*"
	slang -q -Irtl/common -f rtl/$*.f -f $(SVA_$*) --top $(TOP_$*)

# Self-checking unit and top-level tests; every build also writes coverage data
test:
	@mkdir -p $${NRV_BUILD_ROOT:-build/sim}
	rm -f $${NRV_BUILD_ROOT:-build/sim}/*/coverage_*.dat $${NRV_BUILD_ROOT:-build/sim}/timing.tsv
	$(PYTHON) -m pytest -p no:cacheprovider -n $(TEST_JOBS) --dist loadgroup --no-loadscope-reorder -rfE --durations=15 -m "not long" dv/tests
	@echo "test: model, step, wall seconds, processor seconds"
	@sort -t$$'\t' -k4,4 -rn $${NRV_BUILD_ROOT:-build/sim}/timing.tsv

# Tests too long for every landing (the 16-bit ring index wrap and the 384-lane inline multi-block case)
test-long:
	$(PYTHON) -m pytest -p no:cacheprovider -rfE -m long dv/tests

# Yosys reads each build and rejects latches, loops, undriven and multiply driven nets, builds side by side.
# The builds are read at 128 lanes, which takes about a seventh of the processor time of 384 lanes. Every
# generate branch that 384 lanes selects is also built at 128, and above 64 lanes a decoder column spans
# more than one input beat, as at 384.
LANES_ELAB ?= 128
ELAB_JOBS := $(shell echo $$(( $(CORES) < 2 ? 1 : 2 )))

elab:
	@$(MAKE) --no-print-directory -j $(ELAB_JOBS) $(addprefix elab-,$(BUILDS))
	@echo "elab: passed"

elab-%:
	@mkdir -p build/elab
	@echo "elab: $*"
	@TIMEFORMAT="elab: $* took %0R s of wall time, %0U s user and %0S s system processor time"; \
	  time yosys -q -l build/elab/$*.log -p "read_slang -DNRV_LANES=$(LANES_ELAB) -Irtl/common -f rtl/$*.f --top $(TOP_$*); \
	  hierarchy -check -top $(TOP_$*); proc; flatten; opt_clean; check -assert -nolatches"

# Frame error rate of the fixed-point model against the floating-point peer
fer:
	$(PYTHON) dv/fer.py

# SymbiYosys proofs at small sizes
FORMAL_JOBS := $(basename $(notdir $(wildcard formal/*.sby)))

# Run the proofs side by side, longest first by measured processor time, each in its own folder
FORMAL_ORDER := scoreboard scoreboard_stream scoreboard_cover reassembly scoreboard_issue reassembly_order reassembly_retire

formal:
	@$(MAKE) --no-print-directory -j $(CORES) $(addprefix formal-,$(filter $(FORMAL_JOBS),$(FORMAL_ORDER)) \
	  $(filter-out $(FORMAL_ORDER),$(FORMAL_JOBS)))
	@echo "formal: passed"

formal-%:
	@mkdir -p build/formal
	@echo "formal: $* started"
	@TIMEFORMAT="formal: $* took %0R s of wall time, %0U s user and %0S s system processor time"; \
	  time sby -f -d build/formal/$* formal/$*.sby > build/formal/$*.log 2>&1 || \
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
