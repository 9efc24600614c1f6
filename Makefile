# Trelleborg-AE: lint, elab, tests with coverage, formal and mutants run in CI; synth and pnr outside it.
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := large small
LINT_WAIVERS := rtl/trl_lint.vlt

.PHONY: all ci ci-static tb-build-ci lint test elab synth pnr clean model-test
all: ci
# CI: the checks that need no bench build (two at a time on more than 3 cores, else one) beside the
# two bench builds on every core (the small build first; the checks end first and leave the cores;
# Verilator's C++ make joins this make's job server, so that has a slot per core),
# then the test list (whose runs are the coverage runs) on every core with the unit benches' runs
# beside it (one at a time, on their instrumented builds, which stand for make unit_pack and make
# unit_i2c here; after the list they would leave all cores but one idle), the coverage report,
# then make mutants. A failing part does not stop the later ones; ci fails at the end.
CI_STATIC_JOBS := $(shell echo $$(( $(JOBS) > 3 ? 2 : 1 )))
CI_TB_JOBS     := $(JOBS)
ci:
	@start=$$(date +%s); fail=0; \
	$(MAKE) --no-print-directory -j$(JOBS) ci-static tb-build-ci || fail=1; \
	echo "ci: checks and bench builds $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory -j2 -Otarget TB_JOBS=$(JOBS) tb-test cov-units || fail=1; \
	echo "ci: test list and unit coverage runs $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory cov-report || fail=1; \
	$(MAKE) --no-print-directory mutants || fail=1; \
	echo "ci: $$(( $$(date +%s) - start )) s, $$([ $$fail -eq 0 ] && echo passed || echo FAILED)"; exit $$fail
ci-static:
	$(MAKE) --no-print-directory -j$(CI_STATIC_JOBS) TB_JOBS=1 FORMAL_JOBS=1 \
	  lint elab model-test cov-unit-build formal
tb-build-ci:
	$(MAKE) --no-print-directory TB_JOBS=$(CI_TB_JOBS) $(TB_BUILD)/tb_small/Vtb_top
	$(MAKE) --no-print-directory TB_JOBS=$(CI_TB_JOBS) $(TB_BUILD)/tb_large/Vtb_top

# ---------------------------------------------------------------- lint
lint: $(addprefix lint-,$(BUILDS))
lint-%:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/trl_$*.f --top-module trl_top
	slang --lint-only -Werror --top trl_top -f rtl/trl_$*.f
	@echo "lint $*: clean"

# ---------------------------------------------------------------- elab
elab: $(addprefix elab-,$(BUILDS))
ELAB_SCRIPT = hierarchy -check -top trl_top; proc; opt_clean; check -assert; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr
elab-%:
	@mkdir -p $(BUILD)/elab_$*
	yosys -q -l $(BUILD)/elab_$*/yosys.log \
	  -p 'read_slang -D SYNTHESIS -f rtl/trl_$*.f --top trl_top' -p '$(ELAB_SCRIPT)'
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# ---------------------------------------------------------------- test
include dv/tb/tb.mk
include dv/unit/pack.mk
include dv/unit/i2c.mk
include dv/cov/cov.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/gls/gls.mk

model-test:
	@mkdir -p $(BUILD)/model
	gcc -std=c11 -O2 -Wall -Wextra -Werror -o $(BUILD)/model/trl_model_test \
	  dv/model/trl_model_test.c $(filter-out dv/model/trl_model_test.c,$(wildcard dv/model/*.c)) -lm
	$(BUILD)/model/trl_model_test

test: model-test unit_pack unit_i2c tb-test

# ---------------------------------------------------------------- synth, pnr (outside CI)
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
