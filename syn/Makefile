# Synthesis and layout

PROJECT := $(abspath ..)
LANES ?= 16
FLOW_HOME ?= /opt/orfs/flow
WORK := $(PROJECT)/build/syn
TOP ?= nrv_ldpc_lookaside_top

export TMPDIR := /tmp

.PHONY: synth pnr

# Synthesize the full-size design and report its timing at the slow corner
synth:
	mkdir -p $(WORK)
	yosys -l $(WORK)/synth.log -p "read_slang -I$(PROJECT)/rtl/common -f $(PROJECT)/rtl/lookaside.f --top $(TOP); \
	  synth -top $(TOP) -flatten; stat" > /dev/null
	grep -A40 "Printing statistics" $(WORK)/synth.log | tail -40

# Place and route the decoder core at a reduced lane count
pnr:
	mkdir -p $(WORK)/pnr
	$(MAKE) -C $(WORK)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT)/syn/config.mk \
	  PROJECT=$(PROJECT) LANES=$(LANES) NUM_CORES=$$(nproc) WORK_HOME=$(WORK)/pnr
