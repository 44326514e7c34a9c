# Output stage

OUT_BUILD := $(BUILD)/unit/out
OUT_RTL := rtl/common/ftd_fifo.v rtl/out/ftd_out.v rtl/out/ftd_out_drops.v
OUT_SVA := rtl/sva/ftd_fifo_sva.sv rtl/sva/ftd_ram_sva.sv rtl/sva/ftd_plumb_sva.sv rtl/sva/ftd_bind.sv
OUT_TB := dv/unit/out/tb_ftd_out.sv

# Each unit uses only part of the shared constants in the include files
OUT_WAIVERS := -Wno-UNUSEDPARAM

UNIT_TESTS += test-out-large test-out-small

.PHONY: test-out-large test-out-small

# Large build: four engines
test-out-large:
	@mkdir -p $(OUT_BUILD)
	@echo "test-out-large: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(OUT_WAIVERS) -GENGINES=4 -Mdir $(OUT_BUILD)/large \
	  --top-module tb_ftd_out $(OUT_RTL) $(OUT_SVA) $(OUT_TB) > $(OUT_BUILD)/large-build.log 2>&1 \
	  || { cat $(OUT_BUILD)/large-build.log; exit 1; }
	@echo "test-out-large: run"
	$(OUT_BUILD)/large/Vtb_ftd_out $(SIM_FLAGS) +verilator+seed+31 +seed=31 \
	  $(call coverage_file,test-out-large) | tee $(OUT_BUILD)/large.log

# Small build: one engine
test-out-small:
	@mkdir -p $(OUT_BUILD)
	@echo "test-out-small: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(OUT_WAIVERS) -GENGINES=1 -Mdir $(OUT_BUILD)/small \
	  --top-module tb_ftd_out $(OUT_RTL) $(OUT_SVA) $(OUT_TB) > $(OUT_BUILD)/small-build.log 2>&1 \
	  || { cat $(OUT_BUILD)/small-build.log; exit 1; }
	@echo "test-out-small: run"
	$(OUT_BUILD)/small/Vtb_ftd_out $(SIM_FLAGS) +verilator+seed+32 +seed=32 \
	  $(call coverage_file,test-out-small) | tee $(OUT_BUILD)/small.log
