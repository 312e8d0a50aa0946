# Narva-LDPC OpenROAD flow configuration

# Source tree and build selection
NRV_ROOT ?= $(PROJECT)
LANES ?= 16
FILELIST ?= rtl/lookaside.f
TOP ?= nrv_dec_core
NICKNAME ?= $(TOP)
TOP_PARAMS ?=
BLACKBOXES ?=

# Expand a file list, following nested -f entries
nrv_files = $(if $(1),$(foreach entry,$(shell sed -n -e 's/^-f  */-f:/p' -e '/^[^-+]/p' $(NRV_ROOT)/$(1)),$(if $(filter -f:%,$(entry)),$(call nrv_files,$(patsubst -f:%,%,$(entry))),$(NRV_ROOT)/$(entry))))

export PLATFORM = asap7
export DESIGN_NAME = $(TOP)
export DESIGN_NICKNAME = $(NICKNAME)_$(LANES)

export VERILOG_FILES := $(call nrv_files,$(FILELIST))
export VERILOG_INCLUDE_DIRS = $(NRV_ROOT)/rtl/common
export VERILOG_DEFINES = -DNRV_ASAP7_MACROS -DNRV_LANES=$(LANES)
export SDC_FILE = $(PROJECT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_BLACKBOXES = $(BLACKBOXES)
export VERILOG_TOP_PARAMS = $(TOP_PARAMS)
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Allow the two-column assembly register of nrv_dec_input (2 x 2304 bits at
# 384 lanes). Yosys infers it as a memory, but it maps to flip-flops.
export SYNTH_MEMORY_MAX_BITS = 4608

# RAM macros behind nrv_ram_1r1w and nrv_ram_1rw
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
         fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.50

# Spread the layer scheduler over its whole die, because its ROM and
# scoreboard logic left thousands of detailed-routing violations at 0.50
ifeq ($(TOP),nrv_layer_sched)
export PLACE_DENSITY = 0.38
endif

# Units with many ports for their cells get the die that their pins need on
# its edge: the soft-bit adapter has 2,218 ports and about 2,000 cells (213 um
# of perimeter), the DMA arbiter 3,663 ports and 7,500 cells (352 um)
ifeq ($(TOP),nrv_inline_in)
export CORE_UTILIZATION = 7
endif
ifeq ($(TOP),nrv_dma_arbiter)
export CORE_UTILIZATION = 11
endif

# Hold buffers may take up to as many instances as the unit had before each
# repair, not the flow's 20 %, because ports that pass straight through a unit
# (512 bits of read data in the soft-bit adapter) or reach macro data pins
# directly (the command FIFO) need several delay buffers a bit
export NRV_HOLD_BUFFER_PERCENT = 100
export PRE_CTS_TCL = $(PROJECT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT)/syn/hold_repair.tcl

export MACRO_PLACE_HALO = 2 2
export TNS_END_PERCENT = 100

# Repair hold with a margin, because routing adds delay differences at the
# fast corner that the estimate after clock-tree synthesis does not see
export HOLD_SLACK_MARGIN ?= 10

# The input unit's macro write-data pins lost about 19 ps of hold at the fast
# corner between the estimate after clock-tree synthesis and the routed
# result, so that unit alone repairs hold with a wider margin
ifeq ($(TOP),nrv_dec_input)
export HOLD_SLACK_MARGIN = 40
endif

# The scheduler's pipeline registers came out of routing at +9.1 ps, short of
# the 10 ps that the assembled core keeps, so the scheduler repairs with 20 ps
ifeq ($(TOP),nrv_layer_sched)
export HOLD_SLACK_MARGIN = 20
endif

# The datapath's check-node output registers came out of routing at +9.4 ps at
# the fast corner, short of the 10 ps that the assembled core keeps, so the
# datapath repairs with 20 ps as well
ifeq ($(TOP),nrv_dec_datapath)
export HOLD_SLACK_MARGIN = 20
endif

# The output unit captures core input ports that are timed from the clock of
# a register in another unit, so it repairs hold with room for the skew that
# balancing leaves between units
ifeq ($(TOP),nrv_dec_output)
export HOLD_SLACK_MARGIN = 30
endif
