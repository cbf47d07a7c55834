export PLATFORM = asap7
export DESIGN_NAME = ml_baseband
export DESIGN_NICKNAME = ml_baseband

export SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export REPO_DIR := $(abspath $(SYN_DIR)/..)

export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v '^+' $(REPO_DIR)/rtl/ml_baseband.f))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include
export SDC_FILE = $(SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM MACROS
MACROS = fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeram7_64x256 fakeram7_2048x39 \
  fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
# A halo of 2 leaves channels between macros that the PDN cannot repair, and 10
# leaves the macro placer no solution at 40 % utilization.
export MACRO_PLACE_HALO = 5 5

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.5

# Floorplan timing repair is skipped. It would work through some 14,000 endpoints of
# the unbuffered asynchronous reset nets, which placement buffers anyway.
export REMOVE_ABC_BUFFERS = 1
