# Ingress testbench

BUILD ?= build

IN_BUILD := $(BUILD)/in
IN_RTL := $(wildcard rtl/in/*.v)
IN_SVA := rtl/sva/ftd_front_sva.sv
IN_MODEL := dv/model/ftd_code.cpp dv/model/ftd_channel.cpp dv/model/ftd_sync_model.cpp
IN_TB := dv/unit/in/tb_ftd_in.cpp
IN_PRELOAD := dv/unit/sync/index_preload.vlt dv/unit/in/idle_preload.vlt
IN_DEPS := $(IN_RTL) $(IN_SVA) $(IN_PRELOAD) $(IN_MODEL) $(IN_TB) dv/unit/sync/front_stream.h \
	$(wildcard rtl/include/*.vh) $(wildcard dv/model/*.h)
IN_VERILATOR_FLAGS := --cc --exe --build -j 4 --assert $(VERILATOR_LANGUAGE) \
	--output-split 5000 --output-split-cfuncs 5000 --top-module ftd_in -Irtl/include \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" -CFLAGS "-std=c++17 -I$(abspath dv/model) -I$(abspath dv/unit/sync)" -o Vftd_in

# The checker file also binds into the synchronizer, which this build leaves out
$(IN_BUILD)/lanes%/Vftd_in: $(IN_DEPS)
	@echo "in: building LANES=$*"
	@mkdir -p $(@D)
	verilator $(IN_VERILATOR_FLAGS) $(TEST_BUILD_FLAGS) -GLANES=$* -CFLAGS -DFTD_LANES=$* -Wno-MULTITOP \
		--Mdir $(@D) $(IN_PRELOAD) $(IN_RTL) $(IN_SVA) $(abspath $(IN_TB)) $(abspath $(IN_MODEL)) \
		>$(IN_BUILD)/lanes$*.log 2>&1 || (cat $(IN_BUILD)/lanes$*.log; exit 1)

# The small build's ingress is checked symbol by symbol in the synchronizer
# testbench, so this test runs the large build only
.PHONY: unit-in
unit-in: $(IN_BUILD)/lanes2/Vftd_in
	$(IN_BUILD)/lanes2/Vftd_in +verilator+rand+reset+2 --cases dv/tests/cases \
		$(call coverage_file,unit-in)

UNIT_TESTS += unit-in
