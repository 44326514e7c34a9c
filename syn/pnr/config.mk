# Unit layout on ASAP7

FTD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export BLOCK ?= ftd_out
export DESIGN_NAME = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)

# Read every RTL file and elaborate the unit with its large-build defaults
export VERILOG_FILES = $(sort $(wildcard $(FTD_ROOT)/rtl/*/*.v))
export VERILOG_INCLUDE_DIRS = $(FTD_ROOT)/rtl/include
export VERILOG_DEFINES = -D FTD_ASAP7_MACROS
export SDC_FILE = $(FTD_ROOT)/syn/pnr/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Adders are left to ABC, because the platform adder map slows the wide sums
export ADDER_MAP_FILE :=

# Fake macros behind the RAM wrappers
FTD_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram_256x64 \
  fakeram_256x128 fakeram_512x8 fakeram7_2048x39 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(FTD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FTD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Backward recursion unit
# The acquisition and backward units are laid out apart from the forward
# unit, because FORWARD changes the butterfly wiring inside ftd_siso_unit.
ifeq ($(BLOCK),ftd_siso_unit_backward)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_siso_unit_backward.v
endif

# Engine channel RAM
# The engine's channel RAM is laid out alone, as the wrapper instance the
# engine holds, because the engine level is too large for one layout.
ifeq ($(BLOCK),ftd_engine_channel)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_engine_channel.v
endif

# Own level of the recursion core with its alpha buffer
# The alpha buffer RAM sits at ftd_siso's own level and takes its write data
# from ftd_siso_join's flops. Laid out alone, its 192 data pins needed more
# hold buffers than the resizer may add to so small a block, so it is laid
# out with ftd_siso_join, as the two are connected in ftd_siso.
ifeq ($(BLOCK),ftd_siso_join_alpha)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_siso_alpha.v $(FTD_ROOT)/syn/pnr/ftd_siso_join_alpha.v
endif

# Sequencer with the engine's decode slot select
# The select is the only logic at the engine's own level. It is combinational
# from the profile registers to the sub-units, so it is laid out with the
# sequencer that drives its select.
ifeq ($(BLOCK),ftd_engine_seq_slot)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_engine_seq_slot.v
endif

# Engine channel RAM at reduced depth
# A smaller run of the channel RAM with 5 of its 13 macro rows, in the same
# macro shape and columns, and the same 34-word depth tail.
ifeq ($(BLOCK),ftd_engine_channel_reduced)
export DESIGN_NAME = ftd_engine_channel
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_engine_channel.v
export VERILOG_TOP_PARAMS = WORDS 2594
endif

# Ring at reduced depth
# A smaller run of the ring at about a third of its depth, through this
# wrapper.
ifeq ($(BLOCK),ftd_ring_reduced)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_ring_reduced.v
endif

# Correlator at reduced size
# ftd_sync_corr is past 40,000 cells, so it is also laid out with a largest
# marker of 128 symbols, two of its three blocks of 64 taps, through this
# wrapper.
ifeq ($(BLOCK),ftd_sync_corr_reduced)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_sync_corr_reduced.v
endif

# Radix-4 recursion unit with the flops its outputs feed
# The unit's next-metric outputs are combinational two-step paths that end
# at flops of ftd_siso one select away, so the 70 percent port budget of the
# unit constraints does not apply to them. Laid out alone, the unit missed
# setup on those outputs, so it is laid out with the select and the flops.
ifeq ($(BLOCK),ftd_siso_unit_radix4_capture)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_siso_unit_radix4_capture.v
endif
ifeq ($(BLOCK),ftd_siso_unit_radix4_backward)
export DESIGN_NAME = ftd_siso_unit_radix4_capture
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_siso_unit_radix4_capture.v
export VERILOG_TOP_PARAMS = FORWARD 0
endif

# Units at RADIX = 4
# ftd_llr and ftd_pi are laid out a second time with RADIX set to 4, under
# their own block names.
ifeq ($(BLOCK),ftd_llr_radix4)
export DESIGN_NAME = ftd_llr
export VERILOG_TOP_PARAMS = RADIX 4
endif
ifeq ($(BLOCK),ftd_pi_radix4)
export DESIGN_NAME = ftd_pi
export VERILOG_TOP_PARAMS = RADIX 4
endif

# ftd_llr at RADIX = 4 unit by unit
# ftd_llr at RADIX = 4 is past 40,000 cells and its detailed route needs more
# memory than this machine has, so its sub-units are laid out one by one with
# the parameters they have there. The lambda, extrinsic and decision units are
# the ones both radices use.
ifeq ($(BLOCK),ftd_llr_reorder_radix4)
export DESIGN_NAME = ftd_llr_reorder
export VERILOG_TOP_PARAMS = STEPS 2
endif
ifeq ($(BLOCK),ftd_llr_check_radix4)
export DESIGN_NAME = ftd_llr_check
export VERILOG_TOP_PARAMS = RADIX 4
endif

# Blocks of the small build
# The small build's parameters change the netlist of these units, so each is
# also laid out at those parameters under its own block name, with the
# large-build block's floorplan and repair settings.
FTD_SMALL_PARAMS_ftd_in = LANES 1
FTD_SMALL_PARAMS_ftd_ctl_sched = ENGINES 1
FTD_SMALL_PARAMS_ftd_out = ENGINES 1
FTD_SMALL_PARAMS_ftd_pi = ENGINES 1 RADIX 2
FTD_SMALL_PARAMS_ftd_csr = ENGINES 1 LANES 1 LOGMAP 0 RADIX 2
FTD_SMALL_PARAMS_ftd_llr = LOGMAP 0 RADIX 2
FTD_SMALL_PARAMS_ftd_siso_unit = FORWARD 1 LOGMAP 0
FTD_SMALL_PARAMS_ftd_siso_unit_backward = LOGMAP 0
FTD_SMALL_PARAMS_ftd_sync_boundary = LANES 1
FTD_SMALL_PARAMS_ftd_sync_prep = LANES 1
FTD_SMALL_PARAMS_ftd_sync_decide = LANES 1
FTD_SMALL_PARAMS_ftd_sync_frame = LANES 1
FTD_SMALL_PARAMS_ftd_sync_corr_reduced = LANES 1
FTD_SMALL_PARAMS_ftd_ring_reduced = ENGINES 1 LANES 1
FTD_SMALL_PARAMS_ftd_ring = ENGINES 1 LANES 1
FTD_SMALL_PARAMS_ftd_sync = LANES 1
FTD_SMALL_BASE := $(patsubst %_small,%,$(BLOCK))
ifneq ($(FTD_SMALL_PARAMS_$(FTD_SMALL_BASE)),)
ifneq ($(FTD_SMALL_BASE),$(BLOCK))
export DESIGN_NAME = $(FTD_SMALL_BASE)
export VERILOG_TOP_PARAMS = $(FTD_SMALL_PARAMS_$(FTD_SMALL_BASE))
ifeq ($(FTD_SMALL_BASE),ftd_siso_unit_backward)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_siso_unit_backward.v
endif
ifeq ($(FTD_SMALL_BASE),ftd_sync_corr_reduced)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_sync_corr_reduced.v
endif
ifeq ($(FTD_SMALL_BASE),ftd_ring_reduced)
export VERILOG_FILES += $(FTD_ROOT)/syn/pnr/ftd_ring_reduced.v
endif
endif
endif

# Slow corner for synthesis and repair, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair margin in ps
# Hold is repaired 10 ps past the hold uncertainty, because the wires of the
# detailed route can take a few picoseconds from a repaired path.
export HOLD_SLACK_MARGIN ?= 10

# Floorplan
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# Run time
# Placement is not timing driven, to save run time. The repair steps after
# clock tree synthesis and global routing close the paths instead.
export GPL_TIMING_DRIVEN ?= 0
export SKIP_LAST_GASP ?= 1

# Threads per layout
export NUM_CORES ?= 2
ifeq ($(BLOCK),ftd_siso)
export NUM_CORES = 4
endif
