# Coverage: instrumented builds of the top-level bench (line and branch arms, bench covers) and of
# the unit benches, the test list run on them, the merge and the report of rtl/ per file and unit.
# Included after dv/tb/tb.mk and dv/unit/*.mk. Fails on a failed build, run, merge or report, not
# on the figure.
COV_DIR    := dv/cov
COV_BUILD  ?= $(TB_BUILD)/cov
COV_LIST   ?= $(TB_DIR)/tests.txt
# regex of test names left out of the list (long targets when time demands), empty: all
COV_SKIP   ?=
COV_TB_SV  ?= $(TB_SV)
# builds side by side, each verilator with -j $(TB_JOBS)
COV_BUILD_JOBS ?= 2
COV_FLAGS  := --coverage-line --coverage-user
COV_VFLAGS := $(TB_VFLAGS) $(COV_FLAGS)
COV_PACK   := $(addprefix $(COV_BUILD)/unit_pack_,$(addsuffix /Vtb_pack,$(PACK_NS)))
COV_I2C    := $(COV_BUILD)/unit_i2c/Vtb_i2c
# Unit runs for run_cov.sh, ';'-separated: name binary pass-regex plusargs.
COV_UNIT_RUNS := $(foreach n,$(PACK_NS),$(foreach s,$(PACK_SEEDS),pack$(n)_$(s) \
                   $(COV_BUILD)/unit_pack_$(n)/Vtb_pack ^tb_pack.*PASS$$ +seed=$(s) +xings=$(PACK_XINGS);)) \
                 $(foreach s,$(I2C_SEEDS),i2c_$(s) $(COV_I2C) ^tb_i2c.*PASS$$ +seed=$(s) +txns=$(I2C_TXNS);)

.PHONY: coverage cov-build

cov-build: $(COV_BUILD)/tb_large/Vtb_top $(COV_BUILD)/tb_small/Vtb_top $(COV_PACK) $(COV_I2C)

$(COV_BUILD)/tb_%/Vtb_top: $(COV_TB_SV) $(TB_INCS) $(TB_SVA) $(TB_MODEL_SRC) $(TB_RTL_DEPS)
	@mkdir -p $(@D)
	verilator $(COV_VFLAGS) --Mdir $(@D) -f rtl/trl_$*.f $(TB_SVA) $(COV_TB_SV) $(abspath $(TB_MODEL_SRC)) \
	  > $(@D)/verilator.log 2>&1 || (tail -40 $(@D)/verilator.log; exit 1)

$(COV_BUILD)/unit_pack_%/Vtb_pack: $(PACK_RTL) $(PACK_DV) $(PACK_MODEL_C)
	@mkdir -p $(@D)
	verilator $(PACK_VFLAGS) --build-jobs $(TB_JOBS) $(COV_FLAGS) $(PACK_DEF_$*) -Mdir $(@D) -o Vtb_pack \
	  $(PACK_RTL) $(PACK_DV) $(abspath $(PACK_MODEL_C)) > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

$(COV_I2C): $(I2C_RTL) $(I2C_DV)
	@mkdir -p $(@D)
	verilator $(I2C_VFLAGS) --build-jobs $(TB_JOBS) $(COV_FLAGS) -Mdir $(@D) -o Vtb_i2c $(I2C_RTL) $(I2C_DV) \
	  > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

# The instrumented list does the test job too: its verdicts are run_tests.sh's.
coverage:
	@start=$$(date +%s); $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(COV_BUILD_JOBS) cov-build && \
	  echo "coverage builds: $$(( $$(date +%s) - start ))s" && \
	  UNIT_RUNS="$$(echo '$(COV_UNIT_RUNS)' | tr ';' '\n')" COV_SKIP='$(COV_SKIP)' \
	  bash $(COV_DIR)/run_cov.sh $(COV_LIST) $(COV_BUILD) dv/tests/known_fail.txt $(TB_JOBS)
