# Top-level testbench: one Verilator build per size (build/tb_large, build/tb_small), instrumented
# for line, branch and cover-group coverage, and the test list dv/tb/tests.txt run on it in
# parallel; each run's verdict and coverage file come from the same run. Known failures are read
# from dv/tests/known_fail.txt.
TB_DIR       := dv/tb
TB_BUILD     ?= $(if $(BUILD),$(BUILD),build)
TB_JOBS      ?= $(shell nproc)
TB_SV        := $(TB_DIR)/tb_i2c_ctrl.sv $(TB_DIR)/tb_top.sv
TB_INCS      := $(wildcard $(TB_DIR)/*.svh)
TB_SVA       := $(filter-out dv/sva/trl_binds.sv,$(wildcard dv/sva/*.sv)) dv/sva/trl_binds.sv
TB_MODEL_SRC := $(foreach f,$(wildcard dv/model/*.c),$(if $(findstring test,$(notdir $(f))),,$(f)))
TB_RTL_DEPS  := $(wildcard rtl/*.sv rtl/*.f)
# MULTIDRIVEN: the backdoors write RTL storage (bank words, TMR copies) from the testbench.
# IMPURE: the bench's tasks are not inlined (no_inline_task) and use the bench's variables; inlined,
# every test would be one coroutine in one C++ file of about 23 MB, compiled by one job.
# --output-split: generated code in files of about 20,000 statements, so the compile spreads.
TB_VFLAGS    := -Wno-MULTIDRIVEN -Wno-IMPURE --binary --timing --assert --timescale 1ns/1ps \
                --x-initial unique --output-split 20000 --output-split-cfuncs 20000 \
                -Irtl -I$(TB_DIR) --top-module tb_top -o Vtb_top -j $(TB_JOBS) \
                -CFLAGS "-std=gnu11 -I$(CURDIR)/dv/model" -LDFLAGS -lm
# Coverage of the CI bench: every run of the list is also a coverage run (TB_COV= builds without).
TB_COV       ?= 1
TB_COV_FLAGS := --coverage-line --coverage-user $(CURDIR)/dv/cov/cov_waivers.vlt
# C++ optimization: the test code is most of the C++ and runs once per call, so -O1 over -Os
# (the Verilator default) for the model code; constructors and set-up code at -O0.
OPT_FAST     ?= -O1
OPT_SLOW     ?= -O0
OPT_GLOBAL   ?= -O1
# Object cache: ccache when installed (.ci/run installs it), its cache inside the build tree.
OBJCACHE     ?= $(if $(shell command -v ccache),ccache,)
export CCACHE_DIR ?= $(abspath $(TB_BUILD))/ccache
TB_MAKEFLAGS := OPT_FAST=$(OPT_FAST) OPT_SLOW=$(OPT_SLOW) OPT_GLOBAL=$(OPT_GLOBAL) OBJCACHE=$(OBJCACHE)

.PHONY: tb-build tb-test

tb-build: $(TB_BUILD)/tb_large/Vtb_top $(TB_BUILD)/tb_small/Vtb_top

$(TB_BUILD)/tb_%/Vtb_top: $(TB_SV) $(TB_INCS) $(TB_SVA) $(TB_MODEL_SRC) $(TB_RTL_DEPS)
	@mkdir -p $(@D)
	verilator $(TB_VFLAGS) $(if $(TB_COV),$(TB_COV_FLAGS)) -MAKEFLAGS "$(TB_MAKEFLAGS)" --Mdir $(@D) \
	  -f rtl/trl_$*.f $(TB_SVA) $(TB_SV) $(abspath $(TB_MODEL_SRC)) \
	  > $(@D)/verilator.log 2>&1 || (tail -40 $(@D)/verilator.log; exit 1)
	@grep -h '^- Verilator: Walltime' $(@D)/verilator.log | sed 's/^- Verilator:/tb_$* build:/'

# The two builds one after the other, each with -j $(TB_JOBS); the runs write their coverage
# files next to their logs in $(TB_BUILD)/tb_runs.
tb-test: tb-build
	@bash $(TB_DIR)/run_tests.sh $(TB_DIR)/tests.txt $(TB_BUILD) dv/tests/known_fail.txt $(TB_JOBS)

# Outside CI: the long runs of tests_long.txt (large build only) on the same bench (no coverage
# report reads them); about an hour of CPU each, so a guard of 7,200 s of CPU per run.
.PHONY: test-long
test-long: $(TB_BUILD)/tb_large/Vtb_top
	@TB_CPU_LIMIT=7200 bash $(TB_DIR)/run_tests.sh $(TB_DIR)/tests_long.txt $(TB_BUILD) dv/tests/known_fail.txt $(TB_JOBS)
