# OpenROAD flow configuration for the decoder core at a reduced lane count

export PLATFORM = asap7
export DESIGN_NAME = nrv_dec_core
export DESIGN_NICKNAME = nrv_dec_core_$(LANES)

export VERILOG_FILES = $(shell sed -e 's|^|$(PROJECT)/|' $(PROJECT)/rtl/core.f | grep -v '+incdir')
export VERILOG_INCLUDE_DIRS = $(PROJECT)/rtl/common
export VERILOG_DEFINES = -DNRV_ASAP7_MACROS -DNRV_LANES=$(LANES)
export SDC_FILE = $(PROJECT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Register-file and single-port macros behind the RAM wrappers
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
