# Ring and scheduler

RING_BUILD := $(BUILD)/unit/ring
RING_RTL := rtl/common/ftd_fifo.v rtl/common/ftd_ram_1r1w.v rtl/ring/ftd_ring.v rtl/ring/ftd_ring_copy.v \
  rtl/ctl/ftd_ctl_sched.v
RING_SVA := rtl/sva/ftd_fifo_sva.sv rtl/sva/ftd_ram_sva.sv rtl/sva/ftd_plumb_sva.sv rtl/sva/ftd_bind.sv
RING_TB := dv/unit/ring/tb_ftd_ring.sv

# Each unit uses only part of the shared constants in the include files
RING_WAIVERS := -Wno-UNUSEDPARAM dv/unit/ring/index_preload.vlt

UNIT_TESTS += test-ring-large test-ring-small test-ring-large-r4 test-ring-small-r4

.PHONY: test-ring-large test-ring-small test-ring-large-r4 test-ring-small-r4

# Large build: four engines, two symbols per beat
test-ring-large:
	@mkdir -p $(RING_BUILD)
	@echo "test-ring-large: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(RING_WAIVERS) -GENGINES=4 -GLANES=2 -Mdir $(RING_BUILD)/large \
	  --top-module tb_ftd_ring $(RING_RTL) $(RING_SVA) $(RING_TB) > $(RING_BUILD)/large-build.log 2>&1 \
	  || { cat $(RING_BUILD)/large-build.log; exit 1; }
	@echo "test-ring-large: run"
	$(RING_BUILD)/large/Vtb_ftd_ring $(SIM_FLAGS) +verilator+seed+21 +seed=21 \
	  $(call coverage_file,test-ring-large) | tee $(RING_BUILD)/large.log

# Small build: one engine, one symbol per beat
test-ring-small:
	@mkdir -p $(RING_BUILD)
	@echo "test-ring-small: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(RING_WAIVERS) -GENGINES=1 -GLANES=1 -Mdir $(RING_BUILD)/small \
	  --top-module tb_ftd_ring $(RING_RTL) $(RING_SVA) $(RING_TB) > $(RING_BUILD)/small-build.log 2>&1 \
	  || { cat $(RING_BUILD)/small-build.log; exit 1; }
	@echo "test-ring-small: run"
	$(RING_BUILD)/small/Vtb_ftd_ring $(SIM_FLAGS) +verilator+seed+22 +seed=22 \
	  $(call coverage_file,test-ring-small) | tee $(RING_BUILD)/small.log

# Large-r4: sixteen symbols per ring word, two per beat
test-ring-large-r4:
	@mkdir -p $(RING_BUILD)
	@echo "test-ring-large-r4: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(RING_WAIVERS) -GENGINES=4 -GLANES=2 -GRADIX=4 \
	  -Mdir $(RING_BUILD)/large-r4 --top-module tb_ftd_ring $(RING_RTL) $(RING_SVA) $(RING_TB) \
	  > $(RING_BUILD)/large-r4-build.log 2>&1 || { cat $(RING_BUILD)/large-r4-build.log; exit 1; }
	@echo "test-ring-large-r4: run"
	$(RING_BUILD)/large-r4/Vtb_ftd_ring $(SIM_FLAGS) +verilator+seed+23 +seed=23 \
	  $(call coverage_file,test-ring-large-r4) | tee $(RING_BUILD)/large-r4.log

# Small-r4: sixteen symbols per ring word, one per beat
test-ring-small-r4:
	@mkdir -p $(RING_BUILD)
	@echo "test-ring-small-r4: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(RING_WAIVERS) -GENGINES=1 -GLANES=1 -GRADIX=4 \
	  -Mdir $(RING_BUILD)/small-r4 --top-module tb_ftd_ring $(RING_RTL) $(RING_SVA) $(RING_TB) \
	  > $(RING_BUILD)/small-r4-build.log 2>&1 || { cat $(RING_BUILD)/small-r4-build.log; exit 1; }
	@echo "test-ring-small-r4: run"
	$(RING_BUILD)/small-r4/Vtb_ftd_ring $(SIM_FLAGS) +verilator+seed+24 +seed=24 \
	  $(call coverage_file,test-ring-small-r4) | tee $(RING_BUILD)/small-r4.log
