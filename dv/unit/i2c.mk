# trl_i2c_target unit bench (dv/unit/tb_i2c.sv); run from the repository root, included by the top
# Makefile or alone (make -f dv/unit/i2c.mk unit_i2c). I2C_SEEDS / I2C_TXNS change the runs.

I2C_SEEDS   ?= 1 2 3
I2C_PARTS   := all cut ring reset_foreign reset_start start_spike double_edge cond_edge
I2C_TXNS    ?= 60
I2C_OUT     ?= $(if $(BUILD),$(BUILD),build)
I2C_RTL      = rtl/trl_pkg.sv rtl/trl_reg_if.sv rtl/trl_tmr_reg.sv rtl/trl_sync2.sv \
               rtl/trl_i2c_filter.sv rtl/trl_i2c_target.sv
I2C_DV       = dv/tb/tb_i2c_ctrl.sv dv/unit/tb_i2c.sv dv/sva/trl_i2c_checker.sv \
               dv/sva/trl_i2c_target_sva.sv dv/sva/trl_i2c_filter_sva.sv dv/sva/trl_i2c_bind.sv
# MULTIDRIVEN: the upset tests write the target's flops from the bench. IMPURE: the bench's and
# the controller's tasks are not inlined (no_inline_task) and use the bench's variables; inlined,
# the whole run is one coroutine of about 29 MB of C++, compiled by one job.
I2C_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
               -Wno-IMPURE -O2 \
               --build-jobs 4 --timescale 1ns/1ps --top-module tb_i2c -Irtl

.PHONY: unit_i2c unit_i2c_build

unit_i2c_build:
	@mkdir -p $(I2C_OUT)/unit_i2c
	@verilator $(I2C_VFLAGS) -Mdir $(I2C_OUT)/unit_i2c -o Vtb_i2c $(I2C_RTL) $(I2C_DV) \
	  > $(I2C_OUT)/unit_i2c/build.log 2>&1 \
	  || { tail -n 30 $(I2C_OUT)/unit_i2c/build.log; echo "unit_i2c BUILD FAILED"; exit 1; }

# One result line per seed and part; a failing run prints its log tail and fails the target, unless
# the known failures name it (unit_i2c/<part>).
unit_i2c: unit_i2c_build
	@fail=0; for s in $(I2C_SEEDS); do for t in $(I2C_PARTS); do \
	  log=$(I2C_OUT)/unit_i2c/seed_$${s}_$$t.log; \
	  if $(I2C_OUT)/unit_i2c/Vtb_i2c +seed=$$s +test=$$t +txns=$(I2C_TXNS) > $$log 2>&1 \
	     && grep -q '^tb_i2c seed=.* PASS$$' $$log; then \
	    grep '^tb_i2c' $$log; \
	  elif k=$$(grep -m1 "^unit_i2c/$$t[[:space:]]" dv/tests/known_fail.txt); then \
	    echo "KNOWN unit_i2c seed=$$s test=$$t log $$log: $$k"; \
	  else \
	    tail -n 20 $$log; echo "unit_i2c seed=$$s test=$$t FAIL"; fail=1; \
	  fi; \
	done; done; exit $$fail
