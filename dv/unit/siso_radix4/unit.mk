# Radix-4 ACS unit test

BUILD ?= build

SISO_R4_BUILD := $(BUILD)/siso_radix4
SISO_R4_TOP_FILE := rtl/siso/ftd_siso_acs_radix4.v
SISO_R4_PAIR_FILES := rtl/siso/ftd_siso_acs.v dv/unit/siso_radix4/tb_acs_radix2_pair.sv
SISO_R4_MODEL := dv/model/ftd_engine_model.cpp dv/model/ftd_code.cpp dv/model/ftd_channel.cpp
SISO_R4_TB := dv/unit/siso_radix4/tb_acs_radix4.cpp
SISO_R4_DEPS := $(SISO_R4_MODEL) $(SISO_R4_TB) $(wildcard rtl/include/*.vh) \
  $(wildcard dv/model/*.h) dv/common/ftd_siso_bench.h dv/unit/siso_radix4/unit.mk
SISO_R4_CONFIGS := fwd1-logmap1 fwd1-logmap0 fwd0-logmap1 fwd0-logmap0

# The module is combinational and small, so a light optimization is enough
SISO_R4_VERILATOR_FLAGS := --cc --exe --build --prefix Vacs_radix4 -o Vacs_radix4 \
  $(VERILATOR_LANGUAGE) -Irtl/include -y rtl/siso -y rtl/common $(LINT_WAIVERS) \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -CFLAGS "-std=c++17 -I$(abspath dv/model)"

# One model per parameter set of the module
$(addprefix $(SISO_R4_BUILD)/,$(addsuffix /Vacs_radix4,$(SISO_R4_CONFIGS))): \
  $(SISO_R4_BUILD)/fwd%/Vacs_radix4: $(SISO_R4_DEPS) $(wildcard rtl/siso/*.v rtl/common/*.v)
	@forward=$(firstword $(subst -logmap, ,$*)); logmap=$(lastword $(subst -logmap, ,$*)); \
	echo "siso_radix4: building FORWARD=$$forward LOGMAP=$$logmap"; \
	if [ ! -f $(SISO_R4_TOP_FILE) ]; then \
	  echo "ERROR: unit-siso-radix4: $(SISO_R4_TOP_FILE) is missing"; exit 1; fi; \
	mkdir -p $(@D); \
	$(VERILATOR) $(SISO_R4_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) --top-module ftd_siso_acs_radix4 \
	  -GFORWARD=$$forward -GLOGMAP=$$logmap \
	  -CFLAGS "-DFTD_ACS4_FORWARD=$$forward -DFTD_ACS4_LOGMAP=$$logmap" --Mdir $(@D) \
	  $(SISO_R4_TOP_FILE) $(abspath $(SISO_R4_TB) $(SISO_R4_MODEL)) \
	  >$(@D).log 2>&1 || { cat $(@D).log; exit 1; }

# Two radix-2 ACS per state in all four parameter sets, which checks the
# testbench itself
$(SISO_R4_BUILD)/pair/Vacs_radix4: $(SISO_R4_DEPS) $(SISO_R4_PAIR_FILES)
	@echo "siso_radix4: building the radix-2 pair"
	@mkdir -p $(@D)
	@$(VERILATOR) $(SISO_R4_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) --top-module tb_acs_radix2_pair \
	  -CFLAGS -DFTD_ACS4_PAIR --Mdir $(@D) \
	  $(SISO_R4_PAIR_FILES) $(abspath $(SISO_R4_TB) $(SISO_R4_MODEL)) \
	  >$(@D).log 2>&1 || { cat $(@D).log; exit 1; }

# Run every build and fail if any fails
.PHONY: unit-siso-radix4 unit-siso-radix4-pair
unit-siso-radix4: $(addprefix $(SISO_R4_BUILD)/,$(addsuffix /Vacs_radix4,pair $(SISO_R4_CONFIGS)))
	@status=0; \
	for config in pair $(SISO_R4_CONFIGS); do \
	  $(SISO_R4_BUILD)/$$config/Vacs_radix4 $(call coverage_file,unit-siso-radix4.$$config) \
	    | tee $(SISO_R4_BUILD)/$$config-run.log || status=1; \
	done; \
	exit $$status

unit-siso-radix4-pair: $(SISO_R4_BUILD)/pair/Vacs_radix4
	$(SISO_R4_BUILD)/pair/Vacs_radix4 $(call coverage_file,unit-siso-radix4.pair) \
	  | tee $(SISO_R4_BUILD)/pair-run.log

UNIT_TESTS += unit-siso-radix4
