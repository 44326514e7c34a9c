# Formal proofs

FORMAL_BUILD := $(BUILD)/formal
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*.sby))
FORMAL_ALL := $(basename $(notdir $(FORMAL_PROOFS)))
FORMAL_TOOLS := sby yosys yosys-abc yices-smt2 bitwuzla

# Proofs of several minutes each, run by formal-long and left out of formal
FORMAL_LONG := $(filter ftd_siso_acs_radix4_facts_% ftd_siso_acs_radix4_second,$(FORMAL_ALL))
FORMAL_NAMES := $(filter-out $(FORMAL_LONG),$(FORMAL_ALL))

.PHONY: formal formal-long $(addprefix formal-,$(FORMAL_ALL))

# Run every proof, print its result and mode, and fail on anything but a pass
# The proofs are independent, so make -j runs them side by side. Each one
# leaves a result file, which the count below reads.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@for tool in $(FORMAL_TOOLS); do \
	  if ! command -v $$tool > /dev/null; then echo "ERROR: formal: $$tool is not on PATH"; exit 1; fi; \
	done
	@if [ -z "$(FORMAL_PROOFS)" ]; then echo "ERROR: formal: no proofs in dv/formal"; exit 1; fi
	@rm -f $(FORMAL_BUILD)/*.result
	@$(MAKE) --no-print-directory -k --output-sync=target $(addprefix formal-,$(FORMAL_NAMES)) || true
	@passed=0; failed=0; failures=""; \
	for name in $(FORMAL_NAMES); do \
	  result=$$(cat $(FORMAL_BUILD)/$$name.result 2>/dev/null || echo ERROR); \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); failures="$$failures $$name"; fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal failed:$$failures"; fi; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Run the long proofs with the same count
formal-long:
	@mkdir -p $(FORMAL_BUILD)
	@for tool in $(FORMAL_TOOLS); do \
	  if ! command -v $$tool > /dev/null; then echo "ERROR: formal-long: $$tool is not on PATH"; exit 1; fi; \
	done
	@if [ -z "$(FORMAL_LONG)" ]; then echo "ERROR: formal-long: no long proofs in dv/formal"; exit 1; fi
	@rm -f $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_LONG)))
	@$(MAKE) --no-print-directory -k --output-sync=target $(addprefix formal-,$(FORMAL_LONG)) || true
	@passed=0; failed=0; failures=""; \
	for name in $(FORMAL_LONG); do \
	  result=$$(cat $(FORMAL_BUILD)/$$name.result 2>/dev/null || echo ERROR); \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); failures="$$failures $$name"; fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal-long failed:$$failures"; fi; \
	echo "formal-long: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# One proof, failing unless sby reports a pass
$(addprefix formal-,$(FORMAL_ALL)): formal-%: dv/formal/%.sby
	@mkdir -p $(FORMAL_BUILD)
	@mode=$$(sed -n 's/^mode *//p' $<); \
	depth=$$(sed -n 's/^depth *//p' $<); \
	engine=$$(sed -n '/^\[engines\]/{n;p}' $<); \
	case "$$mode" in \
	  prove) kind="full ($$engine)" ;; \
	  cover) kind="cover, depth $$depth ($$engine)" ;; \
	  *) kind="bounded, depth $$depth ($$engine)" ;; \
	esac; \
	echo "formal: $*: $$kind, running"; \
	start=$$(date +%s); \
	rm -f $(FORMAL_BUILD)/$*.result; \
	(cd dv/formal && sby -f -d $(abspath $(FORMAL_BUILD))/$* $*.sby) > $(FORMAL_BUILD)/$*.log 2>&1 || true; \
	result=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$*/status 2>/dev/null || echo ERROR); \
	echo "$$result" > $(FORMAL_BUILD)/$*.result; \
	echo "formal: $*: $$result, $$kind, $$(( $$(date +%s) - start )) s"; \
	if [ "$$result" != PASS ]; then \
	  grep -E "Assert failed|ERROR|Error" $(FORMAL_BUILD)/$*.log | head -5; exit 1; fi
