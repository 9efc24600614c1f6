# make synth and make pnr: the stock OpenROAD flow on ASAP7, one block per run from config.mk and
# constraints.sdc; pnr_report.py reads the flow's reports into the Sign-off figures table.
SYN_BUILD ?= large
# Large units, longest first; the whole large top (about 2 M cells) is past one run here.
SYN_UNITS_large := trl_mac trl_ctx trl_in trl_i2c trl_pack trl_fmt trl_fc trl_health
SYN_UNITS_small := trl_top
SYN_UNITS ?= $(SYN_UNITS_$(SYN_BUILD))
# pnr blocks as BUILD.BLOCK, smallest first (Sign-off figures, Place and route, says which size each is
# and which unit of trl_top it covers); BLOCK is a module, or a name in config.mk for other parameters.
PNR_BLOCKS ?= small.trl_regfile_cal small.trl_ctx_clear small.trl_fc small.trl_i2c_target small.trl_ctx_scrub \
              small.trl_ctx_scrub_staging small.trl_pack_lane small.trl_ctx_acc small.trl_health \
              small.trl_regfile_read small.trl_ctx_commit small.trl_pack small.trl_fmt small.trl_in_module \
              small.trl_regarray small.trl_mac_l1 small.trl_mac_l2
REPO := $(abspath ..)
NUM_CORES ?= 3
orfs = TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
       SYN_BUILD=$(1) SYN_UNIT=$(2) WORK_HOME=$(REPO)/build/$(3) NUM_CORES=$(NUM_CORES)
# Every triplicated bit keeps three flops (the reset tree only in the whole top). Blocks with no
# triplicated register in their RTL are listed, and the check says it is skipped.
TMR_FREE := trl_pack_lane trl_mac_l1 trl_mac_l2 trl_regarray trl_regfile_read
check_tmr = $(if $(filter $(2),$(TMR_FREE)),@echo "check_tmr skipped: $(2) has no triplicated register", \
            python3 $(CURDIR)/check_tmr.py $(if $(filter trl_top,$(2)),,--unit) \
            $(REPO)/build/$(3)/results/asap7/$(2)/$(1)/1_2_yosys.v)

.PHONY: synth pnr synth-datapath loads
synth: $(addprefix synth-,$(SYN_UNITS))
	python3 $(CURDIR)/pnr_report.py --synth $(REPO)/build/syn $(addprefix $(SYN_BUILD).,$(SYN_UNITS))

synth-%:
	$(call orfs,$(SYN_BUILD),$*,syn) synth-report
	$(call check_tmr,$(SYN_BUILD),$*,syn)

# Data-path setup timing of the synthesized whole top (after synth-trl_top), reset nets set aside.
synth-datapath:
	$(call orfs,$(SYN_BUILD),trl_top,syn) run RUN_SCRIPT=$(CURDIR)/synth_datapath.tcl RUN_LOG_NAME_STEM=1_datapath
	cat $(REPO)/build/syn/reports/asap7/trl_top/$(SYN_BUILD)/1_datapath.rpt

# pnr-BUILD.MODULE, one after another (each takes NUM_CORES).
pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	python3 $(CURDIR)/pnr_report.py $(REPO)/build/pnr $(PNR_BLOCKS)

# Each block from scratch: the flow's steps are file targets and would keep results of an older config.
# pnr-synth-BUILD.BLOCK alone: the flow's synthesis and the TMR check, for the block's cell count.
pnr-synth-%:
	rm -rf $(foreach d,logs reports results objects,$(REPO)/build/pnr/$(d)/asap7/$(pnr_top)/$(pnr_build))
	@mkdir -p $(REPO)/build/pnr
	echo $$(git -C $(REPO) rev-parse --short HEAD)$$(git -C $(REPO) diff --quiet HEAD -- rtl || echo +rtl-edits) \
	  > $(REPO)/build/pnr/$*.commit
	$(call orfs,$(pnr_build),$(pnr_top),pnr) synth
	$(call check_tmr,$(pnr_build),$(pnr_top),pnr)
	python3 $(CURDIR)/pnr_report.py --synth $(REPO)/build/pnr $*

# The pattern variables below serve pnr-synth-% too: $* is the stem of the rule that runs.
pnr-%: pnr-synth-%
	$(call orfs,$(pnr_build),$(pnr_top),pnr) finish
	$(call orfs,$(pnr_build),$(pnr_top),pnr) run RUN_SCRIPT=$(CURDIR)/corners.tcl RUN_LOG_NAME_STEM=6_corners
pnr-%: pnr_build = $(word 1,$(subst ., ,$*))
pnr-%: pnr_top = $(word 2,$(subst ., ,$*))

# Loads on named nets of one unit of the small build: Yosys alone (read_slang, generic cells, the
# unit flattened), not the flow and not timed. LOAD_NETS: net names, shell patterns allowed.
LOAD_UNIT ?= trl_pack
LOAD_NETS ?= timing.phase timing.locked
load_files = $(shell sed -e 's://.*::' -e '/^\s*$$/d' -e '/^+/d' $(REPO)/rtl/trl_common.f $(REPO)/rtl/trl_units.f)
loads:
	@mkdir -p $(REPO)/build/loads
	cd $(REPO) && yosys -q -l build/loads/$(LOAD_UNIT).log -p "read_slang --allow-toplevel-iface-ports \
	  -D TRL_BUILD_SMALL $(load_files) --top $(LOAD_UNIT); synth -top $(LOAD_UNIT) -flatten -noabc; \
	  write_json build/loads/$(LOAD_UNIT).json"
	python3 $(CURDIR)/net_loads.py $(REPO)/build/loads/$(LOAD_UNIT).json $(LOAD_NETS)
