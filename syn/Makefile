# make synth: synthesis and slow-corner timing of trl_top (SYN_BUILD=large, the default, or small).
SYN_BUILD ?= large
REPO := $(abspath ..)
WORK := $(REPO)/build/syn_$(SYN_BUILD)
ORFS := TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile -f $(CURDIR)/sta.mk DESIGN_CONFIG=$(CURDIR)/config.mk \
        SYN_BUILD=$(SYN_BUILD) WORK_HOME=$(WORK) NUM_CORES=$(shell nproc) TRL_SYN_DIR=$(CURDIR)
REPORTS := $(WORK)/reports/asap7/trl_top/$(SYN_BUILD)
RESULTS := $(WORK)/results/asap7/trl_top/$(SYN_BUILD)

.PHONY: synth
synth:
	$(ORFS) synth
	python3 $(CURDIR)/check_tmr.py $(RESULTS)/1_2_yosys.v  # copies not merged: 3 flops per TMR bit
	$(ORFS) trl-sta
	@for s in 'Chip area' 'cells'; do grep -q "$$s" $(REPORTS)/synth_stat.txt || \
	  { echo "missing report section: $$s"; exit 1; }; done
	@for s in 'worst setup slack' 'total negative slack' 'ten worst paths'; do \
	  grep -q "== $$s" $(REPORTS)/timing_wc.txt || { echo "missing report section: $$s"; exit 1; }; done
	@echo "synth $(SYN_BUILD): reports in $(REPORTS)"
