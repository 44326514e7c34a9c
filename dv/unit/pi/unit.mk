# Permutation table unit test, both engine counts

PI_BUILD := $(BUILD)/pi
PI_RTL := rtl/pi/ftd_pi.v rtl/pi/ftd_pi_stream.v rtl/pi/ftd_pi_ecc_check.v rtl/pi/ftd_pi_ecc_fix.v \
  rtl/common/ftd_ram_sp.v
PI_SVA := rtl/sva/ftd_pi_sva.sv rtl/sva/ftd_pi_port_sva.sv rtl/sva/ftd_ram_sva.sv \
  rtl/sva/ftd_fifo_sva.sv rtl/sva/ftd_bind.sv
PI_TB := dv/unit/pi/tb_ftd_pi.sv
PI_SEEDS := 21 22

# Every module includes the shared localparam headers whole, so most of
# their names are unused in any one of them.
PI_WAIVERS := -Wno-UNUSEDPARAM

UNIT_TESTS += test-pi

.PHONY: test-pi

$(PI_BUILD)/e%/Vtb_ftd_pi: $(PI_RTL) $(PI_SVA) $(PI_TB) $(wildcard rtl/include/*.vh)
	@mkdir -p $(PI_BUILD)
	@echo "test-pi: build with $* engines"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(PI_WAIVERS) -GENGINES=$* -Mdir $(PI_BUILD)/e$* --top-module tb_ftd_pi \
	  $(PI_RTL) $(PI_SVA) $(PI_TB) > $(PI_BUILD)/build-e$*.log 2>&1 \
	  || { cat $(PI_BUILD)/build-e$*.log; exit 1; }

test-pi: $(PI_BUILD)/e4/Vtb_ftd_pi $(PI_BUILD)/e1/Vtb_ftd_pi
	@status=0; \
	for engines in 4 1; do \
	  for seed in $(PI_SEEDS); do \
	    echo "test-pi: $$engines engines, seed $$seed"; \
	    $(PI_BUILD)/e$$engines/Vtb_ftd_pi $(SIM_FLAGS) +verilator+seed+$$seed \
	      $(call coverage_file,test-pi.e$$engines-s$$seed) \
	      > $(PI_BUILD)/run-e$$engines-s$$seed.log 2>&1 || status=1; \
	    cat $(PI_BUILD)/run-e$$engines-s$$seed.log | grep -v "^- "; \
	    grep -q "^PASS" $(PI_BUILD)/run-e$$engines-s$$seed.log || status=1; \
	  done; \
	done; \
	exit $$status
