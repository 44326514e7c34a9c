# Gate-level tests of the synthesized small build

GATES_DIR := $(BUILD)/gates
GATES_NETLIST ?= $(BUILD)/synth/small/netlist.v
GATES_CELLS := $(GATES_DIR)/asap7_cells.v
GATES_MODELS := $(wildcard syn/models/*.v)
GATES_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATES_LIBS = $(addprefix $(GATES_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib)
GATES_HARNESS_ARGS := --n 256 --rate 1/3 --frames 3 --ebn0 2 --expect-clean --seed 13

.PHONY: gates gates-reset gates-harness

gates: gates-reset gates-harness

# Write the cell models from the functions in the platform Liberty files
$(GATES_CELLS):
	@if [ -z "$$FLOW_HOME" ]; then echo "ERROR: FLOW_HOME must point at the OpenROAD flow"; exit 1; fi
	@mkdir -p $(GATES_DIR)
	@echo "gates: cell models from the ASAP7 Liberty files"
	$(YOSYS) -q -l $(GATES_DIR)/cells.log \
	  -p "read_liberty -ignore_miss_func $(GATES_LIBS); write_verilog -noattr $@"

$(GATES_NETLIST):
	@echo "ERROR: $@ is missing, run make synth-small first"; exit 1

# Leave reset from X with every control output known
gates-reset: $(GATES_CELLS) $(GATES_NETLIST)
	@echo "gates reset: Icarus on $(GATES_NETLIST)"
	$(IVERILOG) -g2005 -Irtl/include -o $(GATES_DIR)/reset.vvp -s tb_ftd_gates_reset \
	  dv/gates/tb_ftd_gates_reset.v $(GATES_NETLIST) $(GATES_CELLS) $(GATES_MODELS) \
	  > $(GATES_DIR)/reset_build.log 2>&1 || { tail -20 $(GATES_DIR)/reset_build.log; exit 1; }
	$(VVP) -n $(GATES_DIR)/reset.vvp | tee $(GATES_DIR)/reset.log
	@grep -q "^gates reset: PASS" $(GATES_DIR)/reset.log

# Run one harness test on the netlist
GATES_HARNESS_BIN := $(GATES_DIR)/harness/ftd_harness

$(GATES_HARNESS_BIN): $(GATES_CELLS) $(GATES_NETLIST) $(HARNESS_SOURCES)
	@mkdir -p $(GATES_DIR)/harness
	@echo "gates harness: verilating the small netlist"
	$(VERILATOR) --cc --exe --build -j $(HARNESS_JOBS) -O3 \
	  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  $(GATES_NETLIST) $(GATES_CELLS) $(GATES_MODELS) --top-module ftd_small --prefix Vftd_dut \
	  -Mdir $(GATES_DIR)/harness -o ftd_harness \
	  -CFLAGS "$(HARNESS_CFLAGS) -I$(CURDIR)/dv/common -DFTD_BUILD_NAME=\\\"small\\\"" \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  $(addprefix $(CURDIR)/,$(HARNESS_SOURCES)) > $(GATES_DIR)/harness/verilate.log 2>&1 \
	  || { tail -40 $(GATES_DIR)/harness/verilate.log; exit 1; }

gates-harness: $(GATES_HARNESS_BIN)
	@echo "gates harness: $(GATES_HARNESS_ARGS)"
	$(GATES_HARNESS_BIN) --build small $(GATES_HARNESS_ARGS)
