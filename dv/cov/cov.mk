# Coverage: line, branch and cover-group data of the test list's runs (the instrumented top-level
# builds of dv/tb/tb.mk) and of instrumented unit benches, merged and reported per unit with
# verilator_coverage. Included after dv/tb/tb.mk and dv/unit/*.mk.
COV_DIR   := dv/cov
COV_BUILD ?= $(TB_BUILD)/cov
COV_PACK  := $(foreach n,$(PACK_NS),$(COV_BUILD)/unit_pack_$(n)/Vtb_pack)
COV_I2C   := $(COV_BUILD)/unit_i2c/Vtb_i2c
COV_RUNS  := $(TB_BUILD)/tb_runs
COV_HOLES ?= $(COV_BUILD)/holes.txt

.PHONY: coverage cov-unit-build cov-units cov-report

# make coverage: the test list (its verdicts are make test's), the unit runs, then the report; the
# report is written even when a run failed, and the target fails then too.
coverage:
	@fail=0; $(MAKE) --no-print-directory tb-test || fail=1; \
	  $(MAKE) --no-print-directory cov-units || fail=1; \
	  $(MAKE) --no-print-directory cov-report || fail=1; exit $$fail

cov-unit-build: $(COV_PACK) $(COV_I2C)

$(COV_BUILD)/unit_pack_%/Vtb_pack: $(PACK_RTL) $(PACK_DV) $(PACK_MODEL_C)
	@mkdir -p $(@D)
	verilator $(PACK_VFLAGS) --build-jobs $(TB_JOBS) $(TB_COV_FLAGS) $(PACK_DEF_$*) -Mdir $(@D) -o Vtb_pack \
	  $(PACK_RTL) $(PACK_DV) $(abspath $(PACK_MODEL_C)) > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

$(COV_I2C): $(I2C_RTL) $(I2C_DV)
	@mkdir -p $(@D)
	verilator $(I2C_VFLAGS) --build-jobs $(TB_JOBS) $(TB_COV_FLAGS) -Mdir $(@D) -o Vtb_i2c $(I2C_RTL) $(I2C_DV) \
	  > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

# The unit benches' seeds of make unit_pack and make unit_i2c, instrumented.
cov-units: cov-unit-build
	@rm -rf $(COV_BUILD)/unit_runs; mkdir -p $(COV_BUILD)/unit_runs; fail=0; \
	for n in $(PACK_NS); do for s in $(PACK_SEEDS); do \
	  log=$(COV_BUILD)/unit_runs/pack$${n}_$$s.log; \
	  $(COV_BUILD)/unit_pack_$$n/Vtb_pack +seed=$$s +xings=$(PACK_XINGS) \
	    +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1 && grep -q '^tb_pack.*PASS$$' $$log \
	    && echo "PASS  unit pack N=$$n seed $$s" || { echo "FAIL  unit pack N=$$n seed $$s log $$log"; fail=1; }; \
	done; done; \
	for s in $(I2C_SEEDS); do for t in $(I2C_PARTS); do \
	  log=$(COV_BUILD)/unit_runs/i2c_$${t}_$$s.log; \
	  if $(COV_I2C) +seed=$$s +test=$$t +txns=$(I2C_TXNS) +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1 \
	    && grep -q '^tb_i2c seed=.* PASS$$' $$log; then echo "PASS  unit i2c $$t seed $$s"; \
	  elif grep -q "^unit_i2c/$$t[[:space:]]" dv/tests/known_fail.txt; then echo "KNOWN unit i2c $$t seed $$s log $$log"; \
	  else echo "FAIL  unit i2c $$t seed $$s log $$log"; fail=1; fi; \
	done; done; exit $$fail

# Every run of the list and every unit run must have left its coverage file (a known failure stopped
# by an assertion leaves none: named, not counted); then the merge, the per-unit report, and the
# uncovered lines and branch arms of rtl/ from the lcov file (an unparsed lcov line fails).
cov-report:
	@mkdir -p $(COV_BUILD)
	@missing=0; while read -r size test seed _; do \
	  [ -s $(COV_RUNS)/$${size}_$${test}_$$seed.dat ] && continue; \
	  if grep -q -E "^($$test|$$size/$$test)([[:space:]]|$$)" dv/tests/known_fail.txt; then \
	    echo "no coverage file: $$size $$test seed $$seed, a known failure"; \
	  else echo "no coverage file: $$size $$test seed $$seed"; missing=1; fi; \
	done < <(grep -v -e '^#' -e '^\s*$$' $(TB_DIR)/tests.txt); \
	[ $$(ls $(COV_BUILD)/unit_runs/pack*.dat 2>/dev/null | wc -l) -eq \
	  $$(( $(words $(PACK_NS)) * $(words $(PACK_SEEDS)) )) ] \
	  || { echo "no coverage file of some unit pack run"; missing=1; }; \
	for s in $(I2C_SEEDS); do for t in $(I2C_PARTS); do \
	  [ -s $(COV_BUILD)/unit_runs/i2c_$${t}_$$s.dat ] && continue; \
	  if grep -q "^unit_i2c/$$t[[:space:]]" dv/tests/known_fail.txt; then \
	    echo "no coverage file: unit i2c $$t seed $$s, a known failure"; \
	  else echo "no coverage file: unit i2c $$t seed $$s"; missing=1; fi; \
	done; done; \
	[ $$missing -eq 0 ] || { echo "coverage: runs without coverage data"; exit 1; }
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_RUNS)/*.dat $(COV_BUILD)/unit_runs/*.dat
	verilator_coverage --report summary,hier $(COV_BUILD)/merged.dat > $(COV_BUILD)/report.txt
	verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	@rm -rf $(COV_BUILD)/annotate
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > $(COV_BUILD)/annotate.log
	@rc=0; awk -F'[:,]' '/^SF:/ { src = index($$0, "rtl/") ? substr($$0, index($$0, "rtl/")) : ""; next } \
	  src && /^DA:.*,0$$/ { print src ":" $$2 " line" } src && /^BRDA:.*,0$$/ { print src ":" $$2 " branch " $$4 } \
	  !/^((TN|SF|DA|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):|end_of_record)/ { print "unparsed lcov line: " $$0 > "/dev/stderr"; bad = 1 } \
	  END { exit bad }' $(COV_BUILD)/merged.info > $(COV_HOLES) || rc=1; \
	echo "$$(wc -l < $(COV_HOLES)) uncovered lines and branch arms of rtl/ in $(COV_HOLES)"; \
	python3 $(COV_DIR)/cov_units.py $(COV_BUILD)/report.txt $(COV_DIR)/waivers.txt || rc=1; exit $$rc
