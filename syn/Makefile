# Narva-LDPC synthesis and layout

PROJECT := $(abspath ..)
NRV_ROOT ?= $(PROJECT)
FLOW_HOME ?= /opt/orfs/flow
WORK ?= $(PROJECT)/build/syn
NUM_CORES ?= 4
LANES ?= 16

# Units of both tops, each synthesized on its own at 384 lanes. A flat
# synthesis of a whole top (about two million cells) does not finish within
# the 40-minute budget on a shared machine.
UNITS_ALL := nrv_dec_cnu nrv_dec_half nrv_dec_core nrv_rx_front nrv_dispatch nrv_iter_pool nrv_reassembly \
  nrv_enc_path nrv_dma nrv_job_queue nrv_regfile nrv_regfile_inline nrv_cmd_fifo nrv_inline_in \
  nrv_inline_out
UNITS ?= $(UNITS_ALL)

# Levels above the units, synthesized with their units as black boxes and
# timed with the units' timing models, in this order
GLUE_ALL := nrv_dec_path nrv_sys_shell nrv_sys_shell_inline nrv_ldpc_lookaside_top nrv_ldpc_inline_top
GLUE ?= $(GLUE_ALL)

# Module, file list, top parameters and black boxes of each run
module = $(or $(module_$(1)),$(1))
filelist = $(or $(filelist_$(1)),rtl/lookaside.f)
module_nrv_regfile_inline := nrv_regfile
params_nrv_regfile_inline := ENCODER 0 INLINE 1
filelist_nrv_regfile_inline := rtl/inline.f
filelist_nrv_cmd_fifo := rtl/inline.f
filelist_nrv_inline_in := rtl/inline.f
filelist_nrv_inline_out := rtl/inline.f
filelist_nrv_ldpc_inline_top := rtl/inline.f
module_nrv_sys_shell_inline := nrv_sys_shell
params_nrv_sys_shell_inline := ENCODER 0 INLINE 1
filelist_nrv_sys_shell_inline := rtl/inline.f
# A lane half takes the port copies that nrv_dec_core gives it at 384 lanes
params_nrv_dec_half := POST_COPIES 4 QBUF_COPIES 4 MIN_COPIES 2 IB_COPIES 3 SIGN_COPIES 2
blackboxes_nrv_dec_half := nrv_dec_cnu
blackboxes_nrv_dec_core := nrv_dec_half
blackboxes_nrv_dec_path := nrv_dispatch nrv_rx_front nrv_dec_core nrv_iter_pool nrv_reassembly
blackboxes_nrv_sys_shell := nrv_regfile nrv_dma nrv_dec_path
blackboxes_nrv_sys_shell_inline := nrv_regfile nrv_dma nrv_dec_path
blackboxes_nrv_ldpc_lookaside_top := nrv_sys_shell nrv_job_queue nrv_enc_path
blackboxes_nrv_ldpc_inline_top := nrv_sys_shell nrv_cmd_fifo nrv_inline_in nrv_inline_out

# Black boxes timed by another run's model than their own module name
model_nrv_sys_shell_inline_nrv_regfile := nrv_regfile_inline
model_nrv_ldpc_inline_top_nrv_sys_shell := nrv_sys_shell_inline
model_name = $(or $(model_$(1)_$(2)),$(2))

export TMPDIR := /tmp

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
  PROJECT=$(PROJECT) NRV_ROOT=$(NRV_ROOT) NUM_CORES=$(NUM_CORES)
SYNTH_WORK = $(WORK)/synth
MODELS = $(SYNTH_WORK)/models
netlist = $(SYNTH_WORK)/results/asap7/$(1)_384/base/1_2_yosys.v

# Liberty files of one corner, as the platform lists them
corner_libs = $(shell $(ORFS) TOP=nrv_dec_core print-$(1)_LIB_FILES 2>/dev/null | sed -n 's/^$(1)_LIB_FILES: //p')

# Time one run with OpenSTA: stage, work folder, run name, lane count
sta_report = NRV_STAGE=$(1) NRV_RESULTS=$(2)/results/asap7/$(3)_$(4)/base NRV_TOP=$(call module,$(3)) \
  NRV_REPORT=$(2)/$(3)_$(4)_$(1).rpt \
  WC_LIB_FILES="$(call corner_libs,WC)" BC_LIB_FILES="$(call corner_libs,BC)" \
  sta -no_splash -exit sta_report.tcl

.PHONY: synth pnr pnr-core pnr-report gate FORCE

# Synthesize every unit and glue level at 384 lanes, time each at the slow
# corner and collect the figures in one summary
synth: $(SYNTH_WORK)/summary.rpt

# The summary covers every run of both tops. Runs left out of UNITS and GLUE
# keep the report and model of their last run, so that one unit or glue level
# can be synthesized again without the units below it.
RUNS = $(UNITS) $(GLUE)
report = $(SYNTH_WORK)/$(1)_384_synth.rpt

$(SYNTH_WORK)/summary.rpt: $(foreach run,$(RUNS),$(call report,$(run))) FORCE
	@NRV_STAGE=summary NRV_REPORT=$@ \
	  NRV_REPORTS="$(foreach run,$(UNITS_ALL) $(GLUE_ALL),$(call report,$(run)))" \
	  sta -no_splash -exit sta_report.tcl
	@cat $@

# Glue levels need the models of their units
$(foreach run,$(GLUE) nrv_dec_half nrv_dec_core,$(eval $(SYNTH_WORK)/$(run)_384_synth.rpt: \
  $(foreach box,$(blackboxes_$(run)),$(MODELS)/$(call model_name,$(run),$(box)).lib)))

# A model is written again only by a run named in UNITS or GLUE. Every other
# model is read as it is, and a missing one stops the run.
$(foreach run,$(RUNS),$(eval $(MODELS)/$(run).lib: $(call report,$(run)) ;))
$(MODELS)/%.lib:
	@test -f $@ || { echo "synth: no model of $*, run make synth UNITS=$* GLUE= first"; exit 1; }

# Synthesize one run, strip the parameter overrides of black-box instances
# (OpenSTA does not read them), point each black box at its model, then time
# the run and write its own model
$(SYNTH_WORK)/%_384_synth.rpt: FORCE
	@echo "synth: $* at 384 lanes"
	$(ORFS) WORK_HOME=$(SYNTH_WORK) TOP=$(call module,$*) NICKNAME=$* FILELIST=$(call filelist,$*) \
	  TOP_PARAMS="$(params_$*)" BLACKBOXES="$(blackboxes_$*)" LANES=384 $(call netlist,$*)
	@mkdir -p $(MODELS)
	awk '/^  [A-Za-z0-9_$$]+ #\($$/ {name = $$1; skip = 1; next} \
	  skip && /^  \) / {sub(/^  \) /, "  " name " "); skip = 0} !skip {print}' $(call netlist,$*) \
	  $(foreach box,$(blackboxes_$*),| sed 's/^  $(box) /  $(call model_name,$*,$(box)) /') \
	  > $(SYNTH_WORK)/results/asap7/$*_384/base/1_2_yosys_sta.v
	NRV_MODELS="$(foreach box,$(blackboxes_$*),$(MODELS)/$(call model_name,$*,$(box)).lib)" \
	  NRV_MODEL_OUT=$(MODELS)/$*.lib NRV_MODEL_NAME=$* $(call sta_report,synth,$(SYNTH_WORK),$*,384)

FORCE:

# Layout runs, each a unit of the architecture at the reduced lane count and
# from the same configuration and constraints. The decoder core is laid out
# as its four units, because the whole 16-lane core (about 67,000 cells) runs
# out of memory in detailed routing. The DMA engine is laid out as its
# arbiter and its read and write channels, of which it holds four each, and
# rate recovery as its setup, gather, update and drain modules. Every other
# unit is laid out whole, also the job queue and the HARQ combiner a little
# past 40,000 cells.
PNR_CORE_UNITS := nrv_dec_input nrv_layer_sched nrv_dec_datapath nrv_dec_output
PNR_BLOCKS := nrv_iter_pool nrv_dispatch nrv_reassembly nrv_harq_combine nrv_harq_expand \
  nrv_harq_compress nrv_tb_params nrv_seg_tx nrv_ldpc_encoder nrv_rate_match nrv_dma_arbiter nrv_dma_rd_chan nrv_dma_wr_chan \
  nrv_job_queue nrv_regfile nrv_regfile_inline nrv_cmd_fifo nrv_inline_in nrv_inline_out nrv_rate_recover_setup nrv_rate_recover_update \
  nrv_rate_recover_drain nrv_rate_recover_gather
PNR_UNITS ?= $(PNR_CORE_UNITS) $(PNR_BLOCKS)

# Runs whose detailed router needs half or more of a 24 GB machine (about
# 28,000 cells and up), laid out one at a time with every core before the
# others
PNR_ALONE := nrv_layer_sched nrv_dispatch nrv_dma_rd_chan nrv_dma_wr_chan nrv_job_queue nrv_harq_combine \
  nrv_rate_recover_gather
PNR_WORK = $(WORK)/pnr
PNR_JOBS ?= 2
PNR_CORES ?= 4
PNR_ALONE_CORES ?= $(shell nproc)
pnr_results = $(PNR_WORK)/results/asap7/$(1)_$(LANES)/base
pnr_report = $(PNR_WORK)/$(1)_$(LANES)_final.rpt
pnr_reports = $(foreach unit,$(PNR_UNITS),$(call pnr_report,$(unit)))
core_reports = $(foreach unit,$(PNR_CORE_UNITS),$(call pnr_report,$(unit)))

# Report one unit at a stage, with its routed net count after layout
unit_report = $(if $(filter final,$(2)),NRV_STAGE=nets NRV_RESULTS=$(call pnr_results,$(1)) NRV_TOP=$(call module,$(1)) \
  NRV_REPORT=$(PNR_WORK)/$(1)_$(LANES)_nets.txt openroad -no_splash -exit sta_report.tcl && ) \
  NRV_NETS=$(PNR_WORK)/$(1)_$(LANES)_nets.txt $(call sta_report,$(2),$(PNR_WORK),$(1),$(LANES))

# Time the core assembled from its glue and the routed units. The glue, with
# both lane halves flattened into it, is mapped to cells with the units as
# black boxes, whose parameter overrides are stripped for OpenSTA. Each unit's
# clock pin then gets a chain of balance cells, so that the registers of every
# unit see the clock at the latency of the latest unit. The chains are sized
# again from the latencies that the assembled core measured, until they no
# longer change or after three timing runs.
PNR_GLUE = $(PNR_WORK)/nrv_dec_core_$(LANES)_glue.v
PNR_CORE = $(PNR_WORK)/nrv_dec_core_$(LANES)_core.rpt
core_sta = NRV_STAGE=core NRV_TOP=nrv_dec_core NRV_GLUE=$(PNR_GLUE) NRV_SDC=constraint.sdc NRV_REPORT=$(PNR_CORE) \
  NRV_RESULTS="$(foreach unit,$(PNR_CORE_UNITS),$(call pnr_results,$(unit)))" \
  WC_LIB_FILES="$(call corner_libs,WC)" BC_LIB_FILES="$(call corner_libs,BC)" sta -no_splash -exit sta_report.tcl
define core_report
rm -rf $(PNR_WORK)/*/asap7/nrv_dec_core_$(LANES) $(PNR_CORE)
$(ORFS) WORK_HOME=$(PNR_WORK) TOP=nrv_dec_core NICKNAME=nrv_dec_core FILELIST=rtl/core.f \
  BLACKBOXES="$(PNR_CORE_UNITS)" LANES=$(LANES) $(call pnr_results,nrv_dec_core)/1_2_yosys.v
awk '/^  [A-Za-z0-9_$$]+ #\($$/ {name = $$1; skip = 1; next} \
  skip && /^  \) / {sub(/^  \) /, "  " name " "); skip = 0} !skip {print}' \
  $(call pnr_results,nrv_dec_core)/1_2_yosys.v > $(PNR_GLUE).flat
python3 core_clock.py glue $(PNR_GLUE).flat $(PNR_GLUE) $(core_reports)
$(core_sta)
for pass in 2 3; do \
  python3 core_clock.py glue $(PNR_GLUE).flat $(PNR_GLUE) --core $(PNR_CORE) $(core_reports) > $(PNR_GLUE).log \
    || { cat $(PNR_GLUE).log; exit 1; }; \
  cat $(PNR_GLUE).log; \
  grep -q "balance unchanged" $(PNR_GLUE).log && break; \
  $(core_sta) || exit 1; \
done
endef

# Collect the unit and core reports, and fail on a missing run or line, a
# DRC violation, an unrouted net or a negative slack
pnr_summary = NRV_STAGE=pnr-summary NRV_REPORT=$(PNR_WORK)/summary_$(LANES).rpt \
  NRV_REPORTS="$(pnr_reports) $(PNR_CORE)" sta -no_splash -exit sta_report.tcl; status=$$?; \
  cat $(PNR_WORK)/summary_$(LANES).rpt 2>/dev/null; exit $$status

# Lay out the large runs one at a time, then the others two at a time, and
# check the summary. Each run and the core timing remove their old report
# before they start, so a failed run leaves its report missing and the
# summary lists it beside every other miss.
pnr:
	@for unit in $(filter $(PNR_ALONE),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory $(PNR_WORK)/$${unit}_$(LANES)_final.rpt PNR_CORES=$(PNR_ALONE_CORES); done; true
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(foreach unit,$(filter-out $(PNR_ALONE),$(PNR_UNITS)),$(call pnr_report,$(unit)))
	-@$(MAKE) --no-print-directory pnr-core
	@$(pnr_summary)

# Time the assembled core from the finished runs of its units
pnr-core:
	$(core_report)

# Lay out one unit. The flow runs serially, because under a parallel make it
# finds no rule for a floorplan file that one of its steps writes. The old
# report goes first, so that a run that stops leaves none.
$(PNR_WORK)/%_$(LANES)_final.rpt: FORCE
	@echo "pnr: $* at $(LANES) lanes"
	rm -f $@ $(PNR_WORK)/$*_$(LANES)_nets.txt
	$(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk PROJECT=$(PROJECT) \
	  NRV_ROOT=$(NRV_ROOT) NUM_CORES=$(PNR_CORES) WORK_HOME=$(PNR_WORK) TOP=$(call module,$*) NICKNAME=$* \
	  FILELIST=$(call filelist,$*) TOP_PARAMS="$(params_$*)" LANES=$(LANES) finish
	@$(call unit_report,$*,final)

# Report the layout runs again after any stage (synth or final)
STAGE ?= final
pnr-report:
	-@status=0; $(foreach unit,$(PNR_UNITS),$(call unit_report,$(unit),$(STAGE)) || status=1; ) exit $$status
ifeq ($(STAGE),final)
	-@$(MAKE) --no-print-directory pnr-core
	@$(pnr_summary)
endif

# Run the core tests on the core glue with every unit replaced by its routed
# netlist, and on the RTL at the same lane count
PYTHON ?= python3
GATE_NETLISTS ?= $(foreach unit,$(PNR_CORE_UNITS),$(call pnr_results,$(unit))/6_final.v)
gate:
	@for netlist in $(GATE_NETLISTS); do \
	  test -f $$netlist || { echo "gate: no netlist at $$netlist, run make pnr first"; exit 1; }; done
	cd $(PROJECT) && NRV_NETLISTS="$(GATE_NETLISTS)" NRV_GATE_LANES=$(LANES) FLOW_HOME=$(FLOW_HOME) \
	  $(PYTHON) -m pytest -p no:cacheprovider -s -rfE dv/gate
