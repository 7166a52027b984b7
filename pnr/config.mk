# Abony-MXU layout of one unit on ASAP7, UNIT=csr|ras|ring|...

UNIT ?= seq
ABX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NICKNAME  = abx
export DESIGN_NAME      = abx_$(UNIT)
export FLOW_VARIANT     = $(UNIT)

# Size set of each unit. The units past about 40,000 cells at the sizes of
# the layout build are laid out at the reduced sizes.
ABX_REDUCED := ring post wdma rdma array feed spad acc
ABX_SIZES   := $(if $(filter $(UNIT),$(ABX_REDUCED)),ABX_BUILD_PNR_MIN,ABX_BUILD_PNR)
export VERILOG_DEFINES = -D $(ABX_SIZES)

# The unit's own files from the common file list, with the layout bodies of
# the two RAM wrappers. Listing only these keeps a change to another unit from
# making this unit's synthesis out of date.
ABX_ALL_FILES := $(shell sed -e 's|^rtl/lib/abx_ram_sp.sv|pnr/abx_ram_sp.sv|' \
                             -e 's|^rtl/lib/abx_ram_1r1w.sv|pnr/abx_ram_1r1w.sv|' \
                             $(ABX_ROOT)/rtl/abx_common.f)
ABX_FILES := $(shell cd $(ABX_ROOT) && slang -q $(VERILOG_DEFINES) --top $(DESIGN_NAME) --parse-only \
                     --depfile-trim --Mmodule /dev/stdout $(ABX_ALL_FILES) 2>/dev/null)
$(if $(filter rtl/pkg/abx_cfg_pkg.sv,$(ABX_FILES)),,$(error slang lists no files for $(DESIGN_NAME)))
export VERILOG_FILES      = $(addprefix $(ABX_ROOT)/,$(ABX_FILES))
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
# Give a unit whose pins do not fit on the edge of a die at 40 % utilization
# a larger die. ras has 4,021 port bits, which need a perimeter of 386 um.
ABX_PIN_BOUND := ras
export CORE_UTILIZATION ?= $(if $(filter $(UNIT),$(ABX_PIN_BOUND)),25,40)
export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT   = 100
