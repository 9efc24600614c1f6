# make synth: synthesis and slow-corner timing (stock OpenROAD flow, ASAP7, WC) of SYN_BUILD = large
# (default: unit by unit, each unit of trl_top as its own top, same config and SDC) or small (whole top).
SYN_BUILD ?= large
# Large units, longest first for make -j2; the whole large top (about 2 M cells) is past one run in
# the time and shared memory here.
SYN_UNITS_large := trl_mac trl_ctx trl_in trl_i2c trl_pack trl_fmt trl_fc trl_health
SYN_UNITS_small := trl_top
SYN_UNITS ?= $(SYN_UNITS_$(SYN_BUILD))
REPO := $(abspath ..)
SYN_WORK ?= $(REPO)/build/syn_$(SYN_BUILD)
NUM_CORES ?= $(shell nproc)
WORK := $(abspath $(SYN_WORK))
orfs = TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile -f $(CURDIR)/sta.mk DESIGN_CONFIG=$(CURDIR)/config.mk \
       SYN_BUILD=$(SYN_BUILD) SYN_UNIT=$(1) WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES) TRL_SYN_DIR=$(CURDIR)

.PHONY: synth
synth: $(addprefix synth-,$(SYN_UNITS))
	python3 $(CURDIR)/report.py $(WORK) $(SYN_BUILD) $(SYN_UNITS)

# One top: synthesis, the TMR check (copies not merged: 3 flops per bit), timing.
synth-%:
	$(call orfs,$*) synth
	python3 $(CURDIR)/check_tmr.py $(if $(filter trl_top,$*),,--unit) \
	  $(WORK)/results/asap7/$*/$(SYN_BUILD)/1_2_yosys.v
	$(call orfs,$*) trl-sta
