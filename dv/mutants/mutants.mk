# Mutation campaign

MUTANTS ?=

# Peak memory in megabytes of each test target, built from scratch with two
# job slots, with a tenth added because it was sampled every 2 s
MUTANT_MEMORY_NEEDS := \
  test-bm=600 test-bm-r4=600 \
  test-csr-large=4800 test-csr-small=4800 \
  test-engine=1000 \
  test-out-large=600 test-out-small=600 \
  test-pi=800 test-pi-xbank=700 \
  test-ring-large=600 test-ring-small=600 \
  unit-in=700 \
  unit-llr=900 unit-llr-r4=900 \
  unit-siso=900 unit-siso-r4=1000 \
  unit-sync=900 unit-sync-slots=900

.PHONY: mutants mutants-equiv

# Run every row that is not pending, or the rows named in MUTANTS
mutants:
	@echo "mutants: rows from dv/mutants/table.tsv"
	BUILD=$(BUILD) MAKE=$(MAKE) BUILD_JOBS=$(BUILD_JOBS) MUTANT_MEMORY_NEEDS="$(MUTANT_MEMORY_NEEDS)" \
	  bash dv/mutants/run.sh $(MUTANTS)

# Prove every row marked equivalent with its scripts in dv/mutants/equiv
mutants-equiv:
	BUILD=$(BUILD) bash dv/mutants/equiv/run.sh
