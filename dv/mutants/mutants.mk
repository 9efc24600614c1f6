# Mutation run over dv/mutants/mutants.tsv (deliberate test bugs, each on a scratch copy); run from the
# repository root, included by the top Makefile or alone (make -f dv/mutants/mutants.mk mutants).
# MUT_JOBS: builds and runs side by side; MUT_IDS: a subset of rows; MUT_REV: take the tree from a commit;
# MUT_SCHEMA=0: one copy and build per top-level row; MUT_REUSE=1: keep binaries of unchanged faults.
BUILD    ?= build
MUT_JOBS ?= 3
MUT_IDS  ?=

.PHONY: mutants

mutants:
	@bash dv/mutants/run_mutants.sh dv/mutants/mutants.tsv $(BUILD) $(MUT_JOBS) $(MUT_IDS)
