# Engine unit tests: channel memory alone, then the whole engine in both builds

ENGINE_BUILD := $(BUILD)/engine
ENGINE_MODEL := dv/model/ftd_code.cpp dv/model/ftd_engine_model.cpp dv/model/ftd_channel.cpp
ENGINE_HEADERS := $(wildcard dv/model/*.h) $(wildcard rtl/include/*.vh)
ENGINE_CFLAGS := -std=c++17 -I$(abspath dv/model)

# Every module includes the shared localparam headers whole, so most of
# their names are unused in any one of them. The harness tops are driven
# from C++, where wide ports are written whole.
ENGINE_WAIVERS := -Wno-UNUSEDPARAM -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND

ENGINE_CC_FLAGS := --cc --exe --build -j 0 --assert --x-assign unique --x-initial unique \
  $(VERILATOR_LANGUAGE) -Irtl/include $(LINT_WAIVERS) $(LINT_SVA_WAIVERS) $(ENGINE_WAIVERS)

BM_RTL := $(wildcard rtl/bm/*.v) rtl/common/ftd_ram_sp.v rtl/common/ftd_ram_1r1w.v
BM_TB := rtl/sva/ftd_bm_radix4_sva.sv dv/unit/engine/tb_bm_top.sv dv/unit/engine/tb_bm.cpp

ENGINE_RTL := rtl/engine/ftd_engine.v rtl/engine/ftd_engine_join.v rtl/engine/ftd_engine_slot.v rtl/ctl/ftd_ctl_seq.v $(wildcard rtl/bm/*.v) \
  $(wildcard rtl/pi/*.v) $(wildcard rtl/siso/*.v) $(wildcard rtl/llr/*.v) \
  rtl/common/ftd_ram_sp.v rtl/common/ftd_ram_1r1w.v rtl/common/ftd_fifo.v
ENGINE_SVA := rtl/sva/ftd_eng_sva.sv $(wildcard rtl/sva/ftd_pi*.sv rtl/sva/ftd_bm*.sv) \
  $(filter-out rtl/sva/ftd_bind.sv,$(wildcard rtl/sva/ftd_siso*.sv rtl/sva/ftd_llr*.sv)) \
  rtl/sva/ftd_fifo_sva.sv rtl/sva/ftd_ram_sva.sv rtl/sva/ftd_bind.sv
ENGINE_TB := dv/unit/engine/tb_engine_top.sv dv/unit/engine/tb_engine.cpp

# The abandoned-frame case runs on its own so that its result stands apart
ENGINE_TABLE_CASE := r13_n600_table_error

UNIT_TESTS += test-bm test-engine test-engine-table test-engine-r4 test-engine-r4-table

.PHONY: test-bm test-engine test-engine-table test-engine-r4 test-engine-r4-table

$(ENGINE_BUILD)/bm/tb_bm: $(BM_RTL) $(BM_TB) $(ENGINE_MODEL) $(ENGINE_HEADERS)
	@mkdir -p $(ENGINE_BUILD)
	@echo "test-bm: build"
	$(VERILATOR) $(ENGINE_CC_FLAGS) $(TEST_BUILD_FLAGS) -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" -CFLAGS "$(ENGINE_CFLAGS)" --top-module tb_bm_top \
	  -Mdir $(ENGINE_BUILD)/bm -o tb_bm $(BM_RTL) $(BM_TB) $(abspath $(ENGINE_MODEL)) \
	  > $(ENGINE_BUILD)/bm-build.log 2>&1 || { cat $(ENGINE_BUILD)/bm-build.log; exit 1; }

test-bm: $(ENGINE_BUILD)/bm/tb_bm
	@echo "test-bm: run"
	$(ENGINE_BUILD)/bm/tb_bm $(SIM_FLAGS) $(call coverage_file,test-bm) --seed 5 --cases 24 | tee $(ENGINE_BUILD)/bm.log

# Channel memory at radix-4: banks, copy words of 16 symbols and the pair stream
UNIT_TESTS += test-bm-r4

.PHONY: test-bm-r4

$(ENGINE_BUILD)/bm-r4/tb_bm: $(BM_RTL) $(BM_TB) $(ENGINE_MODEL) $(ENGINE_HEADERS)
	@mkdir -p $(ENGINE_BUILD)
	@echo "test-bm-r4: build"
	$(VERILATOR) $(ENGINE_CC_FLAGS) $(TEST_BUILD_FLAGS) -GRADIX=4 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  -CFLAGS "$(ENGINE_CFLAGS) -DFTD_RADIX=4" --top-module tb_bm_top \
	  -Mdir $(ENGINE_BUILD)/bm-r4 -o tb_bm $(BM_RTL) $(BM_TB) $(abspath $(ENGINE_MODEL)) \
	  > $(ENGINE_BUILD)/bm-r4-build.log 2>&1 || { cat $(ENGINE_BUILD)/bm-r4-build.log; exit 1; }

test-bm-r4: $(ENGINE_BUILD)/bm-r4/tb_bm
	@echo "test-bm-r4: run"
	$(ENGINE_BUILD)/bm-r4/tb_bm $(SIM_FLAGS) $(call coverage_file,test-bm-r4) --profiles dv/tests/cases \
	  --seed 7 --cases 40 | tee $(ENGINE_BUILD)/bm-r4.log

# Longer sweep of the same bench, outside CI
.PHONY: test-bm-r4-long

test-bm-r4-long: $(ENGINE_BUILD)/bm-r4/tb_bm
	@echo "test-bm-r4-long: run"
	$(ENGINE_BUILD)/bm-r4/tb_bm $(SIM_FLAGS) --profiles dv/tests/cases --seed 11 --cases 2000 \
	  | tee $(ENGINE_BUILD)/bm-r4-long.log

# The builds differ only in LOGMAP and RADIX, given by the folder name
ENGINE_VARIANTS := logmap maxlog logmap-r4 maxlog-r4

$(foreach variant,$(ENGINE_VARIANTS),$(ENGINE_BUILD)/$(variant)/tb_engine): \
  $(ENGINE_RTL) $(ENGINE_SVA) $(ENGINE_TB) $(ENGINE_MODEL) $(ENGINE_HEADERS)
	@mkdir -p $(ENGINE_BUILD)
	@logmap=$$(case "$(notdir $(@D))" in logmap*) echo 1 ;; *) echo 0 ;; esac); \
	radix=$$(case "$(notdir $(@D))" in *-r4) echo 4 ;; *) echo 2 ;; esac); \
	echo "test-engine: build $(notdir $(@D))"; \
	if [ ! -f rtl/siso/ftd_siso.v ]; then \
	  echo "ERROR: test-engine: rtl/siso/ftd_siso.v is missing"; exit 1; fi; \
	$(VERILATOR) $(ENGINE_CC_FLAGS) $(TEST_BUILD_FLAGS) -GLOGMAP=$$logmap -GRADIX=$$radix \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  -CFLAGS "$(ENGINE_CFLAGS) -DFTD_LOGMAP=$$logmap -DFTD_RADIX=$$radix" --top-module tb_engine_top \
	  -Mdir $(@D) -o tb_engine $(ENGINE_RTL) $(ENGINE_SVA) $(ENGINE_TB) $(abspath $(ENGINE_MODEL)) \
	  > $(@D)-build.log 2>&1 || { cat $(@D)-build.log; exit 1; }

test-engine: $(ENGINE_BUILD)/logmap/tb_engine $(ENGINE_BUILD)/maxlog/tb_engine
	@status=0; \
	for variant in logmap maxlog; do \
	  echo "test-engine: run $$variant"; \
	  $(ENGINE_BUILD)/$$variant/tb_engine $(SIM_FLAGS) --profiles dv/tests/cases \
	    --skip $(ENGINE_TABLE_CASE) $(call coverage_file,test-engine.$$variant) | tee $(ENGINE_BUILD)/$$variant.log || status=1; \
	done; \
	exit $$status

test-engine-table: $(ENGINE_BUILD)/logmap/tb_engine $(ENGINE_BUILD)/maxlog/tb_engine
	@status=0; \
	for variant in logmap maxlog; do \
	  echo "test-engine-table: run $$variant"; \
	  $(ENGINE_BUILD)/$$variant/tb_engine $(SIM_FLAGS) --profiles dv/tests/cases \
	    --case $(ENGINE_TABLE_CASE) $(call coverage_file,test-engine-table.$$variant) | tee $(ENGINE_BUILD)/$$variant-table.log || status=1; \
	done; \
	exit $$status

# Radix-4 builds of the same bench, with the radix-4 cases added
test-engine-r4: $(ENGINE_BUILD)/logmap-r4/tb_engine $(ENGINE_BUILD)/maxlog-r4/tb_engine
	@status=0; \
	for variant in logmap-r4 maxlog-r4; do \
	  echo "test-engine-r4: run $$variant"; \
	  $(ENGINE_BUILD)/$$variant/tb_engine $(SIM_FLAGS) --profiles dv/tests/cases \
	    --skip $(ENGINE_TABLE_CASE) $(call coverage_file,test-engine-r4.$$variant) | tee $(ENGINE_BUILD)/$$variant.log || status=1; \
	done; \
	exit $$status

test-engine-r4-table: $(ENGINE_BUILD)/logmap-r4/tb_engine $(ENGINE_BUILD)/maxlog-r4/tb_engine
	@status=0; \
	for variant in logmap-r4 maxlog-r4; do \
	  echo "test-engine-r4-table: run $$variant"; \
	  $(ENGINE_BUILD)/$$variant/tb_engine $(SIM_FLAGS) --profiles dv/tests/cases \
	    --case $(ENGINE_TABLE_CASE) $(call coverage_file,test-engine-r4-table.$$variant) | tee $(ENGINE_BUILD)/$$variant-table.log || status=1; \
	done; \
	exit $$status
