# Permutation table unit tests, both engine counts and both radices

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

XBANK_RTL := rtl/pi/ftd_pi_xbank.v rtl/pi/ftd_pi_xqueue.v rtl/common/ftd_ram_1r1w.v
XBANK_SVA := rtl/sva/ftd_pi_xbank_sva.sv rtl/sva/ftd_pi_xqueue_sva.sv rtl/sva/ftd_ram_sva.sv \
  rtl/sva/ftd_fifo_sva.sv rtl/sva/ftd_bind.sv
XBANK_TB := dv/unit/pi/tb_ftd_pi_xbank.sv dv/unit/pi/tb_ftd_pi_xbank.cpp
XBANK_MODEL := dv/model/ftd_code.cpp
XBANK_SEEDS := 31 32

UNIT_TESTS += test-pi test-pi-r4 test-pi-xbank

.PHONY: test-pi test-pi-r4 test-pi-xbank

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

# Two entries per transfer and four-word prefetch FIFOs
$(PI_BUILD)/r4e%/Vtb_ftd_pi: $(PI_RTL) $(PI_SVA) $(PI_TB) $(wildcard rtl/include/*.vh)
	@mkdir -p $(PI_BUILD)
	@echo "test-pi-r4: build with $* engines"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(PI_WAIVERS) -GENGINES=$* -GRADIX=4 -Mdir $(PI_BUILD)/r4e$* \
	  --top-module tb_ftd_pi $(PI_RTL) $(PI_SVA) $(PI_TB) > $(PI_BUILD)/build-r4e$*.log 2>&1 \
	  || { cat $(PI_BUILD)/build-r4e$*.log; exit 1; }

test-pi-r4: $(PI_BUILD)/r4e4/Vtb_ftd_pi $(PI_BUILD)/r4e1/Vtb_ftd_pi
	@status=0; \
	for engines in 4 1; do \
	  for seed in $(PI_SEEDS); do \
	    echo "test-pi-r4: $$engines engines, seed $$seed"; \
	    $(PI_BUILD)/r4e$$engines/Vtb_ftd_pi $(SIM_FLAGS) +verilator+seed+$$seed \
	      $(call coverage_file,test-pi-r4.e$$engines-s$$seed) \
	      > $(PI_BUILD)/run-r4e$$engines-s$$seed.log 2>&1 || status=1; \
	    cat $(PI_BUILD)/run-r4e$$engines-s$$seed.log | grep -v "^- "; \
	    grep -q "^PASS" $(PI_BUILD)/run-r4e$$engines-s$$seed.log || status=1; \
	  done; \
	done; \
	exit $$status

# Extrinsic access unit with bench models of its neighbours
$(PI_BUILD)/xbank/Vtb_ftd_pi_xbank: $(XBANK_RTL) $(XBANK_SVA) $(XBANK_TB) $(XBANK_MODEL) \
  $(wildcard rtl/include/*.vh) $(wildcard dv/model/*.h)
	@mkdir -p $(PI_BUILD)
	@echo "test-pi-xbank: build"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) $(TEST_BUILD_FLAGS) $(PI_WAIVERS) -CFLAGS "-std=c++17 -I$(abspath dv/model)" \
	  -Mdir $(PI_BUILD)/xbank --top-module tb_ftd_pi_xbank $(XBANK_RTL) $(XBANK_SVA) $(XBANK_TB) \
	  $(abspath $(XBANK_MODEL)) > $(PI_BUILD)/build-xbank.log 2>&1 || { cat $(PI_BUILD)/build-xbank.log; exit 1; }

test-pi-xbank: $(PI_BUILD)/xbank/Vtb_ftd_pi_xbank
	@status=0; \
	for seed in $(XBANK_SEEDS); do \
	  echo "test-pi-xbank: seed $$seed"; \
	  $(PI_BUILD)/xbank/Vtb_ftd_pi_xbank $(SIM_FLAGS) +verilator+seed+$$seed \
	    $(call coverage_file,test-pi-xbank.s$$seed) > $(PI_BUILD)/run-xbank-s$$seed.log 2>&1 || status=1; \
	  cat $(PI_BUILD)/run-xbank-s$$seed.log | grep -v "^- "; \
	  grep -q "^PASS" $(PI_BUILD)/run-xbank-s$$seed.log || status=1; \
	done; \
	exit $$status
