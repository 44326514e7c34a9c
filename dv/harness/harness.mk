# Top-level Verilator harness

HARNESS_DIR := dv/harness
HARNESS_MODEL_DIR := dv/model
BUILD ?= build
VERILATOR ?= verilator
HARNESS_BUILDS := large small
HARNESS_RADIX4_BUILDS := large-r4 small-r4
HARNESS_JOBS ?= 2
# Verilator's OPT_* settings give the optimization, so the cold code stays at -O0
HARNESS_CFLAGS := -std=c++17 -Wall -I$(CURDIR)/$(HARNESS_DIR) -I$(CURDIR)/$(HARNESS_MODEL_DIR)
HARNESS_CXXFLAGS := -O2 $(HARNESS_CFLAGS)

HARNESS_MODEL_SOURCES := $(addprefix $(HARNESS_MODEL_DIR)/,ftd_code.cpp ftd_channel.cpp \
  ftd_engine_model.cpp ftd_sync_model.cpp ftd_system_model.cpp)
HARNESS_SOURCES := $(addprefix $(HARNESS_DIR)/,ftd_harness.cpp ftd_bench.cpp ftd_stream.cpp ftd_corners.cpp \
  ftd_halves.cpp ftd_slots.cpp ftd_held.cpp ftd_directed.cpp ftd_handover.cpp) $(HARNESS_MODEL_SOURCES)
HARNESS_PRELOAD := $(HARNESS_DIR)/index_preload.vlt $(HARNESS_DIR)/half_probe.vlt
HARNESS_DEPS := $(HARNESS_SOURCES) $(wildcard $(HARNESS_DIR)/*.h $(HARNESS_MODEL_DIR)/*.h) \
  $(wildcard rtl/*.f rtl/*/*.v rtl/*/*.sv rtl/include/*.vh) $(HARNESS_DIR)/harness.mk $(HARNESS_PRELOAD)

# Checkers, with the bind file last
HARNESS_SVA := $(filter-out rtl/sva/ftd_bind.sv $(COVER_SVA),$(wildcard rtl/sva/*.sv)) $(wildcard rtl/sva/ftd_bind.sv)

# Verilate one build with its checkers, random initial state and assertions on
# Arguments: configuration, binary name, further Verilator arguments and sources
define harness_build
HARNESS_BIN_$(2) := $(BUILD)/harness_$(2)/ftd_harness

$$(HARNESS_BIN_$(2)): $(HARNESS_DEPS) $(filter %.v,$(3))
	@$$(call check_top,$(1))
	@mkdir -p $(BUILD)/harness_$(2)
	@echo "harness $(2): verilating $(TOP_$(1)) with $$(words $(HARNESS_SVA)) checker files"
	$(VERILATOR) --cc --exe --build -j $(HARNESS_JOBS) -O3 --assert \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  $(VERILATOR_LANGUAGE) -Irtl/include $(LINT_WAIVERS) $(LINT_SVA_WAIVERS) $(HARNESS_PRELOAD) \
	  $(TEST_BUILD_FLAGS) $(PARAMS_$(1)) $(3) -f $(FLIST_$(1)) $(HARNESS_SVA) --top-module $(TOP_$(1)) \
	  --prefix Vftd_dut -Mdir $(BUILD)/harness_$(2) -o ftd_harness \
	  -CFLAGS "$(HARNESS_CFLAGS) -DFTD_BUILD_NAME=\\\"$(1)\\\"" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  $(addprefix $(CURDIR)/,$(HARNESS_SOURCES)) > $(BUILD)/harness_$(2)/verilate.log 2>&1 \
	  || { tail -40 $(BUILD)/harness_$(2)/verilate.log; exit 1; }
	@echo "harness $(2): $$@"

.PHONY: harness-$(subst _,-,$(2))
harness-$(subst _,-,$(2)): $$(HARNESS_BIN_$(2))
endef
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS),$(eval $(call harness_build,$(build),$(build),)))

# Model self-check, no RTL
HARNESS_MODEL_CHECK := $(BUILD)/harness_model/ftd_model_check

$(HARNESS_MODEL_CHECK): $(HARNESS_DIR)/ftd_model_check.cpp $(HARNESS_DIR)/ftd_stream.cpp $(HARNESS_MODEL_SOURCES) \
  $(wildcard $(HARNESS_DIR)/*.h $(HARNESS_MODEL_DIR)/*.h)
	@mkdir -p $(dir $@)
	$(CXX) $(HARNESS_CXXFLAGS) $(filter %.cpp,$^) -o $@

.PHONY: harness-model-check
harness-model-check: $(HARNESS_MODEL_CHECK)
	$(HARNESS_MODEL_CHECK) dv/tests/cases
TOP_TESTS += harness-model-check

# One harness test: name, build, arguments, and the binary if not the build's own
define harness_test
.PHONY: $(1)
$(1): $$(HARNESS_BIN_$(or $(4),$(2)))
	$$(HARNESS_BIN_$(or $(4),$(2))) --build $(2) $(3) $$(call coverage_file,$(1))
endef

# Expected failures run like any other test. Exit status 1 (a check failed)
# is reported as XFAIL and passes, any other failure still fails, and a pass
# is reported as XPASS so that the test can come off the list.
HARNESS_XFAIL :=


define harness_xfail_test
.PHONY: $(1)
$(1): $$(HARNESS_BIN_$(or $(4),$(2)))
	@status=0; $$(HARNESS_BIN_$(or $(4),$(2))) --build $(2) $(3) $$(call coverage_file,$(1)) || status=$$$$?; \
	if [ $$$$status -eq 0 ]; then echo "XPASS $(1): passes, take it off HARNESS_XFAIL"; \
	elif [ $$$$status -eq 1 ]; then echo "XFAIL $(1): expected failure, listed in the README known issues"; \
	else echo "ERROR $(1): exit status $$$$status"; exit 1; fi
endef
harness_kind = $(if $(filter $(1),$(HARNESS_XFAIL)),harness_xfail_test,harness_test)

# One-slot cases, both builds
HARNESS_CI_ARGS_r12 := --n 1000 --rate 1/2 --frames 5 --ebn0 3 --expect-clean --seed 12
HARNESS_CI_ARGS_r13 := --n 256 --rate 1/3 --frames 10 --ebn0 2 --expect-clean --seed 13
HARNESS_CI_ARGS_r14 := --n 1784 --rate 1/4 --marker-len 128 --frames 3 --ebn0 2 --expect-clean --seed 14
HARNESS_CI_ARGS_r16 := --n 1784 --rate 1/6 --marker-len 192 --iters 10 --frames 3 --ebn0 0.4 --seed 11
HARNESS_CI_ARGS_invert := --n 512 --rate 1/3 --frames 4 --ebn0 3 --invert --expect-clean --seed 21
HARNESS_CI_ARGS_slips := --n 640 --rate 1/2 --frames 9 --ebn0 4 --slip 2:1 --slip 3:-1 --slip 4:2 \
  --slip 5:-2 --slip 6:3 --slip 7:-3 --check slips --seed 22
HARNESS_CI_ARGS_flip := --n 512 --rate 1/3 --frames 6 --ebn0 3 --flip 2 --check flip --seed 23
HARNESS_CI_ARGS_misses := --n 512 --rate 1/3 --frames 7 --ebn0 4 --track-thresh 600 --miss-limit 2 \
  --erase 3 --erase 6 --erase 7 --seed 24
HARNESS_CI_ARGS_backpressure := --n 300 --rate 1/2 --frames 16 --ebn0 3 --egress bursty --seed 25
HARNESS_CI_ARGS_gaps := --n 300 --rate 1/3 --frames 5 --ebn0 3 --ingress gaps --duty 0.05 --seed 26
HARNESS_CI_ARGS_drops := --n 256 --rate 1/2 --frames 48 --ebn0 3 --ingress line --egress stall \
  --iters 2 --min-drops 1 --seed 27
HARNESS_CI_ARGS_reset := --n 256 --rate 1/3 --frames 4 --ebn0 3 --reset-at 2 --reset-mid-record \
  --egress random --check resetbeat --seed 28
HARNESS_CI_ARGS_early := --n 256 --rate 1/2 --frames 2 --ebn0 3 --early-access --seed 29
HARNESS_CI_ARGS_registers := --n 256 --rate 1/2 --frames 2 --ebn0 3 --axi-rules --seed 30
HARNESS_CI_ARGS_change := --n 256 --rate 1/3 --frames 2 --change-n 1000 --change-rate 1/2 \
  --change-frames 2 --ebn0 3 --expect-clean --seed 31
HARNESS_CI_ARGS_saturated := --n 512 --rate 1/3 --frames 4 --ebn0 3 --amplitude 110 --set kappa=63 \
  --expect-clean --check saturated --seed 32
HARNESS_CI_ARGS_stops := --n 1000 --rate 1/3 --frames 4 --ebn0 3 --stop s2 --set theta=0 --check firststop \
  --seed 33
HARNESS_CI_ARGS_eccfix := --n 512 --rate 1/2 --frames 3 --ebn0 3 --inject 5:1 --expect-clean --seed 34
HARNESS_CI_ARGS_ecctable := --n 512 --rate 1/2 --frames 3 --ebn0 3 --inject 9:2 --seed 35
HARNESS_CI_ARGS_eccchange := --n 256 --rate 1/2 --iters 2 --frames 2 --ebn0 3 --inject 3:2 --change-n 256 \
  --change-rate 1/3 --change-frames 2 --seed 215
HARNESS_CI_ARGS_eccfixchange := --n 256 --rate 1/2 --frames 2 --ebn0 3 --inject 3:1 --change-n 256 \
  --change-rate 1/3 --change-frames 2 --expect-clean --seed 216
HARNESS_CI_ARGS_v128 := --n 1000 --rate 1/3 --frames 4 --ebn0 2 --set acq_len=128 --expect-clean --seed 38
HARNESS_CI_ARGS_budget := --n 256 --rate 1/3 --frames 24 --ebn0 2 --ingress line --set "budget = 4:200 2:800" \
  --allow-drops --seed 36
HARNESS_CI_ARGS_firstcrc := --profile dv/tests/cases/profile_r13_n1000.txt --stop crc --frames 4 --ebn0 8 \
  --check firststop --seed 40
HARNESS_CI_ARGS_heldmax := --n 900 --rate 1/6 --frames 30 --ebn0 3 --ingress line --iters 32 --allow-drops \
  --check heldmax --seed 39
HARNESS_CI_ARGS_acquire := --n 512 --rate 1/3 --frames 4 --ebn0 4 --conf 3 --acq-thresh 3000 --erase 1 \
  --expect-clean --seed 37
HARNESS_CI_ARGS_flush := --n 256 --rate 1/3 --frames 3 --ebn0 3 --end marker --flush control \
  --change-n 400 --change-rate 1/2 --change-frames 3 --expect-clean --seed 61
HARNESS_CI_ARGS_idleflush := --n 300 --rate 1/2 --frames 3 --ebn0 3 --end codeword --flush idle --flush-idle 1000 \
  --change-n 256 --change-rate 1/3 --change-frames 3 --expect-clean --seed 62
HARNESS_CI_ARGS_flushmiss := --n 256 --rate 1/2 --frames 2 --ebn0 3 --end before --flush control --miss-limit 1 \
  --expect-clean --seed 63
HARNESS_CI_ARGS_flushresume := --n 256 --rate 1/3 --frames 3 --ebn0 3 --end resume --flush control --expect-clean \
  --seed 64
HARNESS_CI_ARGS_flushquiesced := --n 256 --rate 1/3 --frames 3 --ebn0 3 --end marker --flush control --quiesce-first \
  --expect-clean --seed 65
HARNESS_CI_ARGS_wrap := --n 256 --rate 1/3 --frames 6 --ebn0 3 --index-wrap 2 --expect-clean --seed 66
HARNESS_CI_ARGS_longstall := --n 256 --rate 1/3 --frames 10 --ebn0 3 --egress long --stall-max 20000 --poll 7 \
  --seed 71
HARNESS_CI_ARGS_lagsync := --n 512 --rate 1/3 --frames 12 --ebn0 4 --track-thresh 600 --miss-limit 2 \
  --erase 3 --erase 6 --erase 7 --erase 10 --erase 11 --slip 4:1 --flip 8 --end decision --flush control \
  --check lagsync --seed 81
HARNESS_CI_ARGS_lagout := --n 256 --rate 1/2 --frames 48 --ebn0 0.5 --ingress line --egress stall --iters 2 \
  --set crc=16 --set crc_poly=0x8005 --min-drops 1 --check lagout --seed 82
HARNESS_CI_ARGS_nogap := --n 512 --rate 1/3 --frames 6 --ebn0 3 --egress random --expect-clean --check nogap --seed 83
HARNESS_CI_ARGS_resets := --n 256 --rate 1/3 --frames 3 --ebn0 4 --resets 6 --egress random --seed 91
HARNESS_CI_ARGS_clearrunning := --n 256 --rate 1/3 --frames 3 --ebn0 3 --refused-clear running --expect-clean \
  --seed 92
HARNESS_CI_ARGS_clearquiesce := --n 256 --rate 1/3 --frames 3 --ebn0 3 --refused-clear quiesce --expect-clean \
  --seed 93
HARNESS_CI_ARGS_clearprofile := --n 256 --rate 1/3 --frames 3 --ebn0 3 --refused-clear profile --expect-clean \
  --seed 94
HARNESS_FULL := r12 r13 r14 r16 invert slips flip misses backpressure gaps drops reset early registers change \
  saturated stops eccfix ecctable eccchange eccfixchange budget acquire v128 heldmax firstcrc flush idleflush \
  flushmiss flushresume flushquiesced wrap longstall lagsync lagout nogap resets clearrunning clearquiesce \
  clearprofile
# CI runs HARNESS_CI in both builds and HARNESS_CI_LARGE in the large build
# alone, to keep CI on two cores inside its time. harness-full runs every case.
HARNESS_CI := r13 slips flip gaps drops reset early registers saturated stops ecctable eccchange budget heldmax \
  firstcrc flush flushmiss flushquiesced wrap lagout clearrunning clearquiesce clearprofile
HARNESS_CI_LARGE := r12 r14 r16 invert misses backpressure change eccfix eccfixchange acquire v128 idleflush \
  flushresume longstall lagsync nogap resets

$(foreach build,$(HARNESS_BUILDS),$(foreach test,$(HARNESS_FULL), \
  $(eval $(call $(call harness_kind,harness-$(build)-$(test)),harness-$(build)-$(test),$(build),$(HARNESS_CI_ARGS_$(test))))))
HARNESS_CI_TESTS := $(addprefix harness-large-,$(HARNESS_CI) $(HARNESS_CI_LARGE)) $(addprefix harness-small-,$(HARNESS_CI))
TOP_TESTS += $(HARNESS_CI_TESTS)

# Radix-4 configurations against the same model
# The reduced set is in TOP_TESTS unless HARNESS_RADIX4 is 0, and harness-r4-full
# runs every case. The stride table, pi(k) = 8(k mod M) + floor(k / M) with
# M = N / 8, keeps one extrinsic bank busy for M steps in a row. Every table is
# read in the constituent-2 halves, so the table errors strike there.
HARNESS_R4_ARGS_oddn := --n 1001 --rate 1/3 --frames 6 --ebn0 3 --set acq_len=79 --expect-clean --seed 201
HARNESS_R4_ARGS_v0 := --n 1000 --rate 1/2 --frames 5 --ebn0 3 --set acq_len=0 --set perm=stride --expect-clean \
  --seed 202
HARNESS_R4_ARGS_v128 := --n 2000 --rate 1/3 --frames 4 --ebn0 2 --set acq_len=128 --set perm=stride --expect-clean \
  --seed 203
HARNESS_R4_ARGS_ecctable := --n 1001 --rate 1/2 --frames 3 --ebn0 3 --inject 60:2 --seed 204
HARNESS_R4_ARGS_slipflip := --n 640 --rate 1/2 --frames 10 --ebn0 4 --slip 2:1 --slip 3:-1 --slip 4:2 --slip 5:-2 \
  --slip 6:3 --slip 7:-3 --flip 8 --check slips --check flip --seed 205
HARNESS_R4_ARGS_saturated := $(HARNESS_CI_ARGS_saturated)
HARNESS_R4_ARGS_stops := $(HARNESS_CI_ARGS_stops)
HARNESS_R4_ARGS_resets := $(HARNESS_CI_ARGS_resets)
HARNESS_R4_ARGS_r16 := $(HARNESS_CI_ARGS_r16)
HARNESS_R4_ARGS_random := --n 1784 --rate 1/3 --frames 4 --ebn0 2 --set perm=random --expect-clean --seed 206
HARNESS_R4_ARGS_ringwrap := --n 4000 --rate 1/3 --frames 12 --ebn0 2 --set perm=stride --expect-clean \
  --check ringwrap --seed 207
HARNESS_R4_ARGS_oddv := --n 1784 --rate 1/2 --frames 4 --ebn0 3 --set acq_len=127 --expect-clean --seed 208
HARNESS_R4_ARGS_v1 := --n 257 --rate 1/3 --frames 6 --ebn0 3 --set acq_len=1 --set perm=random --expect-clean --seed 209
HARNESS_R4_ARGS_eccfix := --n 1001 --rate 1/2 --frames 3 --ebn0 3 --inject 60:1 --expect-clean --seed 210
HARNESS_R4_ARGS_ecclast := --n 1001 --rate 1/2 --frames 3 --ebn0 3 --inject 125:2 --seed 211
HARNESS_R4_ARGS_firstcrc := $(HARNESS_CI_ARGS_firstcrc)
HARNESS_R4_ARGS_firstcombined := --profile dv/tests/cases/profile_r13_n1000.txt --stop combined --set theta=0 \
  --frames 6 --ebn0 8 --check firststop --seed 213
HARNESS_R4_ARGS_combined := --profile dv/tests/cases/profile_r13_n1000.txt --stop combined --frames 8 --ebn0 1.2 \
  --seed 212
HARNESS_R4_ARGS_heldmax := $(HARNESS_CI_ARGS_heldmax)
HARNESS_R4_ARGS_budget := $(HARNESS_CI_ARGS_budget)
HARNESS_R4_ARGS_flush := $(HARNESS_CI_ARGS_flush)
HARNESS_R4_ARGS_flushresume := $(HARNESS_CI_ARGS_flushresume)
HARNESS_R4_ARGS_wrap := $(HARNESS_CI_ARGS_wrap)
HARNESS_R4_ARGS_reset := $(HARNESS_CI_ARGS_reset)
HARNESS_R4_ARGS_backpressure := $(HARNESS_CI_ARGS_backpressure)
HARNESS_R4_ARGS_eccchange := --n 256 --rate 1/2 --iters 2 --frames 2 --ebn0 3 --inject 3:2 --change-n 256 \
  --change-rate 1/3 --change-frames 2 --seed 214
# CI runs HARNESS_R4_CI in both configurations and HARNESS_R4_CI_LARGE in
# large-r4 alone
HARNESS_R4_CI := oddn v0 ecctable slipflip saturated stops
HARNESS_R4_CI_LARGE := ringwrap
HARNESS_R4_FULL := $(HARNESS_R4_CI) $(HARNESS_R4_CI_LARGE) v128 resets r16 random oddv v1 eccfix ecclast firstcrc \
  firstcombined combined heldmax budget flush flushresume wrap reset backpressure eccchange

harness_r4_name = harness-r4-$(patsubst %-r4,%,$(1))-$(2)
harness_r4_test = $(call $(call harness_kind,$(1)),$(1),$(2),$(3))
$(foreach build,$(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_R4_FULL), \
  $(eval $(call harness_r4_test,$(call harness_r4_name,$(build),$(test)),$(build),$(HARNESS_R4_ARGS_$(test))))))
HARNESS_R4_CI_TESTS := $(foreach build,$(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_R4_CI), \
  $(call harness_r4_name,$(build),$(test)))) $(addprefix harness-r4-large-,$(HARNESS_R4_CI_LARGE))
HARNESS_RADIX4 ?= 1
ifeq ($(HARNESS_RADIX4),1)
TOP_TESTS += $(HARNESS_R4_CI_TESTS)
endif

.PHONY: harness-r4 harness-r4-full
harness-r4:
	$(call run_tests,$(HARNESS_R4_CI_TESTS),)

harness-r4-full:
	$(call run_tests,$(foreach build,$(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_R4_FULL), \
	  $(call harness_r4_name,$(build),$(test)))),)

# Code slots, both builds. The CI lists are in TOP_TESTS unless HARNESS_SLOTS
# is 0, and harness-slots runs every case either way. The full
# rate cases send at line rate with one iteration at rates 1/4 and 1/6, which
# the small build's single engine keeps up with, so no frame may drop.
HARNESS_SLOT_FULL := --n 512 --rate 1/4 --slot1-rate 1/6 --ingress line --iters 1 --ebn0 3
HARNESS_SLOT_PAIR := --n 256 --rate 1/3 --slot1-rate 1/2
HARNESS_SLOT_ARGS_alt := $(HARNESS_SLOT_FULL) --slots alternate --slot-mode register --frames 8 --check slotchain \
  --seed 301
HARNESS_SLOT_ARGS_altstream := $(HARNESS_SLOT_FULL) --slots alternate --slot-mode stream --frames 8 \
  --check slotchain --seed 302
HARNESS_SLOT_ARGS_random := $(HARNESS_SLOT_FULL) --slots random --slot-mode register --frames 10 --check slotchain \
  --seed 303
HARNESS_SLOT_ARGS_randomstream := $(HARNESS_SLOT_FULL) --slots random --slot-mode stream --frames 10 \
  --check slotchain --seed 304
$(foreach conf,1 2 3 4,$(eval HARNESS_SLOT_ARGS_acq$(conf) := $(HARNESS_SLOT_PAIR) --slots alternate \
  --slot-mode register --conf $(conf) --frames 6 --ebn0 4 --expect-clean --check slotchain --seed 30$(conf)5))
$(foreach conf,1 2 3 4,$(eval HARNESS_SLOT_ARGS_acqstream$(conf) := $(HARNESS_SLOT_PAIR) --slots alternate \
  --slot-mode stream --conf $(conf) --frames 6 --ebn0 4 --expect-clean --check slotchain --seed 30$(conf)6))
HARNESS_SLOT_ARGS_slips := --n 640 --rate 1/2 --slot1-rate 1/3 --slots alternate --frames 9 --ebn0 4 --slip 2:1 \
  --slip 3:-1 --slip 4:2 --slip 5:-2 --slip 6:3 --slip 7:-3 --check slips --check slipswitch --seed 311
HARNESS_SLOT_ARGS_flip := --n 512 --rate 1/3 --slot1-rate 1/2 --slots alternate --slot-mode stream --frames 7 \
  --ebn0 3 --flip 3 --check flip --seed 312
HARNESS_SLOT_ARGS_predicted := --n 512 --rate 1/3 --slot1-rate 1/2 --slots alternate --frames 7 --ebn0 4 \
  --slip 3:2 --attenuate 4:10 --track-thresh 600 --miss-limit 2 --check predictedswitch --seed 313
HARNESS_SLOT_ARGS_located := --n 512 --rate 1/3 --slot1-rate 1/2 --slots alternate --slot-mode stream --frames 7 \
  --ebn0 4 --slip 3:2 --check slipswitch --seed 314
HARNESS_SLOT_ARGS_reload := --slot-case reload --n 512 --rate 1/4 --slot1-n 1000 --slot1-rate 1/6 --reload-n 1500 \
  --reload-rate 1/4 --slots alternate --ingress line --iters 1 --ebn0 3 --frames 6 --check slotchain --seed 315
HARNESS_SLOT_ARGS_refused := --slot-case refused --slot1-unapplied $(HARNESS_SLOT_PAIR) --slots 0,0,1 --frames 4 \
  --ebn0 4 --seed 316
HARNESS_SLOT_ARGS_regions := --slot-case regions --n 1784 --rate 1/3 --iters 1 --frames 2 --ebn0 3 --seed 317
HARNESS_SLOT_ARGS_liveaccess := --slot-case liveaccess --n 512 --rate 1/3 --slot1-n 1000 --slot1-rate 1/2 \
  --slots alternate --frames 4 --ebn0 3 --seed 318
HARNESS_SLOT_ARGS_ecc := --n 512 --rate 1/3 --slot1-n 1000 --slot1-rate 1/2 --slots alternate --frames 6 --ebn0 3 \
  --inject 9:2 --inject-slot 1 --check slotchain --seed 319
HARNESS_SLOT_ARGS_overlap := --n 1000 --rate 1/4 --slot1-rate 1/6 --slots 0,0,1 --ingress line --iters 2 \
  --frames 12 --ebn0 3 --allow-drops --seed 320
HARNESS_SLOT_ARGS_resets := $(HARNESS_SLOT_PAIR) --slots alternate --frames 3 --ebn0 4 --resets 4 --egress random \
  --seed 321
HARNESS_SLOT_ARGS_resetsinflight := $(HARNESS_SLOT_ARGS_resets) --check slotsinflight
HARNESS_SLOT_ARGS_end := $(HARNESS_SLOT_PAIR) --slots alternate --slot-mode stream --frames 4 --ebn0 3 --end marker \
  --flush control --expect-clean --seed 322
HARNESS_SLOT_ARGS_randomown := --n 512 --rate 1/4 --slot1-n 1000 --slot1-rate 1/6 --ingress line --iters 1 --ebn0 3 \
  --slots random --slot-mode stream --frames 10 --check slotchain --seed 323
HARNESS_SLOT_ARGS_endregister := $(HARNESS_SLOT_PAIR) --slots alternate --slot-mode register --ingress line --frames 4 \
  --ebn0 3 --end marker --flush control --expect-clean --check slotsinflight --seed 324
HARNESS_SLOT_ARGS_endinflight := $(HARNESS_SLOT_PAIR) --slots alternate --slot-mode stream --ingress line --frames 4 \
  --ebn0 3 --end marker --flush control --expect-clean --check slotsinflight --seed 330
HARNESS_SLOT_ARGS_predictedstream := --n 512 --rate 1/3 --slot1-rate 1/2 --slots alternate --slot-mode stream \
  --frames 7 --ebn0 4 --slip 3:2 --attenuate 4:10 --track-thresh 600 --miss-limit 2 --check predictedswitch --seed 325
HARNESS_SLOT_ARGS_acqrandom := $(HARNESS_SLOT_PAIR) --slots random --slot-mode register --conf 3 --frames 6 --ebn0 4 \
  --expect-clean --check slotchain --seed 326
HARNESS_SLOT_ARGS_acqrandomstream := $(HARNESS_SLOT_PAIR) --slots random --slot-mode stream --conf 4 --frames 6 \
  --ebn0 4 --expect-clean --check slotchain --seed 327
HARNESS_SLOT_ARGS_disabled := --slot-case disabled $(HARNESS_SLOT_PAIR) --slots 0,0,1 --frames 4 --ebn0 4 --seed 329
HARNESS_SLOT_ARGS_unapplied := --slot-case unapplied --slot1-unapplied $(HARNESS_SLOT_PAIR) --slots 0,0,1 --frames 4 \
  --ebn0 4 --seed 316
HARNESS_SLOT_ARGS_quiesced := --slot-case quiesced $(HARNESS_SLOT_PAIR) --slots 0,0,1 --frames 4 --ebn0 4 --seed 331
HARNESS_SLOT_ARGS_setup := --slot-case setup $(HARNESS_SLOT_FULL) --slots alternate --slot-mode stream --marker-len 128 \
  --frames 4 --seed 335
HARNESS_SLOT_ALL := alt altstream random randomstream acq1 acq2 acq3 acq4 acqstream1 acqstream2 acqstream3 \
  acqstream4 slips flip predicted located reload refused regions liveaccess ecc overlap resets end randomown \
  endregister endinflight predictedstream acqrandom acqrandomstream disabled unapplied resetsinflight quiesced setup
# CI runs HARNESS_SLOT_CI in both builds and the other two lists in one
# build each
HARNESS_SLOT_CI := alt altstream random randomstream acq1 acq2 acq3 acqstream1 flip predicted reload refused \
  overlap end randomown endinflight disabled unapplied quiesced setup
HARNESS_SLOT_CI_LARGE := acq4 acqstream2 acqstream3 acqstream4 slips located liveaccess ecc resets endregister \
  predictedstream acqrandomstream resetsinflight
HARNESS_SLOT_CI_SMALL := regions acqrandom
# Only part of the radix-4 slot set runs in CI, to keep CI on two cores
# inside its time, and harness-slots runs all of it.
HARNESS_SLOT_R4_ALL := alt altstream predicted reload overlap resets setup
HARNESS_SLOT_R4_CI := altstream reload overlap setup

$(foreach build,$(HARNESS_BUILDS),$(foreach test,$(HARNESS_SLOT_ALL), \
  $(eval $(call $(call harness_kind,harness-$(build)-slot$(test)),harness-$(build)-slot$(test),$(build), \
    $(HARNESS_SLOT_ARGS_$(test))))))
$(foreach build,$(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_SLOT_R4_ALL), \
  $(eval $(call $(call harness_kind,$(call harness_r4_name,$(build),slot$(test))),$(call harness_r4_name,$(build),slot$(test)),$(build), \
    $(HARNESS_SLOT_ARGS_$(test))))))

# Only the radix-4 engine copies the next frame in during the last half, and
# the check pairs the halves of the engine with the records in order, so the
# case runs on the one engine of small-r4
HARNESS_SLOT_ARGS_copyoverlap := --n 1000 --rate 1/4 --slot1-rate 1/6 --slots 0,0,1 --ingress line --iters 6 \
  --frames 12 --ebn0 3 --allow-drops --check copyoverlap --seed 328
HARNESS_SLOT_R4_SMALL := copyoverlap
$(foreach test,$(HARNESS_SLOT_R4_SMALL), \
  $(eval $(call $(call harness_kind,harness-r4-small-slot$(test)),harness-r4-small-slot$(test),small-r4, \
    $(HARNESS_SLOT_ARGS_$(test)))))
HARNESS_SLOT_TESTS := $(addprefix harness-large-slot,$(HARNESS_SLOT_CI) $(HARNESS_SLOT_CI_LARGE)) \
  $(addprefix harness-small-slot,$(HARNESS_SLOT_CI) $(HARNESS_SLOT_CI_SMALL)) \
  $(foreach build,$(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_SLOT_R4_CI), \
    $(call harness_r4_name,$(build),slot$(test)))) $(addprefix harness-r4-small-slot,$(HARNESS_SLOT_R4_SMALL))
HARNESS_SLOT_ALL_TESTS := $(foreach build,$(HARNESS_BUILDS),$(addprefix harness-$(build)-slot,$(HARNESS_SLOT_ALL))) \
  $(foreach build,$(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_SLOT_R4_ALL), \
    $(call harness_r4_name,$(build),slot$(test)))) $(addprefix harness-r4-small-slot,$(HARNESS_SLOT_R4_SMALL))
HARNESS_SLOTS ?= 1
ifeq ($(HARNESS_SLOTS),1)
TOP_TESTS += $(HARNESS_SLOT_TESTS)
endif

# Acquisition to tracking handover on streams built by the case. In late and
# edge the chain of a marker 3 symbols after j0 moves on to its next marker X
# at the lock, with X 12 offsets before the attempt's last offset E or at E
# itself, in the lower lane of the beat that starts the next attempt. In
# flush a weak marker's window is followed during the attempt, and the
# stream ends 2 symbols into the winner's next marker.
HARNESS_HANDOVER_CODE := --rate 1/2 --set tail_mask=0x33 --marker-len 32 --conf 1 --amplitude 20 --ebn0 14 \
  --ingress line --iters 4 --expect-clean
HARNESS_HANDOVER_PAIR := $(HARNESS_HANDOVER_CODE) --slots 0 --slot-mode register --acq-thresh 256 --track-thresh 256 \
  --frames 4
HARNESS_HANDOVER_ARGS_late := $(HARNESS_HANDOVER_PAIR) --n 308 --slot1-n 316 --handover late --seed 601
HARNESS_HANDOVER_ARGS_edge := $(HARNESS_HANDOVER_PAIR) --n 354 --slot1-n 356 --handover edge --seed 602
HARNESS_HANDOVER_ARGS_flush := $(HARNESS_HANDOVER_CODE) --n 256 --acq-thresh 0 --track-thresh 0 --miss-limit 15 \
  --handover flush --frames 3 --seed 611
HARNESS_HANDOVER_LARGE := late edge
HARNESS_HANDOVER_EVERY := flush
harness_handover_name = $(if $(filter %-r4,$(1)),harness-r4-$(patsubst %-r4,%,$(1))-handover$(2),harness-$(1)-handover$(2))
HARNESS_HANDOVER_TESTS := $(foreach build,large large-r4,$(foreach test,$(HARNESS_HANDOVER_LARGE), \
    $(call harness_handover_name,$(build),$(test)))) \
  $(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_HANDOVER_EVERY), \
    $(call harness_handover_name,$(build),$(test))))
harness_handover_test = $(eval $(call $(call harness_kind,$(call harness_handover_name,$(1),$(2))),$(call \
  harness_handover_name,$(1),$(2)),$(1),$(HARNESS_HANDOVER_ARGS_$(2))))
$(foreach build,large large-r4,$(foreach test,$(HARNESS_HANDOVER_LARGE),$(call harness_handover_test,$(build),$(test))))
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_HANDOVER_EVERY), \
  $(call harness_handover_test,$(build),$(test))))
TOP_TESTS += $(HARNESS_HANDOVER_TESTS)

.PHONY: harness-handover
harness-handover:
	$(call run_tests,$(HARNESS_HANDOVER_TESTS),)

.PHONY: harness-slots harness-full
harness-slots:
	$(call run_tests,$(HARNESS_SLOT_ALL_TESTS),)

# Every case of the three sets above in every build, outside CI
harness-full:
	$(call run_tests,$(foreach build,$(HARNESS_BUILDS),$(addprefix harness-$(build)-,$(HARNESS_FULL))) \
	  $(foreach build,$(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_R4_FULL), \
	    $(call harness_r4_name,$(build),$(test)))) \
	  $(HARNESS_SLOT_ALL_TESTS),)

# Longer slot runs, outside CI
HARNESS_SLOT_LONG_ARGS_random := --n 1784 --rate 1/3 --slot1-rate 1/2 --slots random --frames 60 --ebn0 1.5 \
  --egress random --seed 331
HARNESS_SLOT_LONG_ARGS_randomstream := --n 1784 --rate 1/3 --slot1-rate 1/2 --slots random --slot-mode stream \
  --frames 60 --ebn0 1.5 --egress bursty --seed 332
HARNESS_SLOT_LONG_ARGS_fill := --n 1784 --rate 1/3 --slot1-n 7136 --slot1-rate 1/3 --slots 0,0,0,1 --frames 12 \
  --ebn0 1.5 --expect-clean --seed 333
HARNESS_SLOT_LONG_ARGS_reload := --slot-case reload --n 1784 --rate 1/3 --slot1-n 1784 --slot1-rate 1/2 --slot-base 1:223 \
  --reload-n 4460 --reload-rate 1/2 --slots alternate --ingress line --iters 2 --ebn0 2 --frames 20 --check slotchain \
  --seed 334
HARNESS_SLOT_LONG := random randomstream fill
$(foreach build,$(HARNESS_BUILDS),$(foreach test,$(HARNESS_SLOT_LONG), \
  $(eval $(call harness_test,harness-long-$(build)-slot$(test),$(build),$(HARNESS_SLOT_LONG_ARGS_$(test))))))

# The reload runs at line rate with two iterations, which the one engine of
# the small build cannot keep up with, so it runs in the large build alone
HARNESS_SLOT_LONG_LARGE := reload
$(foreach test,$(HARNESS_SLOT_LONG_LARGE), \
  $(eval $(call harness_test,harness-long-large-slot$(test),large,$(HARNESS_SLOT_LONG_ARGS_$(test)))))

.PHONY: harness-slots-long
harness-slots-long:
	$(call run_tests,$(foreach build,$(HARNESS_BUILDS),$(addprefix harness-long-$(build)-slot,$(HARNESS_SLOT_LONG))) \
	  $(addprefix harness-long-large-slot,$(HARNESS_SLOT_LONG_LARGE)),)

# Mixed frame lengths at the egress. Two slots with own tables of very
# different N, so that younger short frames finish and wait in the decision
# banks while an older long frame decodes. HARNESS_MIX_HELD adds the
# held-record checks in the four-engine configurations and
# HARNESS_MIX_HELD_SMALL in the small build, whose one engine finishes its
# frames in order and holds two at most.
HARNESS_MIX_QUICK := --n 256 --rate 1/3 --slot1-n 2048 --slot1-rate 1/3 --ebn0 3
HARNESS_MIX_PAIR := --n 1784 --rate 1/3 --slot1-n 7136 --slot1-rate 1/3 --ebn0 2
# Slot 0 stops on its CRC at the first evaluation, slot 1 runs its fixed iterations
HARNESS_MIX_CRC := --set crc=16 --set crc_poly=0x8005 --stop crc --slot1-set stop_mode=fixed --ebn0 4
HARNESS_MIX_ARGS_quickruns := $(HARNESS_MIX_QUICK) --iters 2 --ingress line --slots 1,0,0,0,0,0,0 --slot-mode stream \
  --frames 10 --check slotchain --seed 401
HARNESS_MIX_HELD_quickruns := --held-behind 5
HARNESS_MIX_ARGS_quickcrc := $(HARNESS_MIX_QUICK) $(HARNESS_MIX_CRC) --iters 4 --ingress line --slots 1,0,0,0 \
  --frames 10 --check slotchain --seed 402
HARNESS_MIX_HELD_quickcrc := --held-behind 3
# One long frame with six iterations, then 44 short ones with one, on a
# line-rate input, so that the queue overflows while the long frame decodes
HARNESS_MIX_ARGS_quickdrops := $(HARNESS_MIX_QUICK) --iters 1 --slot1-set iter_max=6 --ingress line \
  --slots 100000000000000000000000000000000000000000000 --frames 46 --min-drops 1 --seed 403
HARNESS_MIX_HELD_quickdrops := --held-behind 5 --check helddrops
# The radix-4 engine decodes the long frame in about half the time, so it runs twelve iterations there
HARNESS_MIX_R4_quickdrops := --slot1-set iter_max=12
HARNESS_MIX_ARGS_quickreset := $(HARNESS_MIX_QUICK) --iters 2 --ingress line --slots 1,0,0,0 --frames 4 --reset-at 0 \
  --reset-held 20000 --check slotsinflight --seed 404
HARNESS_MIX_ARGS_quickend := $(HARNESS_MIX_QUICK) --iters 4 --slots 1,0,0 --slot-mode stream --ingress line \
  --frames 6 --end marker --flush control --check slotsinflight --seed 405
HARNESS_MIX_ARGS_quickstall := $(HARNESS_MIX_QUICK) --iters 2 --ingress line --slots 1,0,0,0 --frames 12 \
  --egress long --stall-max 20000 --poll 50 --allow-drops --seed 406
HARNESS_MIX_HELD_quickstall := --held-behind 3
HARNESS_MIX_HELD_SMALL_quickstall := --held-behind 1
HARNESS_MIX_ARGS_quickreload := $(HARNESS_MIX_QUICK) --slot-case reload --iters 2 --slots 1,0,0,0 --reload-n 1000 \
  --reload-rate 1/2 --frames 8 --check slotchain --seed 407
HARNESS_MIX_HELD_quickreload := --held-behind 3
HARNESS_MIX_ARGS_alt := $(HARNESS_MIX_PAIR) --slots alternate --frames 16 --check slotchain --seed 411
HARNESS_MIX_HELD_alt := --held-behind 1
HARNESS_MIX_ARGS_random := $(HARNESS_MIX_PAIR) --slots random --slot-mode stream --frames 24 --check slotchain \
  --seed 412
HARNESS_MIX_HELD_random := --held-behind 1
HARNESS_MIX_ARGS_shortruns := $(HARNESS_MIX_PAIR) --slots 1,0,0,0,0,0,0 --frames 16 --check slotchain --seed 413
HARNESS_MIX_HELD_shortruns := --held-behind 4
HARNESS_MIX_ARGS_longruns := $(HARNESS_MIX_PAIR) --slots 0,0,0,0,1,1 --slot-mode stream --frames 18 \
  --check slotchain --seed 414
HARNESS_MIX_HELD_longruns := --held-behind 2
HARNESS_MIX_ARGS_randomegress := $(HARNESS_MIX_PAIR) --slots random --egress random --frames 20 --seed 415
HARNESS_MIX_HELD_randomegress := --held-behind 1
HARNESS_MIX_ARGS_bursty := $(HARNESS_MIX_PAIR) --slots alternate --slot-mode stream --egress bursty --frames 16 \
  --seed 416
HARNESS_MIX_HELD_bursty := --held-behind 1
HARNESS_MIX_ARGS_longstall := $(HARNESS_MIX_PAIR) --slots 1,0,0,0 --egress long --stall-max 100000 --poll 50 \
  --frames 12 --seed 417
HARNESS_MIX_HELD_longstall := --held-behind 3
HARNESS_MIX_HELD_SMALL_longstall := --held-behind 1
HARNESS_MIX_ARGS_end := $(HARNESS_MIX_PAIR) --slots 1,0,0 --slot-mode stream --ingress line --frames 6 --end marker \
  --flush control --check slotsinflight --seed 418
# The one engine of the small build drops behind the held egress, while
# four engines with eight decision banks hold all six frames
HARNESS_MIX_ARGS_heldreset := $(HARNESS_MIX_PAIR) --ingress line --slots 1,0,0,0 --frames 6 --reset-at 0 \
  --reset-held 150000 --check slotsinflight --seed 419
HARNESS_MIX_HELD_SMALL_heldreset := --allow-drops
HARNESS_MIX_ARGS_resets := $(HARNESS_MIX_PAIR) --slots alternate --frames 4 --resets 4 --egress random \
  --check slotsinflight --seed 420
HARNESS_MIX_ARGS_crc := $(HARNESS_MIX_PAIR) $(HARNESS_MIX_CRC) --slots 1,0,0,0 --frames 16 --check slotchain \
  --seed 421
HARNESS_MIX_HELD_crc := --held-behind 3
HARNESS_MIX_ARGS_s2 := $(HARNESS_MIX_PAIR) --stop s2 --set theta=0 --slot1-set stop_mode=fixed --slots random \
  --frames 20 --check slotchain --seed 422
HARNESS_MIX_HELD_s2 := --held-behind 1
# Here the long slot stops early on its CRC at a lower Eb/N0 and the short
# slot runs fixed iterations. Two confirmations keep the acquisition off
# noise, which at 1.2 dB locked falsely with one.
HARNESS_MIX_ARGS_longcrc := $(HARNESS_MIX_PAIR) --slot1-set crc=16 --slot1-set crc_poly=0x8005 \
  --slot1-set stop_mode=crc --ebn0 1.6 --conf 2 --slots random --frames 20 --check slotchain --seed 423
HARNESS_MIX_ARGS_drops := $(HARNESS_MIX_PAIR) --slots 1,0,0,0,0,0,0 --ingress line --frames 60 --min-drops 1 \
  --seed 424
HARNESS_MIX_HELD_drops := --held-behind 3 --check helddrops
# N = 256 and 8,664 fill the RAM (32 and 1,083 words)
HARNESS_MIX_ARGS_wide := --n 256 --rate 1/3 --slot1-n 8664 --slot1-rate 1/2 --iters 4 --ebn0 3 \
  --slots 1,0,0,0,0,0,0 --frames 16 --check slotchain --seed 425
HARNESS_MIX_HELD_wide := --held-behind 4

# The paced duty follows the radix-2 decoding time, so the radix-4 runs of
# the paced cases take twice that duty, to load the engines as much as in
# the large build
$(foreach test,alt random shortruns longruns randomegress bursty longstall resets crc s2 longcrc wide, \
  $(eval HARNESS_MIX_R4_$(test) := --duty 0.31))
HARNESS_MIX_R4_quickreload := --duty 0.52

# CI runs HARNESS_MIX_CI in large, HARNESS_MIX_CI_R4 in large-r4 and
# HARNESS_MIX_CI_SMALL in small. make harness-mix runs the quick cases and
# the N = 1,784 and 7,136 cases in every configuration listed below.
HARNESS_MIX_CI := quickruns quickcrc quickdrops quickreset
HARNESS_MIX_CI_R4 := quickruns
HARNESS_MIX_CI_SMALL := quickend
HARNESS_MIX_QUICK_ALL := quickruns quickcrc quickdrops quickreset quickend quickstall quickreload
HARNESS_MIX_LONG := alt random shortruns longruns randomegress bursty longstall end heldreset resets crc s2 longcrc \
  drops wide
HARNESS_MIX_SMALL_LONG := alt longstall end heldreset crc
harness_mix_args = $(HARNESS_MIX_ARGS_$(2)) $(if $(filter small%,$(1)),$(HARNESS_MIX_HELD_SMALL_$(2)),$(HARNESS_MIX_HELD_$(2))) \
  $(if $(filter %-r4,$(1)),$(HARNESS_MIX_R4_$(2)))
harness_mix_name = $(if $(filter %-r4,$(1)),harness-r4-$(patsubst %-r4,%,$(1))-mix$(2),harness-$(1)-mix$(2))
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_MIX_QUICK_ALL) $(HARNESS_MIX_LONG), \
  $(eval $(call $(call harness_kind,$(call harness_mix_name,$(build),$(test))),$(call harness_mix_name,$(build),$(test)),$(build), \
    $(call harness_mix_args,$(build),$(test))))))
HARNESS_MIX_TESTS := $(foreach test,$(HARNESS_MIX_CI),$(call harness_mix_name,large,$(test))) \
  $(foreach test,$(HARNESS_MIX_CI_R4),$(call harness_mix_name,large-r4,$(test))) \
  $(foreach test,$(HARNESS_MIX_CI_SMALL),$(call harness_mix_name,small,$(test)))
HARNESS_MIX_ALL_TESTS := $(foreach build,large large-r4,$(foreach test,$(HARNESS_MIX_QUICK_ALL) $(HARNESS_MIX_LONG), \
    $(call harness_mix_name,$(build),$(test)))) \
  $(foreach test,$(HARNESS_MIX_QUICK_ALL) $(HARNESS_MIX_SMALL_LONG),$(call harness_mix_name,small,$(test)))
HARNESS_MIX ?= 1
ifeq ($(HARNESS_MIX),1)
TOP_TESTS += $(HARNESS_MIX_TESTS)
endif

# Requests that meet, in every configuration: OUT_SEQ with the egress held
# from the start, the apply of slot 1 while a slot 1 frame in the old code is
# tracked, and an apply written with QUIESCE and FLUSH. The slot bit edges run
# in the one-lane configurations, where the checkers sample each symbol's
# slot bit alone: 65 noise symbols of slot 0 ahead of frames of slot 1, which
# was never applied, and SELECT toggled right after a frame's slot sample.
# The noise of seed 607 makes the first acquisition attempt keep offset 16,
# whose slot sample is the last noise symbol.
HARNESS_DIRECTED_PAIR := --n 256 --rate 1/2 --slot1-n 320 --slot1-rate 1/2 --marker-len 32 --ebn0 4
HARNESS_DIRECTED_ARGS_heldseq := --n 256 --rate 1/2 --marker-len 32 --frames 3 --ebn0 3 --case heldseq --seed 501
HARNESS_DIRECTED_ARGS_trackedapply := $(HARNESS_DIRECTED_PAIR) --slots 0 --slot-mode stream --case trackedapply \
  --change 4 --iters 2 --frames 2 --seed 502
HARNESS_DIRECTED_ARGS_applyflush := --n 256 --rate 1/3 --marker-len 32 --frames 2 --ebn0 3 --case applyflush \
  --change 144 --iters 2 --seed 503
HARNESS_DIRECTED_ARGS_slotedge := $(HARNESS_DIRECTED_PAIR) --slot1-unapplied --slots 1,1,1,0 --slot-mode stream \
  --prefix 65 --prefix-slot 0 --ingress line --iters 2 --case slotedge --frames 3 --seed 607
HARNESS_DIRECTED_ARGS_selecttoggle := $(HARNESS_DIRECTED_PAIR) --slots alternate --slot-mode register \
  --case selecttoggle --iters 2 --frames 6 --seed 505
HARNESS_DIRECTED_EVERY := heldseq trackedapply applyflush leadapply leadapplydecided acqapply acqapplyconf \
  acqapplybefore acqapplylower acqapplylowerconf
HARNESS_DIRECTED_ONE_LANE := slotedge selecttoggle

# Apply of slot 1 next to a slot 1 frame of the old code, in a code 4 symbols
# of N longer, so that the trailing window of either length finds the old
# frame's trailing marker. In tracking the apply falls between the frame's
# marker and its slot sample, before that marker is decided (leadapply) or
# after it, the marker located 12 symbols late (leadapplydecided), and the
# frame is refused. The acquisition cases apply while the first attempt holds
# a candidate on the frame: after its slot sample (acqapply), at two
# confirmations with the frame's marker the last one (acqapplyconf), 10
# symbols after its marker (acqapplyearly) and before its sample
# (acqapplybefore). The apply also raises B_max, and so moves the end of the
# search interval in progress. The small build takes the acqapplyearly apply
# 5 symbols after the marker, inside the order-free band, so that case stays
# out of CI.
HARNESS_DIRECTED_ACQ := $(HARNESS_DIRECTED_PAIR) --slots 0 --slot-mode stream --prefix-slot 0 --acq-thresh 256 \
  --track-thresh 256 --change 4 --iters 2 --frames 1
HARNESS_DIRECTED_ARGS_acqapply := $(HARNESS_DIRECTED_ACQ) --case acqapply --prefix 20 --seed 511
HARNESS_DIRECTED_ARGS_acqapplyconf := $(HARNESS_DIRECTED_ACQ) --case acqapply --prefix 400 --conf 2 --seed 512
HARNESS_DIRECTED_ARGS_acqapplyearly := $(HARNESS_DIRECTED_ACQ) --case acqapply --prefix 20 --apply-at 4 --seed 513
HARNESS_DIRECTED_ARGS_acqapplybefore := $(HARNESS_DIRECTED_ACQ) --case acqapply --prefix 20 --apply-at 24 --seed 515
HARNESS_DIRECTED_ARGS_leadapply := $(HARNESS_DIRECTED_PAIR) --slots 0 --slot-mode stream --case leadapply \
  --track-thresh 256 --change 4 --iters 2 --frames 2 --seed 514
HARNESS_DIRECTED_ARGS_leadapplydecided := $(HARNESS_DIRECTED_ARGS_leadapply) --lead-slip 12 --apply-at 36

# Apply of slot 1 alone that lowers B_max from 1,200 to 800 after the search
# interval in progress has covered more than 800 offsets: the first one at
# count 1 (acqapplylower) and the second one at count 2 (acqapplylowerconf).
# Slot 1 sends no frame. The interval must end at once, with lock on the
# marker that the winner's chain has moved on to, and the stream ends in the
# codeword after the ninth marker with a flush.
HARNESS_DIRECTED_LOWER := --n 310 --rate 1/2 --slot1-n 576 --slot1-rate 1/2 --set "tail_mask = 0x33" \
  --slot1-set "tail_mask = 0x33" --marker-len 32 --ebn0 14 --slots 0 --slot-mode stream --prefix 30 --prefix-slot 0 --acq-thresh 448 --track-thresh 448 --miss-limit 2 \
  --change -200 --iters 2 --end codeword --flush control --case acqapplylower
HARNESS_DIRECTED_ARGS_acqapplylower := $(HARNESS_DIRECTED_LOWER) --apply-at 1032 --frames 7 --seed 516
HARNESS_DIRECTED_ARGS_acqapplylowerconf := $(HARNESS_DIRECTED_LOWER) --conf 2 --apply-at 2132 --frames 5 --seed 517
HARNESS_DIRECTED_OPEN := acqapplyearly
harness_directed_name = $(if $(filter %-r4,$(1)),harness-r4-$(patsubst %-r4,%,$(1))-$(2),harness-$(1)-$(2))

HARNESS_DIRECTED_TESTS := $(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_DIRECTED_EVERY), \
    $(call harness_directed_name,$(build),$(test)))) \
  $(foreach build,small small-r4,$(foreach test,$(HARNESS_DIRECTED_ONE_LANE),$(call harness_directed_name,$(build),$(test))))
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_DIRECTED_EVERY) $(HARNESS_DIRECTED_ONE_LANE) \
  $(HARNESS_DIRECTED_OPEN), \
  $(eval $(call $(call harness_kind,$(call harness_directed_name,$(build),$(test))),$(call harness_directed_name,$(build),$(test)),$(build), \
    $(HARNESS_DIRECTED_ARGS_$(test))))))
TOP_TESTS += $(HARNESS_DIRECTED_TESTS)

.PHONY: harness-directed
harness-directed:
	$(call run_tests,$(HARNESS_DIRECTED_TESTS),)

.PHONY: harness-mix
harness-mix:
	$(call run_tests,$(HARNESS_MIX_ALL_TESTS),)

# Longer runs, outside CI
HARNESS_LONG_ARGS_typical := --n 1784 --rate 1/6 --marker-len 192 --iters 10 --ebn0 0.4 --frames 40 --seed 11
HARNESS_LONG_ARGS_r13crc := --profile dv/tests/cases/profile_r13_n1000.txt --frames 40 --ebn0 1.5 --seed 41
HARNESS_LONG_ARGS_n8920 := --profile dv/tests/cases/profile_r13_n8920.txt --frames 12 --ebn0 1.0 --seed 42
HARNESS_LONG_ARGS_slips := --n 1784 --rate 1/3 --frames 30 --ebn0 1.5 --slip 4:1 --slip 9:-3 --slip 15:2 \
  --slip 21:-1 --flip 25 --egress random --check slips --check flip --seed 43
HARNESS_LONG_ARGS_line := --n 1000 --rate 1/2 --frames 80 --ebn0 2 --ingress line --egress bursty \
  --allow-drops --seed 44
HARNESS_LONG_ARGS_budget := --n 1000 --rate 1/3 --frames 60 --ebn0 1.5 --ingress line --iters 12 \
  --set "budget = 6:2000 3:6000" --allow-drops --seed 45
HARNESS_LONG_ARGS_heldmax := --n 512 --rate 1/3 --frames 80 --ebn0 0.5 --ingress line --iters 32 \
  --allow-drops --seed 46
HARNESS_LONG_ARGS_combined := --profile dv/tests/cases/profile_r13_n1000.txt --stop combined --frames 30 \
  --ebn0 1.2 --seed 47
HARNESS_LONG_ARGS_firstcombined := --profile dv/tests/cases/profile_r13_n1000.txt --stop combined --set theta=0 \
  --frames 12 --ebn0 8 --check firststop --seed 48
HARNESS_LONG_ARGS_stops300 := --n 256 --rate 1/2 --frames 300 --iters 4 --stop s2 --set "theta = 24" --ebn0 2.5 \
  --egress bursty --poll 50 --seed 101
HARNESS_LONG_ARGS_stalls400 := --n 256 --rate 1/3 --frames 400 --ingress line --egress long --stall-max 30000 \
  --poll 50 --allow-drops --seed 102
HARNESS_LONG := typical r13crc n8920 slips line budget heldmax combined firstcombined stops300 stalls400

$(foreach build,$(HARNESS_BUILDS),$(foreach test,$(HARNESS_LONG), \
  $(eval $(call harness_test,harness-long-$(build)-$(test),$(build),$(HARNESS_LONG_ARGS_$(test))))))

.PHONY: harness-long
harness-long:
	$(call run_tests,$(foreach build,$(HARNESS_BUILDS),$(addprefix harness-long-$(build)-,$(HARNESS_LONG))),)

# Throughput at N = 8920, rate 1/3, 8 fixed iterations, line-rate input and a free egress
$(eval $(call harness_test,harness-perf-large,large,--perf --perf-limit 4.3 --frames 40 --seed 51))
$(eval $(call harness_test,harness-perf-small,small,--perf --perf-limit 17.0 --frames 24 --seed 52))
$(eval $(call harness_test,harness-perf-v128-large,large,--perf --frames 40 --set acq_len=128 --seed 53))
$(eval $(call harness_test,harness-perf-v128-small,small,--perf --frames 24 --set acq_len=128 --seed 54))

# The radix-4 runs also print every half and frame against the latency budget, with the stall counts
$(eval $(call harness_test,harness-perf-large-r4,large-r4,--perf --perf-limit 2.15 --frames 40 --seed 51))
$(eval $(call harness_test,harness-perf-small-r4,small-r4,--perf --perf-limit 8.5 --frames 24 --seed 52))

# Two slots against each slot alone at 8 fixed iterations, line-rate input
# and a free egress: one shared table (N = 4,460 at rates 1/3 and 1/2) and
# two tables that fill the RAM (N = 1,784 and 7,136 at rate 1/3)
HARNESS_PERF_SLOT_FRAMES_large := 40
HARNESS_PERF_SLOT_FRAMES_small := 24
HARNESS_PERF_SLOT_FRAMES_large-r4 := 40
HARNESS_PERF_SLOT_FRAMES_small-r4 := 24
HARNESS_PERF_SLOT_RUN := --slot-perf --slot-perf-limit 1.0 --iters 8 --stop fixed --ingress line --allow-drops
HARNESS_PERF_SLOT_ARGS_shared := --n 4460 --rate 1/3 --slot1-rate 1/2 --seed 58
HARNESS_PERF_SLOT_ARGS_own := --n 1784 --rate 1/3 --slot1-n 7136 --slot1-rate 1/3 --seed 59
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS),$(foreach pair,shared own, \
  $(eval $(call harness_test,harness-perf-slots-$(pair)-$(build),$(build),$(HARNESS_PERF_SLOT_RUN) \
    --frames $(HARNESS_PERF_SLOT_FRAMES_$(build)) $(HARNESS_PERF_SLOT_ARGS_$(pair))))))
HARNESS_PERF_SLOTS := $(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS), \
  harness-perf-slots-shared-$(build) harness-perf-slots-own-$(build))

.PHONY: harness-perf
harness-perf: harness-perf-large harness-perf-small harness-perf-v128-large harness-perf-v128-small \
  harness-perf-large-r4 harness-perf-small-r4 \
  $(HARNESS_PERF_SLOTS)

# Long throughput runs at the perf settings and limits, outside CI. Each must
# measure at least HARNESS_PERF_LONG_ROUNDS whole rounds of the engines after
# the first, and prints every half and frame beside the budget.
HARNESS_PERF_LONG_ROUNDS := 8
HARNESS_PERF_LONG_ARGS_large := --perf-limit 4.3 --frames 160 --seed 56
HARNESS_PERF_LONG_ARGS_small := --perf-limit 17.0 --frames 220 --seed 57
HARNESS_PERF_LONG_ARGS_large-r4 := --perf-limit 2.15 --frames 100 --seed 56
HARNESS_PERF_LONG_ARGS_small-r4 := --perf-limit 8.5 --frames 120 --seed 57
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS), \
  $(eval $(call harness_test,harness-perf-long-$(build),$(build),--perf --halves \
    --perf-rounds $(HARNESS_PERF_LONG_ROUNDS) $(HARNESS_PERF_LONG_ARGS_$(build)))))

.PHONY: harness-perf-long
harness-perf-long:
	$(call run_tests,$(addprefix harness-perf-long-,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS)),)

# Stall counts of a random and of the stride table at the perf settings, outside CI
HARNESS_PERF_FRAMES_large-r4 := 40
HARNESS_PERF_FRAMES_small-r4 := 24
HARNESS_PERF_TABLES := random stride
$(foreach build,$(HARNESS_RADIX4_BUILDS),$(foreach table,$(HARNESS_PERF_TABLES), \
  $(eval $(call harness_test,harness-perf-$(table)-$(build),$(build),--perf --frames $(HARNESS_PERF_FRAMES_$(build)) \
    --set perm=$(table) --seed 55))))

.PHONY: harness-perf-table
harness-perf-table:
	$(call run_tests,$(foreach build,$(HARNESS_RADIX4_BUILDS),$(addprefix harness-perf-,$(addsuffix -$(build),$(HARNESS_PERF_TABLES)))),)

# Macro path
# These builds define FTD_ASAP7_MACROS, as synthesis does, and tile every RAM
# from the macro models and flop tails. The lead-in of 3,000 symbols puts the
# codeword of a decoded frame across the end of the ring, over its flop tail,
# which --check ringwrap requires.
HARNESS_MACRO_MODELS := $(wildcard syn/models/*.v)
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS), \
  $(eval $(call harness_build,$(build),macros_$(build),-DFTD_ASAP7_MACROS $(HARNESS_MACRO_MODELS))))

HARNESS_MACRO_FILL := --n 8920 --rate 1/6 --marker-len 192 --iters 2 --ebn0 2 --ingress line --expect-clean \
  --prefix 3000 --check ringwrap
HARNESS_MACRO_LINE := --n 8920 --rate 1/3 --iters 8 --stop fixed --ingress line --allow-drops --prefix 3000 \
  --check ringwrap
HARNESS_MACRO_ARGS_fill_large := $(HARNESS_MACRO_FILL) --frames 6 --seed 401
HARNESS_MACRO_ARGS_fill_small := $(HARNESS_MACRO_FILL) --frames 3 --seed 402
HARNESS_MACRO_ARGS_line_large := $(HARNESS_MACRO_LINE) --frames 10 --seed 403
HARNESS_MACRO_ARGS_line_small := $(HARNESS_MACRO_LINE) --frames 6 --seed 404
$(foreach build,large small,$(foreach test,fill line, \
  $(eval HARNESS_MACRO_ARGS_$(test)_$(build)-r4 := $(HARNESS_MACRO_ARGS_$(test)_$(build)))))
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS), \
  $(eval HARNESS_MACRO_ARGS_r16_$(build) := $(HARNESS_CI_ARGS_r16)))
HARNESS_MACRO_ALL := fill line r16
HARNESS_MACRO_CI := fill

harness_macro_name = harness-macros-$(1)-$(2)
harness_macro_test = $(call $(call harness_kind,$(call harness_macro_name,$(1),$(2))),$(call harness_macro_name,$(1),$(2)),$(1),$(HARNESS_MACRO_ARGS_$(2)_$(1)),macros_$(1))
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS),$(foreach test,$(HARNESS_MACRO_ALL), \
  $(eval $(call harness_macro_test,$(build),$(test)))))
HARNESS_MACRO_TESTS := $(foreach build,$(HARNESS_BUILDS),$(foreach test,$(HARNESS_MACRO_CI), \
  $(call harness_macro_name,$(build),$(test))))
HARNESS_MACRO_ALL_TESTS := $(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS), \
  $(foreach test,$(HARNESS_MACRO_ALL),$(call harness_macro_name,$(build),$(test))))
HARNESS_MACROS ?= 1
ifeq ($(HARNESS_MACROS),1)
TOP_TESTS += $(HARNESS_MACRO_TESTS)
HARNESS_EARLY_BINS += $(foreach build,$(HARNESS_BUILDS),$(HARNESS_BIN_macros_$(build)))
endif

.PHONY: harness-macros
harness-macros:
	$(call run_tests,$(HARNESS_MACRO_ALL_TESTS),)

# Random sweep on fixed seeds, outside CI. Each seed draws one command line,
# which the log records with its result. SWEEP_SCALE lengthens every run,
# SWEEP_N fixes N and SWEEP_MAX_FRAMES caps the frames of a run. The radix-4
# configurations also draw odd N and V and the permutation table, and
# SWEEP_ERRORS=1 adds a table error to one run in five.
SWEEP_FIRST ?= 1
SWEEP_RUNS ?= 20
SWEEP_SCALE ?= 1
SWEEP_N ?= 0
SWEEP_MAX_FRAMES ?= 60
SWEEP_ERRORS ?= 0
RESETS_FIRST ?= 1
RESETS_RUNS ?= 10
define harness_sweep
.PHONY: harness-sweep-$(1) harness-resets-$(1)
harness-sweep-$(1): $$(HARNESS_BIN_$(1))
	$(PYTHON) $(HARNESS_DIR)/sweep.py --binary $$(HARNESS_BIN_$(1)) --build $(1) --first $(SWEEP_FIRST) \
	  --runs $(SWEEP_RUNS) --scale $(SWEEP_SCALE) --n $(SWEEP_N) --max-frames $(SWEEP_MAX_FRAMES) \
	  $(if $(filter 1,$(SWEEP_ERRORS)),--errors) --log $(BUILD)/sweep_$(1).log

harness-resets-$(1): $$(HARNESS_BIN_$(1))
	$(PYTHON) $(HARNESS_DIR)/sweep.py --binary $$(HARNESS_BIN_$(1)) --build $(1) --resets --first $(RESETS_FIRST) \
	  --runs $(RESETS_RUNS) --log $(BUILD)/resets_$(1).log
endef
$(foreach build,$(HARNESS_BUILDS) $(HARNESS_RADIX4_BUILDS),$(eval $(call harness_sweep,$(build))))

# An unbroken drop run of more than 65,535 frames under a held egress, split
# over two records, outside CI. The codeword keeps only the systematic symbol
# of each step, because the shortest frames at line rate drop the most frames
# per cycle.
HARNESS_DROPRUN_CODE := --n 256 --rate 1/2 --set "punct = 0x01" --marker-len 32 --iters 1 --ebn0 6 \
  --ingress line --egress stall --check droprun --seed 81
HARNESS_DROPRUN_ARGS := $(HARNESS_DROPRUN_CODE) --frames 65800
$(foreach build,$(HARNESS_BUILDS),$(eval $(call harness_test,harness-droprun-$(build),$(build),$(HARNESS_DROPRUN_ARGS))))

# The held run exactly on the record limit and one frame past it. The small
# build keeps two frames in its decision banks and 32 in the queue, so 65,569
# and 65,570 accepted frames put the run at 65,535 and 65,536 frames.
$(eval $(call harness_test,harness-droprun-limit-small,small,$(HARNESS_DROPRUN_CODE) --frames 65569 --drop-run 65535))
$(eval $(call harness_test,harness-droprun-past-small,small,$(HARNESS_DROPRUN_CODE) --frames 65570 --drop-run 65536))

.PHONY: harness-droprun-edge-small
harness-droprun-edge-small:
	$(call run_tests,harness-droprun-limit-small harness-droprun-past-small,)
