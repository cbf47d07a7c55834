export PLATFORM = asap7

# UNIT selects the top: baseband for the whole block, or one unit (fe, fe_input,
# sched, corr, cgen_slew, loop, acq, fft, sym, time, host)
UNIT ?= baseband
export DESIGN_NAME = ml_$(UNIT)
export DESIGN_NICKNAME = ml_$(UNIT)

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

# The acquisition unit synthesizes to 91,776 cells with the FFT, which is laid out as
# a unit of its own. Without the FFT it is still about 52,000 cells, so the spectrum
# is kept out as well. Both are meant to enter as hardened blocks, which the flow does
# not build yet, so the acquisition unit stops at the floorplan.
ifeq ($(UNIT),acq)
export SYNTH_BLACKBOXES = ml_fft ml_acq_spectrum
endif

# FLOORPLAN
# The FFT holds 32 SRAM macros and the whole block 117, so the FFT, the acquisition
# unit around it and the block keep the lower utilization that leaves the macro placer
# room.
ifneq ($(filter baseband acq fft,$(UNIT)),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.5
else
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.6
endif

# Floorplan timing repair is skipped. It would work through the endpoints of the
# unbuffered asynchronous reset nets, which placement buffers anyway.
export REMOVE_ABC_BUFFERS = 1
