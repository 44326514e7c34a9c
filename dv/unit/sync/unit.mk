# Ingress and synchronizer testbench

BUILD ?= build

SYNC_BUILD := $(BUILD)/sync
SYNC_RTL := $(wildcard rtl/in/*.v) $(wildcard rtl/sync/*.v)
SYNC_SVA := rtl/sva/ftd_front_sva.sv rtl/sva/ftd_sync_list_sva.sv rtl/sva/ftd_sync_decide_sva.sv rtl/sva/ftd_sync_frame_sva.sv
SYNC_TOP := dv/unit/sync/tb_front_top.v
SYNC_PRELOAD := dv/unit/sync/index_preload.vlt
SYNC_MODEL := dv/model/ftd_code.cpp dv/model/ftd_channel.cpp dv/model/ftd_sync_model.cpp
SYNC_TB := dv/unit/sync/tb_ftd_sync.cpp dv/unit/sync/sync_rate.cpp dv/unit/sync/slot_cases.cpp \
	dv/unit/sync/handover_cases.cpp dv/unit/sync/apply_sweep.cpp
SYNC_DEPS := $(SYNC_RTL) $(SYNC_SVA) $(SYNC_TOP) $(SYNC_PRELOAD) $(SYNC_MODEL) $(SYNC_TB) dv/unit/sync/front_bench.h dv/unit/sync/front_stream.h dv/unit/sync/sync_rate.h dv/unit/sync/slot_cases.h \
	dv/unit/sync/handover_cases.h dv/unit/sync/apply_sweep.h \
	$(wildcard rtl/include/*.vh) $(wildcard dv/model/*.h)
SYNC_VERILATOR_FLAGS := --cc --exe --build -j 4 --assert $(VERILATOR_LANGUAGE) \
	--output-split 5000 --output-split-cfuncs 5000 --top-module tb_front_top \
	-Irtl/include -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" -CFLAGS "-std=c++17 -I$(abspath dv/model)" -o Vtb_front_top

# One build per lane count
$(SYNC_BUILD)/lanes%/Vtb_front_top: $(SYNC_DEPS)
	@echo "sync: building LANES=$*"
	@mkdir -p $(@D)
	verilator $(SYNC_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) -GLANES=$* -CFLAGS -DFTD_LANES=$* \
		--Mdir $(@D) $(SYNC_PRELOAD) $(SYNC_TOP) $(SYNC_RTL) $(SYNC_SVA) $(abspath $(SYNC_TB)) \
		$(abspath $(SYNC_MODEL)) >$(SYNC_BUILD)/lanes$*.log 2>&1 \
		|| (cat $(SYNC_BUILD)/lanes$*.log; exit 1)

# Random cases per build; raise it for a longer run
SYNC_RANDOM ?= 60

# Run both builds with the given arguments, then fail if either did. The
# arguments may name the build's lane count as $$lanes.
sync_run = @status=0; \
	for lanes in 1 2; do \
	  $(SYNC_BUILD)/lanes$$lanes/Vtb_front_top $(1) || status=1; \
	done; \
	exit $$status

.PHONY: unit-sync
unit-sync: $(SYNC_BUILD)/lanes1/Vtb_front_top $(SYNC_BUILD)/lanes2/Vtb_front_top
	$(call sync_run,+verilator+rand+reset+2 --cases dv/tests/cases --random $(SYNC_RANDOM) \
	  $(call coverage_file,unit-sync.lanes$$lanes))

UNIT_TESTS += unit-sync

# Wrong acquisition in single-marker mode against the union bound. This is a
# long run and stays outside CI; make -j 2 runs both builds at once.
SYNC_RATE_TRIALS ?= 12000

.PHONY: sync-target sync-target-lanes1 sync-target-lanes2
sync-target: sync-target-lanes1 sync-target-lanes2

sync-target-lanes1 sync-target-lanes2: sync-target-lanes%: $(SYNC_BUILD)/lanes%/Vtb_front_top
	$(SYNC_BUILD)/lanes$*/Vtb_front_top --rate --trials $(SYNC_RATE_TRIALS) --seed $$((700 + $*)) \
	  --cases dv/tests/cases | tee $(SYNC_BUILD)/rate_lanes$*.log

# Short run for CI: RTL and model must agree trial by trial
.PHONY: unit-sync-rate
unit-sync-rate: $(SYNC_BUILD)/lanes1/Vtb_front_top $(SYNC_BUILD)/lanes2/Vtb_front_top
	$(call sync_run,--rate --trials 300 --ebn0 0 --agreement-only --seed $$((710 + lanes)) \
	  --cases dv/tests/cases)

UNIT_TESTS += unit-sync-rate

# Streams of two code slots, checked against the rules of the specification.
# Cases the RTL does not meet yet are reported as XFAIL and do not fail.
.PHONY: unit-sync-slots
unit-sync-slots: $(SYNC_BUILD)/lanes1/Vtb_front_top $(SYNC_BUILD)/lanes2/Vtb_front_top
	$(call sync_run,+verilator+rand+reset+2 --slots $(call coverage_file,unit-sync-slots.lanes$$lanes))

UNIT_TESTS += unit-sync-slots

# Acquisition handed over to tracking: chains that move on at the attempt's
# end, windows followed and dropped before the lock, and stream ends cut
# inside the winner's next window
.PHONY: unit-sync-handover
unit-sync-handover: $(SYNC_BUILD)/lanes1/Vtb_front_top $(SYNC_BUILD)/lanes2/Vtb_front_top
	$(call sync_run,+verilator+rand+reset+2 --handover $(call coverage_file,unit-sync-handover.lanes$$lanes))

UNIT_TESTS += unit-sync-handover

# Slot 1 or slot 0 applied alone at seeded points of an acquisition attempt
# and of tracking, with the new B below, equal to and above the other slot's,
# against the model. CI runs one cycle of the 96 kinds of run from seed 1.
# The long run takes further seeds outside CI.
SYNC_SWEEP_FIRST ?= 1
SYNC_SWEEP_RUNS ?= 96
SYNC_SWEEP_LONG_FIRST ?= 1000
SYNC_SWEEP_LONG_RUNS ?= 960

# Runs of the CI set that are expected failures, each with its reason in the
# README known issues
SYNC_SWEEP_XFAIL :=

# Seeds of the long run that enter an order-free outcome which the model
# does not flag (see the README known issues). They stay outside CI, run
# alone under unit-sync-sweep-open and count as expected failures of the
# long run.
SYNC_SWEEP_OPEN_LANES1 :=
SYNC_SWEEP_OPEN_LANES2 := 1922

.PHONY: unit-sync-sweep unit-sync-sweep-long unit-sync-sweep-open
unit-sync-sweep: $(SYNC_BUILD)/lanes1/Vtb_front_top $(SYNC_BUILD)/lanes2/Vtb_front_top
	$(call sync_run,+verilator+rand+reset+2 --sweep --first $(SYNC_SWEEP_FIRST) --runs $(SYNC_SWEEP_RUNS) \
	  --expect-fail "$$(echo $(SYNC_SWEEP_XFAIL) | tr ' ' ,)" $(call coverage_file,unit-sync-sweep.lanes$$lanes))

UNIT_TESTS += unit-sync-sweep

unit-sync-sweep-long: $(SYNC_BUILD)/lanes1/Vtb_front_top $(SYNC_BUILD)/lanes2/Vtb_front_top
	@status=0; \
	for lanes in 1 2; do \
	  if [ $$lanes = 1 ]; then open="$(SYNC_SWEEP_OPEN_LANES1)"; else open="$(SYNC_SWEEP_OPEN_LANES2)"; fi; \
	  open="$$open $(SYNC_SWEEP_XFAIL)"; \
	  $(SYNC_BUILD)/lanes$$lanes/Vtb_front_top +verilator+rand+reset+2 --sweep --first $(SYNC_SWEEP_LONG_FIRST) \
	    --runs $(SYNC_SWEEP_LONG_RUNS) --expect-fail "$$(echo $$open | tr ' ' ,)" || status=1; \
	done; \
	exit $$status

unit-sync-sweep-open: $(SYNC_BUILD)/lanes1/Vtb_front_top $(SYNC_BUILD)/lanes2/Vtb_front_top
	@status=0; \
	for seed in $(SYNC_SWEEP_OPEN_LANES1); do \
	  $(SYNC_BUILD)/lanes1/Vtb_front_top +verilator+rand+reset+2 --sweep --seed $$seed --detail || status=1; \
	done; \
	for seed in $(SYNC_SWEEP_OPEN_LANES2); do \
	  $(SYNC_BUILD)/lanes2/Vtb_front_top +verilator+rand+reset+2 --sweep --seed $$seed --detail || status=1; \
	done; \
	exit $$status
