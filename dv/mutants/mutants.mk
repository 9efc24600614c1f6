# make mutants: the rows of dv/mutants/mutants.tsv on one scratch copy (dv/mutants/run_mutants.sh), its benches
# built by their own targets (dv/tb/tb.mk, dv/unit). MUT_JOBS: runs side by side and -j of the build; MUT_IDS:
# a subset of rows.
MUT_JOBS ?= $(JOBS)
MUT_IDS  ?=

.PHONY: mutants

mutants:
	bash dv/mutants/run_mutants.sh dv/mutants/mutants.tsv $(BUILD)/mutants $(MUT_JOBS) $(MUT_IDS)
