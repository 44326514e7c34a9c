# Recursion core unit test

BUILD ?= build

SISO_BUILD := $(BUILD)/siso
SISO_RTL := $(sort $(wildcard rtl/siso/*.v)) rtl/common/ftd_ram_1r1w.v rtl/common/ftd_fifo.v
SISO_SVA := rtl/sva/ftd_siso_sva.sv rtl/sva/ftd_siso_radix4_sva.sv rtl/sva/ftd_siso_inbuf_sva.sv \
  rtl/sva/ftd_fifo_sva.sv rtl/sva/ftd_ram_sva.sv rtl/sva/ftd_bind.sv
SISO_MODEL := dv/model/ftd_engine_model.cpp dv/model/ftd_code.cpp dv/model/ftd_channel.cpp
SISO_TB := dv/unit/siso/tb_ftd_siso.cpp
SISO_DEPS := $(SISO_RTL) $(SISO_SVA) $(SISO_MODEL) $(SISO_TB) $(wildcard rtl/include/*.vh) \
  $(wildcard dv/model/*.h) dv/common/ftd_siso_bench.h dv/unit/siso/unit.mk
SISO_VERILATOR_FLAGS := --cc --exe --build -j 4 --assert --top-module ftd_siso \
  --default-language 1364-2005 +1800-2017ext+sv -Irtl/include \
  --x-assign unique --x-initial unique -Wno-fatal \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" -CFLAGS "-std=c++17 -I$(abspath dv/model)" -o Vftd_siso
SISO_SIM_FLAGS := +verilator+rand+reset+2

# One model per build, since LOGMAP is a parameter
$(SISO_BUILD)/logmap1/Vftd_siso $(SISO_BUILD)/logmap0/Vftd_siso: $(SISO_BUILD)/logmap%/Vftd_siso: $(SISO_DEPS)
	@echo "siso: building LOGMAP=$*"
	@mkdir -p $(SISO_BUILD)
	@$(VERILATOR) $(SISO_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) -GLOGMAP=$* -CFLAGS -DFTD_SISO_LOGMAP=$* \
	  -CFLAGS -DFTD_SISO_RADIX=2 \
	  --Mdir $(SISO_BUILD)/logmap$* $(SISO_RTL) $(SISO_SVA) $(abspath $(SISO_TB) $(SISO_MODEL)) \
	  >$(SISO_BUILD)/build-logmap$*.log 2>&1 || { cat $(SISO_BUILD)/build-logmap$*.log; exit 1; }

# The same bench on the radix-4 core
$(SISO_BUILD)/r4-logmap1/Vftd_siso $(SISO_BUILD)/r4-logmap0/Vftd_siso: $(SISO_BUILD)/r4-logmap%/Vftd_siso: $(SISO_DEPS)
	@echo "siso: building RADIX=4 LOGMAP=$*"
	@mkdir -p $(SISO_BUILD)
	@$(VERILATOR) $(SISO_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) -GLOGMAP=$* -GRADIX=4 \
	  -CFLAGS -DFTD_SISO_LOGMAP=$* -CFLAGS -DFTD_SISO_RADIX=4 \
	  --Mdir $(SISO_BUILD)/r4-logmap$* $(SISO_RTL) $(SISO_SVA) $(abspath $(SISO_TB) $(SISO_MODEL)) \
	  >$(SISO_BUILD)/build-r4-logmap$*.log 2>&1 || { cat $(SISO_BUILD)/build-r4-logmap$*.log; exit 1; }

# Run both builds and fail if either fails
.PHONY: unit-siso unit-siso-long
unit-siso: $(SISO_BUILD)/logmap1/Vftd_siso $(SISO_BUILD)/logmap0/Vftd_siso
	@status=0; \
	$(SISO_BUILD)/logmap1/Vftd_siso --suite ci --profiles dv/tests/cases $(SISO_SIM_FLAGS) +verilator+seed+21 \
	  $(call coverage_file,unit-siso.logmap1) \
	  | tee $(SISO_BUILD)/ci-logmap1.log || status=1; \
	$(SISO_BUILD)/logmap0/Vftd_siso --suite ci --profiles dv/tests/cases $(SISO_SIM_FLAGS) +verilator+seed+22 \
	  $(call coverage_file,unit-siso.logmap0) \
	  | tee $(SISO_BUILD)/ci-logmap0.log || status=1; \
	exit $$status

# Radix-4 core in both arithmetics
.PHONY: unit-siso-r4 unit-siso-r4-long
unit-siso-r4: $(SISO_BUILD)/r4-logmap1/Vftd_siso $(SISO_BUILD)/r4-logmap0/Vftd_siso
	@status=0; \
	$(SISO_BUILD)/r4-logmap1/Vftd_siso --suite ci --profiles dv/tests/cases $(SISO_SIM_FLAGS) +verilator+seed+25 \
	  $(call coverage_file,unit-siso-r4.logmap1) \
	  | tee $(SISO_BUILD)/ci-r4-logmap1.log || status=1; \
	$(SISO_BUILD)/r4-logmap0/Vftd_siso --suite ci --profiles dv/tests/cases $(SISO_SIM_FLAGS) +verilator+seed+26 \
	  $(call coverage_file,unit-siso-r4.logmap0) \
	  | tee $(SISO_BUILD)/ci-r4-logmap0.log || status=1; \
	exit $$status

unit-siso-r4-long: $(SISO_BUILD)/r4-logmap1/Vftd_siso $(SISO_BUILD)/r4-logmap0/Vftd_siso
	@status=0; \
	$(SISO_BUILD)/r4-logmap1/Vftd_siso --suite long --profiles dv/tests/cases $(SISO_SIM_FLAGS) +verilator+seed+27 \
	  $(call coverage_file,unit-siso-r4-long.logmap1) \
	  | tee $(SISO_BUILD)/long-r4-logmap1.log || status=1; \
	$(SISO_BUILD)/r4-logmap0/Vftd_siso --suite long --profiles dv/tests/cases $(SISO_SIM_FLAGS) +verilator+seed+28 \
	  $(call coverage_file,unit-siso-r4-long.logmap0) \
	  | tee $(SISO_BUILD)/long-r4-logmap0.log || status=1; \
	exit $$status

# Longer sweep, outside CI
unit-siso-long: $(SISO_BUILD)/logmap1/Vftd_siso $(SISO_BUILD)/logmap0/Vftd_siso
	@status=0; \
	$(SISO_BUILD)/logmap1/Vftd_siso --suite long --profiles dv/tests/cases $(SISO_SIM_FLAGS) +verilator+seed+23 \
	  $(call coverage_file,unit-siso-long.logmap1) \
	  | tee $(SISO_BUILD)/long-logmap1.log || status=1; \
	$(SISO_BUILD)/logmap0/Vftd_siso --suite long --profiles dv/tests/cases $(SISO_SIM_FLAGS) +verilator+seed+24 \
	  $(call coverage_file,unit-siso-long.logmap0) \
	  | tee $(SISO_BUILD)/long-logmap0.log || status=1; \
	exit $$status

UNIT_TESTS += unit-siso unit-siso-r4
