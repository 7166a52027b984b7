# Abony-MXU layout of one unit on ASAP7, UNIT=csr|ras|ring|...

UNIT ?= seq
ABX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NICKNAME  = abx
export DESIGN_NAME      = abx_$(UNIT)
export FLOW_VARIANT     = $(UNIT)

# The common file list with the layout bodies of the two RAM wrappers
ABX_FILES := $(shell sed -e 's|^rtl/lib/abx_ram_sp.sv|pnr/abx_ram_sp.sv|' \
                         -e 's|^rtl/lib/abx_ram_1r1w.sv|pnr/abx_ram_1r1w.sv|' \
                         $(ABX_ROOT)/rtl/abx_common.f)
export VERILOG_FILES      = $(addprefix $(ABX_ROOT)/,$(ABX_FILES))
export VERILOG_DEFINES    = -D ABX_BUILD_PNR
export SDC_FILE           = $(ABX_ROOT)/pnr/abx.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# RAM macros of the layout bodies
ABX_MACROS := fakeram_32x46 fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 \
              fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach m,$(ABX_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(ABX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow corner for optimization, both corners for timing
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT   = 100
