# Register file unit test, large and small build parameters

CSR_BUILD := $(BUILD)/csr
CSR_RTL := rtl/csr/ftd_csr.v rtl/csr/ftd_csr_profile.v rtl/csr/ftd_csr_apply.v rtl/csr/ftd_csr_code.v rtl/csr/ftd_csr_labels.v \
  rtl/csr/ftd_csr_read.v rtl/csr/ftd_csr_slots.v rtl/csr/ftd_csr_stats.v rtl/csr/ftd_csr_table.v rtl/csr/ftd_csr_write.v
CSR_SVA := rtl/sva/ftd_csr_sva.sv rtl/sva/ftd_csr_slots_sva.sv
CSR_TB := dv/unit/csr/tb_ftd_csr.sv

# Each module includes the shared localparam headers whole and uses part of them
CSR_WAIVERS := -Wno-UNUSEDPARAM

UNIT_TESTS += test-csr-large test-csr-small

.PHONY: test-csr-large test-csr-small

$(CSR_BUILD)/%/Vtb_ftd_csr: $(CSR_RTL) $(CSR_SVA) $(CSR_TB) $(wildcard rtl/include/*.vh)
	@mkdir -p $(CSR_BUILD)
	@echo "test-csr-$*: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(CSR_WAIVERS) $(CSR_PARAMS_$*) -Mdir $(CSR_BUILD)/$* \
	  --top-module tb_ftd_csr $(CSR_RTL) $(CSR_SVA) $(CSR_TB) > $(CSR_BUILD)/build-$*.log 2>&1 \
	  || { cat $(CSR_BUILD)/build-$*.log; exit 1; }

CSR_PARAMS_large := -GENGINES=4 -GLANES=2 -GLOGMAP=1
CSR_PARAMS_small := -GENGINES=1 -GLANES=1 -GLOGMAP=0
CSR_SEED_large := 41
CSR_SEED_small := 42

test-csr-large test-csr-small: test-csr-%: $(CSR_BUILD)/%/Vtb_ftd_csr
	@echo "test-csr-$*: run, seed $(CSR_SEED_$*)"
	$(CSR_BUILD)/$*/Vtb_ftd_csr $(SIM_FLAGS) +verilator+seed+$(CSR_SEED_$*) \
	  $(call coverage_file,test-csr-$*) 2>&1 | tee $(CSR_BUILD)/run-$*.log
	@grep -qx "PASS" $(CSR_BUILD)/run-$*.log || { echo "test-csr-$*: FAIL"; exit 1; }
