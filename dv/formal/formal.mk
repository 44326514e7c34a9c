# Formal proofs

FORMAL_BUILD := $(BUILD)/formal
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*.sby))
FORMAL_TOOLS := sby yosys yosys-abc yices-smt2 bitwuzla

.PHONY: formal

# Run every proof, print its result and mode, and fail on anything but a pass
formal:
	@mkdir -p $(FORMAL_BUILD)
	@for tool in $(FORMAL_TOOLS); do \
	  if ! command -v $$tool > /dev/null; then echo "ERROR: formal: $$tool is not on PATH"; exit 1; fi; \
	done
	@if [ -z "$(FORMAL_PROOFS)" ]; then echo "ERROR: formal: no proofs in dv/formal"; exit 1; fi
	@passed=0; failed=0; failures=""; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  mode=$$(sed -n 's/^mode *//p' $$proof); \
	  depth=$$(sed -n 's/^depth *//p' $$proof); \
	  engine=$$(sed -n '/^\[engines\]/{n;p}' $$proof); \
	  case "$$mode" in \
	    prove) kind="full ($$engine)" ;; \
	    cover) kind="cover, depth $$depth ($$engine)" ;; \
	    *) kind="bounded, depth $$depth ($$engine)" ;; \
	  esac; \
	  echo "formal: $$name: $$kind, running"; \
	  start=$$(date +%s); \
	  (cd dv/formal && sby -f -d ../../$(FORMAL_BUILD)/$$name $$name.sby) > $(FORMAL_BUILD)/$$name.log 2>&1 || true; \
	  result=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$name/status 2>/dev/null || echo ERROR); \
	  echo "formal: $$name: $$result, $$kind, $$(( $$(date +%s) - start )) s"; \
	  if [ "$$result" = PASS ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); failures="$$failures $$name"; \
	    grep -E "Assert failed|ERROR|Error" $(FORMAL_BUILD)/$$name.log | head -5; fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal failed:$$failures"; fi; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
