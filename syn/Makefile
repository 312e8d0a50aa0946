# Narva-LDPC synthesis and layout

PROJECT := $(abspath ..)
NRV_ROOT ?= $(PROJECT)
FLOW_HOME ?= /opt/orfs/flow
WORK ?= $(PROJECT)/build/syn
NUM_CORES ?= 4
LANES ?= 16

# Units of the lookaside top, synthesized one at a time at full size. A flat
# synthesis of the whole top (about two million cells) does not finish within
# the 40-minute budget on a shared machine.
UNITS ?= nrv_dec_core nrv_rx_front nrv_dispatch nrv_iter_pool nrv_reassembly nrv_enc_path \
  nrv_dma nrv_job_queue nrv_regfile

export TMPDIR := /tmp

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
  PROJECT=$(PROJECT) NRV_ROOT=$(NRV_ROOT) NUM_CORES=$(NUM_CORES) FILELIST=rtl/lookaside.f
SYNTH_WORK = $(WORK)/synth
netlist = $(SYNTH_WORK)/results/asap7/$(1)_384/base/1_2_yosys.v

# Liberty files of one corner, as the platform lists them
corner_libs = $(shell $(ORFS) TOP=nrv_dec_core print-$(1)_LIB_FILES 2>/dev/null | sed -n 's/^$(1)_LIB_FILES: //p')

# Time one run with OpenSTA: stage, work folder, top, lane count, submodule netlists
sta_report = NRV_STAGE=$(1) NRV_RESULTS=$(2)/results/asap7/$(3)_$(4)/base NRV_TOP=$(3) \
  NRV_REPORT=$(2)/$(3)_$(4)_$(1).rpt NRV_SUBMODULES="$(5)" \
  WC_LIB_FILES="$(call corner_libs,WC)" BC_LIB_FILES="$(call corner_libs,BC)" \
  sta -no_splash -exit sta_report.tcl

.PHONY: synth pnr pnr-report gate

# Synthesize every unit at 384 lanes and time it at the slow corner. The
# check-node lane is synthesized once and linked into every lane of the
# core, because 384 flat copies would triple the core run time. OpenSTA does
# not read parameter overrides on an instance, so they are stripped from the
# lane instances before timing.
synth:
	@echo "synth: nrv_dec_cnu"
	$(ORFS) WORK_HOME=$(SYNTH_WORK) TOP=nrv_dec_cnu LANES=384 $(call netlist,nrv_dec_cnu)
	@set -e; for unit in $(UNITS); do \
	  echo "synth: $$unit at 384 lanes"; \
	  if [ $$unit = nrv_dec_core ]; then \
	    blackboxes=nrv_dec_cnu; submodules="$(call netlist,nrv_dec_cnu)"; \
	  else \
	    blackboxes=; submodules=; \
	  fi; \
	  $(ORFS) WORK_HOME=$(SYNTH_WORK) TOP=$$unit LANES=384 BLACKBOXES=$$blackboxes \
	    $(SYNTH_WORK)/results/asap7/$${unit}_384/base/1_2_yosys.v; \
	  if [ -n "$$blackboxes" ]; then \
	    sed -e '/^  nrv_dec_cnu #($$/,/^  ) /{/^  ) /!d;s/^  ) /  nrv_dec_cnu /}' $(call netlist,nrv_dec_core) \
	      > $(SYNTH_WORK)/results/asap7/nrv_dec_core_384/base/1_2_yosys_sta.v; \
	  fi; \
	  $(call sta_report,synth,$(SYNTH_WORK),$${unit},384,$$submodules); \
	done
	@head -q -n 2 $(SYNTH_WORK)/*_384_synth.rpt

# Place and route the decoder core at a reduced lane count
pnr:
	$(ORFS) WORK_HOME=$(WORK)/pnr TOP=nrv_dec_core LANES=$(LANES) finish
	@$(call sta_report,final,$(WORK)/pnr,nrv_dec_core,$(LANES))

# Report a layout run again, after any stage (synth or final)
STAGE ?= final
pnr-report:
	@$(call sta_report,$(STAGE),$(WORK)/pnr,nrv_dec_core,$(LANES))

# Run the core tests on the netlist of the last layout run, and on the RTL at the same lane count
PYTHON ?= python3
GATE_NETLIST ?= $(WORK)/pnr/results/asap7/nrv_dec_core_$(LANES)/base/1_2_yosys.v
gate:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST), run make pnr first"; exit 1; }
	cd $(PROJECT) && NRV_NETLIST=$(GATE_NETLIST) NRV_GATE_LANES=$(LANES) FLOW_HOME=$(FLOW_HOME) \
	  $(PYTHON) -m pytest -p no:cacheprovider -s -rfE dv/gate
