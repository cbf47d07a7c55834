export PLATFORM = asap7

# UNIT selects the top: baseband for the whole block, or one unit (fe, fe_input,
# sched, corr, cgen_slew, loop, acq, fft, acq_spectrum, sym, time, host)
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

# SRAM MACROS
MACROS = fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeram7_64x256 fakeram7_2048x39 \
  fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
SRAM_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef) $(HARD_LEFS)
export ADDITIONAL_LIBS = $(SRAM_LIBS) $(HARD_WC_LIBS)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(SRAM_LIBS) $(HARD_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(SRAM_LIBS) $(HARD_BC_LIBS)
export ADDITIONAL_GDS = $(HARD_GDS)
export GDS_ALLOW_EMPTY = fake.*
# A halo of 2 leaves channels between macros that the PDN cannot repair, and 10
# leaves the macro placer no solution at 40 % utilization.
export MACRO_PLACE_HALO = 5 5

# HARDENED BLOCKS
# The acquisition unit synthesizes to 91,776 cells with the FFT and about 52,000
# without, so the FFT and the spectrum are laid out as units of their own and enter it
# as hardened blocks. Their abstracts (LEF, and Liberty at both corners) are written
# from their final layouts in the same work folder. A block routes no higher than M6
# and brings its supply up as M6 pins, so the parent runs its M7 stripes over it.
HARD_BLOCKS = fft acq_spectrum
hard_results = $(WORK_HOME)/results/$(PLATFORM)/ml_$(1)/base

ifneq ($(filter $(UNIT),$(HARD_BLOCKS)),)
export MAX_ROUTING_LAYER = M6
endif

# The blocks' sources are left out of the acquisition unit, which then takes their
# Liberty cells as black boxes. A block kept in the sources and black-boxed by slang
# carries every localparam and genvar of its module as a parameter, which the Liberty
# cell lacks.
ifeq ($(UNIT),acq)
export VERILOG_FILES := $(filter-out $(foreach b,$(HARD_BLOCKS),%/ml_$(b).v),$(VERILOG_FILES))
HARD_LEFS = $(foreach b,$(HARD_BLOCKS),$(call hard_results,$(b))/ml_$(b).lef)
HARD_WC_LIBS = $(foreach b,$(HARD_BLOCKS),$(call hard_results,$(b))/ml_$(b)_WC.lib)
HARD_BC_LIBS = $(foreach b,$(HARD_BLOCKS),$(call hard_results,$(b))/ml_$(b)_BC.lib)
HARD_GDS = $(foreach b,$(HARD_BLOCKS),$(call hard_results,$(b))/6_final.gds)
export PDN_TCL = $(SYN_DIR)/pdn_hard_blocks.tcl

define hard_abstract
$(call hard_results,$(1))/ml_$(1).lef $(call hard_results,$(1))/ml_$(1)_WC.lib \
  $(call hard_results,$(1))/ml_$(1)_BC.lib &: $(call hard_results,$(1))/6_final.odb
	$$(UNSET_AND_MAKE) UNIT=$(1) do-generate_abstract
endef
$(foreach b,$(HARD_BLOCKS),$(eval $(call hard_abstract,$(b))))
endif

# FLOORPLAN
# The whole block holds 117 SRAM macros, so it and the acquisition unit keep the lower
# utilization that leaves the macro placer room. In the FFT and the symbol path the
# macros take most of the area, and the macro placer left 10 um around each of them on
# a die far larger than the logic needs (232 by 232 um for the FFT), which took the
# detailed router past 10 GB. Their macros are placed by syn/macro_place.tcl instead, in
# abutting columns, and the die is sized around them. The aspect ratio makes the core
# just taller than a column of four FFT macros or one decision RAM of the symbol path.
# The symbol path does not route yet on these floorplans. In both runs (pairs, then
# single columns) the detailed router could not reach the pins of the macros whose pin
# edge lay within about 1 um of a boundary of its 3.99 um routing cells.
ifeq ($(UNIT),fft)
export CORE_UTILIZATION = 70
export CORE_ASPECT_RATIO = 1.55
export MACRO_PAIRS = 1
else ifeq ($(UNIT),sym)
export CORE_UTILIZATION = 60
export CORE_ASPECT_RATIO = 1.5
export MACRO_PAIRS = 0
endif
ifneq ($(filter fft sym,$(UNIT)),)
export PLACE_DENSITY = 0.6
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
else ifneq ($(filter baseband acq,$(UNIT)),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.5
else
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.6
endif

# Hold is repaired to 10 ps on the estimated parasitics of clock tree synthesis and
# global routing, because detailed routing moves a few hold paths by several
# picoseconds (a macro address path of ml_sched ended at -0.6 ps with no margin).
export HOLD_SLACK_MARGIN = 10

# Floorplan timing repair is skipped. It would work through the endpoints of the
# unbuffered asynchronous reset nets, which placement buffers anyway.
export REMOVE_ABC_BUFFERS = 1
