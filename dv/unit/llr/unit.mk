# Output stage unit test

BUILD ?= build

LLR_BUILD := $(BUILD)/llr
LLR_RTL := $(wildcard rtl/llr/*.v) rtl/common/ftd_ram_1r1w.v
LLR_SVA := rtl/sva/ftd_ram_sva.sv rtl/sva/ftd_llr_sva.sv
LLR_MODEL := dv/model/ftd_engine_model.cpp dv/model/ftd_code.cpp dv/model/ftd_channel.cpp
LLR_TB := dv/unit/llr/tb_ftd_llr.cpp
LLR_DEPS := $(LLR_RTL) $(LLR_SVA) $(LLR_MODEL) $(LLR_TB) $(wildcard rtl/include/*.vh) \
	$(wildcard dv/model/*.h)
LLR_VERILATOR_FLAGS := --cc --exe --build --assert --top-module ftd_llr \
	-Irtl/include --x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" -CFLAGS "-std=c++17 -I$(abspath dv/model)" -o Vftd_llr

# The two builds differ only in LOGMAP
$(LLR_BUILD)/logmap/Vftd_llr: $(LLR_DEPS)
	@echo "llr: building logmap"
	@mkdir -p $(LLR_BUILD)
	@verilator $(LLR_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) -GLOGMAP=1 -CFLAGS "-DFTD_LOGMAP=1 -DFTD_RADIX=2" \
		--Mdir $(LLR_BUILD)/logmap $(LLR_RTL) $(LLR_SVA) $(LLR_TB) $(abspath $(LLR_MODEL)) >$(LLR_BUILD)/logmap.log 2>&1 \
		|| (cat $(LLR_BUILD)/logmap.log; exit 1)

$(LLR_BUILD)/maxlog/Vftd_llr: $(LLR_DEPS)
	@echo "llr: building maxlog"
	@mkdir -p $(LLR_BUILD)
	@verilator $(LLR_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) -GLOGMAP=0 -CFLAGS "-DFTD_LOGMAP=0 -DFTD_RADIX=2" \
		--Mdir $(LLR_BUILD)/maxlog $(LLR_RTL) $(LLR_SVA) $(LLR_TB) $(abspath $(LLR_MODEL)) >$(LLR_BUILD)/maxlog.log 2>&1 \
		|| (cat $(LLR_BUILD)/maxlog.log; exit 1)

# Radix-4 builds of both arithmetics
$(LLR_BUILD)/r4-logmap/Vftd_llr $(LLR_BUILD)/r4-maxlog/Vftd_llr: $(LLR_BUILD)/r4-%/Vftd_llr: $(LLR_DEPS)
	@echo "llr: building radix-4 $*"
	@mkdir -p $(LLR_BUILD)
	@logmap=$(if $(filter logmap,$*),1,0); \
	verilator $(LLR_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) -GRADIX=4 -GLOGMAP=$$logmap \
		-CFLAGS "-DFTD_LOGMAP=$$logmap -DFTD_RADIX=4" \
		--Mdir $(LLR_BUILD)/r4-$* $(LLR_RTL) $(LLR_SVA) $(LLR_TB) $(abspath $(LLR_MODEL)) >$(LLR_BUILD)/r4-$*.log 2>&1 \
		|| (cat $(LLR_BUILD)/r4-$*.log; exit 1)

# Run both builds, then fail if either did
.PHONY: unit-llr unit-llr-r4
unit-llr: $(LLR_BUILD)/logmap/Vftd_llr $(LLR_BUILD)/maxlog/Vftd_llr
	@status=0; \
	$(LLR_BUILD)/logmap/Vftd_llr --profiles dv/tests/cases $(call coverage_file,unit-llr.logmap) || status=1; \
	$(LLR_BUILD)/maxlog/Vftd_llr --profiles dv/tests/cases $(call coverage_file,unit-llr.maxlog) || status=1; \
	exit $$status

unit-llr-r4: $(LLR_BUILD)/r4-logmap/Vftd_llr $(LLR_BUILD)/r4-maxlog/Vftd_llr
	@status=0; \
	$(LLR_BUILD)/r4-logmap/Vftd_llr --profiles dv/tests/cases $(call coverage_file,unit-llr-r4.logmap) || status=1; \
	$(LLR_BUILD)/r4-maxlog/Vftd_llr --profiles dv/tests/cases $(call coverage_file,unit-llr-r4.maxlog) || status=1; \
	exit $$status

UNIT_TESTS += unit-llr unit-llr-r4
