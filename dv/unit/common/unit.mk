# Common blocks: FIFO, RAM wrappers and reset synchronizer

COMMON_BUILD := $(BUILD)/unit/common
COMMON_SVA := rtl/sva/ftd_fifo_sva.sv rtl/sva/ftd_ram_sva.sv rtl/sva/ftd_bind.sv
COMMON_RAM_RTL := rtl/common/ftd_ram_sp.v rtl/common/ftd_ram_1r1w.v
COMMON_RAM_TB := dv/unit/common/tb_ram_watch_pkg.sv dv/unit/common/tb_ram_watch.sv \
  dv/unit/common/tb_ram_sp_lane.sv dv/unit/common/tb_ram_1r1w_lane.sv dv/unit/common/tb_ftd_ram.sv

UNIT_TESTS += test-common-fifo test-common-ram test-common-ram-macros test-common-rst-sync

.PHONY: test-common-fifo test-common-ram test-common-ram-macros test-common-rst-sync

test-common-fifo:
	@mkdir -p $(COMMON_BUILD)
	@echo "test-common-fifo: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) -Mdir $(COMMON_BUILD)/fifo --top-module tb_ftd_fifo \
	  rtl/common/ftd_fifo.v $(COMMON_SVA) dv/unit/common/tb_fifo_lane.sv \
	  dv/unit/common/tb_ftd_fifo.sv > $(COMMON_BUILD)/fifo-build.log 2>&1 \
	  || { cat $(COMMON_BUILD)/fifo-build.log; exit 1; }
	@echo "test-common-fifo: run"
	$(COMMON_BUILD)/fifo/Vtb_ftd_fifo $(SIM_FLAGS) +verilator+seed+11 \
	  $(call coverage_file,test-common-fifo) \
	  | tee $(COMMON_BUILD)/fifo.log

test-common-ram:
	@mkdir -p $(COMMON_BUILD)
	@echo "test-common-ram: build on behavioral arrays"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) -Mdir $(COMMON_BUILD)/ram --top-module tb_ftd_ram \
	  $(COMMON_RAM_RTL) $(COMMON_SVA) $(COMMON_RAM_TB) > $(COMMON_BUILD)/ram-build.log 2>&1 \
	  || { cat $(COMMON_BUILD)/ram-build.log; exit 1; }
	@echo "test-common-ram: run"
	$(COMMON_BUILD)/ram/Vtb_ftd_ram $(SIM_FLAGS) +verilator+seed+12 \
	  $(call coverage_file,test-common-ram) | tee $(COMMON_BUILD)/ram.log

# The macro models leave their outputs undefined outside a read, so this run
# also checks that the wrappers hold rdata themselves.
test-common-ram-macros:
	@mkdir -p $(COMMON_BUILD)
	@echo "test-common-ram-macros: build on ASAP7 macro models"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) -DFTD_ASAP7_MACROS -Mdir $(COMMON_BUILD)/ram_macros \
	  --top-module tb_ftd_ram $(COMMON_RAM_RTL) $(wildcard syn/models/*.v) $(COMMON_SVA) \
	  $(COMMON_RAM_TB) > $(COMMON_BUILD)/ram-macros-build.log 2>&1 \
	  || { cat $(COMMON_BUILD)/ram-macros-build.log; exit 1; }
	@echo "test-common-ram-macros: run"
	$(COMMON_BUILD)/ram_macros/Vtb_ftd_ram $(SIM_FLAGS) +verilator+seed+13 \
	  $(call coverage_file,test-common-ram-macros) \
	  | tee $(COMMON_BUILD)/ram_macros.log

test-common-rst-sync:
	@mkdir -p $(COMMON_BUILD)
	@echo "test-common-rst-sync: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) --no-sched-zero-delay -Mdir $(COMMON_BUILD)/rst_sync \
	  --top-module tb_ftd_rst_sync \
	  rtl/common/ftd_rst_sync.v dv/unit/common/tb_ftd_rst_sync.sv \
	  > $(COMMON_BUILD)/rst-sync-build.log 2>&1 || { cat $(COMMON_BUILD)/rst-sync-build.log; exit 1; }
	@echo "test-common-rst-sync: run"
	$(COMMON_BUILD)/rst_sync/Vtb_ftd_rst_sync $(SIM_FLAGS) +verilator+seed+14 \
	  $(call coverage_file,test-common-rst-sync) \
	  | tee $(COMMON_BUILD)/rst_sync.log
