# Top-level testbench: one Verilator build per size (build/tb_large, build/tb_small) and the test
# list dv/tb/tests.txt, run in parallel; known failures are read from dv/tests/known_fail.txt.
TB_DIR       := dv/tb
TB_BUILD     ?= $(if $(BUILD),$(BUILD),build)
TB_JOBS      ?= $(shell nproc)
TB_SV        := $(TB_DIR)/tb_i2c_ctrl.sv $(TB_DIR)/tb_top.sv
TB_INCS      := $(wildcard $(TB_DIR)/*.svh)
TB_SVA       := $(filter-out dv/sva/trl_binds.sv,$(wildcard dv/sva/*.sv)) dv/sva/trl_binds.sv
TB_MODEL_SRC := $(foreach f,$(wildcard dv/model/*.c),$(if $(findstring test,$(notdir $(f))),,$(f)))
TB_RTL_DEPS  := $(wildcard rtl/*.sv rtl/*.f)
# MULTIDRIVEN: the backdoors write RTL storage (bank words, TMR copies) from the testbench.
TB_VFLAGS    := -Wno-MULTIDRIVEN --binary --timing --assert --timescale 1ns/1ps --x-initial unique \
                -Irtl -I$(TB_DIR) --top-module tb_top -o Vtb_top -j $(TB_JOBS) \
                -CFLAGS "-std=gnu11 -I$(CURDIR)/dv/model" -LDFLAGS -lm

.PHONY: tb-build tb-test

tb-build: $(TB_BUILD)/tb_large/Vtb_top $(TB_BUILD)/tb_small/Vtb_top

$(TB_BUILD)/tb_%/Vtb_top: $(TB_SV) $(TB_INCS) $(TB_SVA) $(TB_MODEL_SRC) $(TB_RTL_DEPS)
	@mkdir -p $(@D)
	verilator $(TB_VFLAGS) --Mdir $(@D) -f rtl/trl_$*.f $(TB_SVA) $(TB_SV) $(abspath $(TB_MODEL_SRC)) \
	  > $(@D)/verilator.log 2>&1 || (tail -40 $(@D)/verilator.log; exit 1)

# The two builds run side by side whatever -j the caller gave.
tb-test:
	@$(MAKE) --no-print-directory -j2 tb-build
	@bash $(TB_DIR)/run_tests.sh $(TB_DIR)/tests.txt $(TB_BUILD) dv/tests/known_fail.txt $(TB_JOBS)
