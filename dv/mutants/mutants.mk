# Mutation campaign

MUTANTS ?=

.PHONY: mutants mutants-equiv

# Run every row that is not pending, or the rows named in MUTANTS
mutants:
	@echo "mutants: rows from dv/mutants/table.tsv"
	BUILD=$(BUILD) MAKE=$(MAKE) BUILD_JOBS=$(BUILD_JOBS) bash dv/mutants/run.sh $(MUTANTS)

# Prove every row marked equivalent with its scripts in dv/mutants/equiv
mutants-equiv:
	BUILD=$(BUILD) bash dv/mutants/equiv/run.sh
