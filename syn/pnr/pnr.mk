# Unit layouts with the OpenROAD flow

PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk

# Release blocks of the shipped builds, in layout order
# ftd_sync, ftd_siso and the engine level are past 40,000 cells, so they are
# laid out unit by unit (the ftd_sync, ftd_siso and engine sub-units and own
# levels), and the correlator at reduced size (ftd_sync_corr_reduced). The
# engine's own level, its decode slot select, is laid out with the sequencer
# that drives it (ftd_engine_seq_slot), and the reset synchronizer of the top
# level alone.
PNR_BLOCKS ?= ftd_ring ftd_ctl_sched ftd_engine_seq_slot ftd_out ftd_bm ftd_sync_boundary ftd_in \
  ftd_pi ftd_csr ftd_siso_sched ftd_siso_seed ftd_siso_inbuf ftd_siso_unit ftd_siso_unit_backward \
  ftd_siso_term ftd_siso_join_alpha ftd_engine_join ftd_pi_xram ftd_llr ftd_engine_channel \
  ftd_sync_corr_reduced ftd_sync_prep ftd_sync_decide ftd_sync_frame ftd_rst_sync

# Blocks of the radix-4 configurations
# ftd_llr at RADIX = 4 is past 40,000 cells and is laid out unit by unit.
PNR_RADIX4_BLOCKS ?= ftd_siso_unit_radix4_capture ftd_siso_unit_radix4_backward ftd_pi_radix4 ftd_pi_xbank \
  ftd_llr_lambda ftd_llr_ext ftd_llr_dec ftd_llr_reorder_radix4 ftd_llr_check_radix4

# Whole units at full size, outside make pnr
# These are the full-size attempts of units past 40,000 cells that the
# reduced and unit-by-unit blocks replace in the sign-off.
PNR_WHOLE_BLOCKS ?= ftd_sync ftd_siso ftd_sync_corr ftd_llr_radix4

# Blocks of the small build
# These are the units whose netlist the small build's parameters change,
# laid out at those parameters (see the config). A small block takes the
# floorplan, halo and repair settings of its large-build block. The small
# build's ftd_sync is under 40,000 cells, so it is laid out whole.
PNR_SMALL_BLOCKS ?= ftd_ring_small ftd_sync_small ftd_ctl_sched_small ftd_in_small ftd_csr_small \
  ftd_out_small ftd_siso_unit_small ftd_siso_unit_backward_small ftd_pi_small ftd_llr_small

# Reduced and unit-by-unit layouts outside make pnr
# The ring and the channel RAM are under 40,000 cells and are signed off
# whole. Their layouts at reduced depth, the ctl_seq alone, and the small
# build's synchronizer unit by unit are kept as smaller runs of the same
# logic.
PNR_REFERENCE_BLOCKS ?= ftd_ring_reduced ftd_ring_reduced_small ftd_engine_channel_reduced ftd_ctl_seq \
  ftd_sync_prep_small ftd_sync_frame_small ftd_sync_decide_small ftd_sync_boundary_small \
  ftd_sync_corr_reduced_small

# Blocks of make pnr
# make pnr lays out every block of both shipped builds and fails unless each
# one passes. The radix-4 blocks stay under make pnr-radix4.
PNR_RELEASE_BLOCKS := $(PNR_BLOCKS) $(PNR_SMALL_BLOCKS)

# Layouts at once
# make pnr runs PNR_JOBS layouts side by side, each on NUM_CORES threads (2
# unless set), because most steps of the flow use one thread. Detailed routing
# is the step that needs the memory, so every block routes in one of two
# slots (syn/pnr/route_slot.sh), and the heavy blocks, whose routes need
# 15 GB or more, take both. The heavy blocks come first in the order. Detailed
# routing takes most of a layout's time and scales with threads, so the
# steps from it on run on PNR_ROUTE_CORES threads.
PNR_JOBS ?= 3
PNR_ROUTE_CORES ?= 4
PNR_HEAVY_BLOCKS ?= ftd_ring ftd_ring_small ftd_sync_small ftd_ring_reduced ftd_ring_reduced_small

PNR_ALL_BLOCKS := $(PNR_BLOCKS) $(PNR_RADIX4_BLOCKS) $(PNR_WHOLE_BLOCKS) $(PNR_SMALL_BLOCKS) \
  $(PNR_REFERENCE_BLOCKS)

# Setting of a block, or of its large-build block
pnr_setting = $(or $(PNR_$(1)_$(2)),$(PNR_$(1)_$(patsubst %_small,%,$(2))))

# Floorplan of the units with macros
PNR_UTILIZATION_ftd_ring := 35
PNR_UTILIZATION_ftd_ring_reduced := 35
PNR_UTILIZATION_ftd_pi := 25
PNR_UTILIZATION_ftd_pi_radix4 := 25
PNR_UTILIZATION_ftd_in := 40
PNR_UTILIZATION_ftd_siso_seed := 35
PNR_UTILIZATION_ftd_siso_inbuf := 35
PNR_UTILIZATION_ftd_siso := 35
PNR_UTILIZATION_ftd_engine_channel := 25
PNR_UTILIZATION_ftd_engine_channel_reduced := 25

# Floorplans set by the pin count
# ftd_sync_boundary has about 3,800 ports and 720 um2 of cells, and
# ftd_siso_join_alpha about 4,100 ports, so their dies are sized for their
# pins. The channel RAM, whole or reduced, has macros in a die that the macro placer
# could not tile at 35 percent.
PNR_UTILIZATION_ftd_sync_boundary := 8
PNR_UTILIZATION_ftd_siso_join_alpha := 15

# ftd_engine_seq_slot has about 1,300 ports on some 160 um2 of cells, and
# ftd_rst_sync two flops, whose die at the default density is narrower than
# a flop.
PNR_UTILIZATION_ftd_engine_seq_slot := 12
PNR_UTILIZATION_ftd_rst_sync := 2

# Hold repair of ftd_sync_boundary with more buffers
# Almost every one of its 2,000 or so flops takes its D input straight from a port
# and needs two to three hold buffers, past the resizer's default limit of
# 20 % of the instances (1,624 added, -30.7 ps left). The hook raises the
# limit in the repairs after clock tree synthesis and global routing.
PNR_HOLD_HOOK := PRE_CTS_TCL=$(abspath syn/pnr/hold_buffers.tcl) PRE_GLOBAL_ROUTE_TCL=$(abspath syn/pnr/hold_buffers.tcl)
PNR_FLOW_ftd_sync_boundary := $(PNR_HOLD_HOOK)
PNR_UTILIZATION_ftd_pi_xram := 35

# Macro blocks of ftd_llr laid out alone
# The decision banks and the reorder buffer are mostly macro, and at the
# default density their die is smaller than the macros.
PNR_UTILIZATION_ftd_llr_dec := 20
PNR_UTILIZATION_ftd_llr_reorder_radix4 := 15
PNR_UTILIZATION_ftd_pi_xbank := 35

# Sparser floorplan for ftd_sync
# At the default density its detailed route ended its first pass with about
# 16,000 violations around the correlator's pins and needed 15 GB, so the
# correlator is spread out.
PNR_UTILIZATION_ftd_sync := 40

# Wider macro halos, as x and y in um
# The register-file macros of the ring and the permutation RAM are packed in
# columns, and the default 2 um halo leaves no row between two of them, so
# buffers at their pins cannot be legalized and the router meets a wall of
# pins. A 4 um halo across the columns leaves a 4 um strip of rows in every
# channel.
PNR_HALO_ftd_ring := 4 2
PNR_HALO_ftd_ring_reduced := 4 2
PNR_HALO_ftd_pi := 4 2
PNR_HALO_ftd_pi_radix4 := 4 2
PNR_HALO_ftd_engine_channel := 4 2
PNR_HALO_ftd_engine_channel_reduced := 4 2
PNR_HALO_ftd_pi_xram := 4 2

# Harder timing repair for ftd_sync
# Its correlator paths ended 15 ps short after global routing with the
# default repair, so repair aims 50 ps past zero and keeps its last pass.
PNR_FLOW_ftd_sync := SKIP_LAST_GASP=0 SETUP_SLACK_MARGIN=50

# ftd_sync unit by unit
# ftd_sync is past 40,000 cells, and its detailed route needs more memory
# than this machine has, so its sub-units are also laid out one by one.
# ftd_sync_boundary holds every register at ftd_sync's own level, so the
# sub-unit layouts cover all of its logic.
PNR_FLOW_ftd_sync_corr := SKIP_LAST_GASP=0 SETUP_SLACK_MARGIN=50

# ftd_sync_corr at reduced size
# The full correlator is past 40,000 cells and was stopped for memory at the
# start of its detailed route, so it is also laid out with a largest marker
# of 128 symbols and repaired in the same way.
PNR_FLOW_ftd_sync_corr_reduced := SKIP_LAST_GASP=0 SETUP_SLACK_MARGIN=50

# Harder timing repair for the synchronizer's decision unit
# Its first layout was 0.3 ps short of setup after global routing with the
# default repair, so it is repaired as ftd_sync is.
PNR_FLOW_ftd_sync_decide := SKIP_LAST_GASP=0 SETUP_SLACK_MARGIN=50

# Wider hold margin for ftd_llr
# The decision-bank macros take their clock about 27 ps after the flops that
# drive their write enables, which ate the default margin at BC.
PNR_FLOW_ftd_llr := HOLD_SLACK_MARGIN=35
PNR_FLOW_ftd_llr_radix4 := HOLD_SLACK_MARGIN=35

.PHONY: pnr pnr-radix4 pnr-small pnr-report $(addprefix pnr-,$(PNR_ALL_BLOCKS))

pnr:
	@mkdir -p $(BUILD)/pnr
	@echo "pnr: $(words $(PNR_RELEASE_BLOCKS)) blocks of both builds, $(PNR_JOBS) at a time"
	-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) -Otarget \
	  $(addprefix pnr-,$(filter $(PNR_HEAVY_BLOCKS),$(PNR_RELEASE_BLOCKS)) \
	  $(filter-out $(PNR_HEAVY_BLOCKS),$(PNR_RELEASE_BLOCKS)))
	$(PYTHON) syn/pnr/check.py --work $(abspath $(BUILD))/pnr $(PNR_RELEASE_BLOCKS)

pnr-radix4: $(addprefix pnr-,$(PNR_RADIX4_BLOCKS))
	$(PYTHON) syn/pnr/check.py --work $(abspath $(BUILD))/pnr $(PNR_RADIX4_BLOCKS)

pnr-small: $(addprefix pnr-,$(PNR_SMALL_BLOCKS))
	$(PYTHON) syn/pnr/check.py --work $(abspath $(BUILD))/pnr $(PNR_SMALL_BLOCKS)

pnr-report:
	$(PYTHON) syn/pnr/check.py --work $(abspath $(BUILD))/pnr $(PNR_RELEASE_BLOCKS)

$(addprefix pnr-,$(PNR_ALL_BLOCKS)): pnr-%:
	@if [ -z "$$FLOW_HOME" ]; then echo "ERROR: FLOW_HOME must point at the OpenROAD flow"; exit 1; fi
	@mkdir -p $(BUILD)/pnr/$*
	@echo "pnr $*: OpenROAD flow, log in $(BUILD)/pnr/$*/flow.log"
	$(if $(call pnr_setting,CTS_FLOW,$*),$(MAKE) -C $$FLOW_HOME DESIGN_CONFIG=$(PNR_CONFIG) BLOCK=$* \
	  WORK_HOME=$(abspath $(BUILD))/pnr/$* \
	  $(if $(call pnr_setting,UTILIZATION,$*),CORE_UTILIZATION=$(call pnr_setting,UTILIZATION,$*)) \
	  $(if $(call pnr_setting,HALO,$*),'MACRO_PLACE_HALO=$(call pnr_setting,HALO,$*)') \
	  $(call pnr_setting,CTS_FLOW,$*) cts \
	  > $(BUILD)/pnr/$*/flow_cts.log 2>&1 || { tail -30 $(BUILD)/pnr/$*/flow_cts.log; exit 1; })
	$(MAKE) -C $$FLOW_HOME DESIGN_CONFIG=$(PNR_CONFIG) BLOCK=$* \
	  WORK_HOME=$(abspath $(BUILD))/pnr/$* \
	  $(if $(call pnr_setting,UTILIZATION,$*),CORE_UTILIZATION=$(call pnr_setting,UTILIZATION,$*)) \
	  $(if $(call pnr_setting,HALO,$*),'MACRO_PLACE_HALO=$(call pnr_setting,HALO,$*)') \
	  $(call pnr_setting,FLOW,$*) grt \
	  > $(BUILD)/pnr/$*/flow.log 2>&1 || { tail -30 $(BUILD)/pnr/$*/flow.log; exit 1; }
	@echo "pnr $*: detailed routing in a route slot"
	syn/pnr/route_slot.sh $(abspath $(BUILD))/pnr/route_slots \
	  $(if $(filter $(PNR_HEAVY_BLOCKS),$*),heavy,shared) \
	  $(MAKE) -C $$FLOW_HOME DESIGN_CONFIG=$(PNR_CONFIG) BLOCK=$* \
	  WORK_HOME=$(abspath $(BUILD))/pnr/$* NUM_CORES=$(PNR_ROUTE_CORES) \
	  $(if $(call pnr_setting,UTILIZATION,$*),CORE_UTILIZATION=$(call pnr_setting,UTILIZATION,$*)) \
	  $(if $(call pnr_setting,HALO,$*),'MACRO_PLACE_HALO=$(call pnr_setting,HALO,$*)') \
	  $(call pnr_setting,FLOW,$*) \
	  > $(BUILD)/pnr/$*/flow_route.log 2>&1 || { tail -30 $(BUILD)/pnr/$*/flow_route.log; exit 1; }
	@echo "pnr $*: sign-off timing at both corners"
	$(MAKE) -C $$FLOW_HOME DESIGN_CONFIG=$(PNR_CONFIG) BLOCK=$* \
	  WORK_HOME=$(abspath $(BUILD))/pnr/$* RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl \
	  RUN_LOG_NAME_STEM=signoff run > $(BUILD)/pnr/$*/signoff.log 2>&1 \
	  || { tail -30 $(BUILD)/pnr/$*/signoff.log; exit 1; }
	$(PYTHON) syn/pnr/check.py --work $(abspath $(BUILD))/pnr $*
