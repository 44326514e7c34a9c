# Radix-4 recursion unit test

BUILD ?= build

SISO_UNIT4_BUILD := $(BUILD)/siso_unit_radix4
SISO_UNIT4_MODEL := dv/model/ftd_engine_model.cpp dv/model/ftd_code.cpp dv/model/ftd_channel.cpp
SISO_UNIT4_TB := dv/unit/siso_unit_radix4/tb_siso_unit_radix4.cpp
SISO_UNIT4_DEPS := $(RADIX4_RTL) $(RADIX4_SVA) $(SISO_UNIT4_MODEL) $(SISO_UNIT4_TB) \
  $(wildcard rtl/include/*.vh) $(wildcard dv/model/*.h) dv/common/ftd_siso_bench.h \
  dv/unit/siso_unit_radix4/unit.mk
SISO_UNIT4_CONFIGS := fwd1-logmap1 fwd1-logmap0 fwd0-logmap1 fwd0-logmap0
SISO_UNIT4_BINARIES := \
  $(addprefix $(SISO_UNIT4_BUILD)/,$(addsuffix /Vunit_radix4,$(SISO_UNIT4_CONFIGS)))

# The unit is small and runs for a second, so a light optimization is enough
SISO_UNIT4_VERILATOR_FLAGS := --cc --exe --build --assert --prefix Vunit_radix4 \
  -o Vunit_radix4 $(VERILATOR_LANGUAGE) -Irtl/include -y rtl/siso -y rtl/common \
  $(LINT_WAIVERS) $(LINT_SVA_WAIVERS) \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -CFLAGS "-std=c++17 -I$(abspath dv/model)"
SISO_UNIT4_SIM_FLAGS := +verilator+rand+reset+2

# One model per parameter set, with the unit's checker bound in
$(SISO_UNIT4_BINARIES): $(SISO_UNIT4_BUILD)/fwd%/Vunit_radix4: $(SISO_UNIT4_DEPS)
	@forward=$(firstword $(subst -logmap, ,$*)); logmap=$(lastword $(subst -logmap, ,$*)); \
	echo "siso_unit_radix4: building FORWARD=$$forward LOGMAP=$$logmap"; \
	for file in $(RADIX4_RTL) $(RADIX4_SVA); do \
	  if [ ! -f $$file ]; then echo "ERROR: unit-siso-unit-radix4: $$file is missing"; exit 1; fi; \
	done; \
	mkdir -p $(@D); \
	$(VERILATOR) $(SISO_UNIT4_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) --top-module $(RADIX4_TOP) \
	  -GFORWARD=$$forward -GLOGMAP=$$logmap \
	  -CFLAGS "-DFTD_UNIT4_FORWARD=$$forward -DFTD_UNIT4_LOGMAP=$$logmap" --Mdir $(@D) \
	  $(RADIX4_RTL) $(RADIX4_SVA) $(abspath $(SISO_UNIT4_TB) $(SISO_UNIT4_MODEL)) \
	  >$(@D).log 2>&1 || { cat $(@D).log; exit 1; }

# Run every build and fail if any fails
.PHONY: unit-siso-unit-radix4
unit-siso-unit-radix4: $(SISO_UNIT4_BINARIES)
	@status=0; seed=61; \
	for config in $(SISO_UNIT4_CONFIGS); do \
	  seed=$$((seed + 1)); \
	  $(SISO_UNIT4_BUILD)/$$config/Vunit_radix4 --seed $$seed $(SISO_UNIT4_SIM_FLAGS) \
	    +verilator+seed+$$seed $(call coverage_file,unit-siso-unit-radix4.$$config) \
	    | tee $(SISO_UNIT4_BUILD)/$$config-run.log || status=1; \
	done; \
	exit $$status

UNIT_TESTS += unit-siso-unit-radix4
