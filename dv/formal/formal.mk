# Formal proofs (SymbiYosys, build TRL_BUILD_FORMAL3): `make formal` runs every proof and fails on
# anything but PASS (FAIL, ERROR, UNKNOWN, TIMEOUT). FORMAL_RTL proves another RTL folder (a planted-
# fault copy), FORMAL_PROOFS a subset. Include from the top Makefile or run with make -f.
SHELL         := /bin/bash
FORMAL_DIR    := dv/formal
FORMAL_BUILD  ?= $(if $(BUILD),$(BUILD),build)/formal
FORMAL_RTL    ?= rtl
FORMAL_JOBS   ?= 2
# The proofs that close within the CI budget, longest first for -j2. Run by name
# (FORMAL_PROOFS=...), outside CI: the packer's first-frame checks pack_guarantee_free,
# pack_frame_cap_free, pack_frame_free, pack_guarantee, pack_frame (bounded, trl_pack.sby),
# commit_check_full (no CRC cut, does not close; implied by commit_check), commit_cover_check (SWAP
# reachable with the real check), ctx_check_row_pairs (undecided). ctx_check_crc is no SymbiYosys
# task: a Yosys miter and ABC (rule below).
# `make formal-ctx-long`: the context store's two long proofs (7 and 13 minutes), outside CI.
FORMAL_PROOFS ?= commit_check pack_build pack_lane pack_rank_lemma pack_alloc pack_deficit \
                 commit_free commit_free_copy commit_cover_free ctx_view commit_progress_free \
                 ctx_check_row ctx_check commit_progress_seq_free ctx_check_crc ctx_check_step \
                 ctx_check_ref
FORMAL_CTX_LONG := commit_progress_clear_free commit_progress_bound_free

.PHONY: formal formal-setup formal-ctx-long $(addprefix formal-,$(FORMAL_PROOFS))
FORMAL_SBY_PROOFS := $(filter-out ctx_check_crc,$(FORMAL_PROOFS))

formal-ctx-long:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal FORMAL_BUILD=$(FORMAL_BUILD)_long \
	  FORMAL_RTL=$(FORMAL_RTL) FORMAL_PROOFS="$(FORMAL_CTX_LONG)"

# sby copies its [files] from rtl/ and dv/ beside the .sby file: link both into the build folder.
formal-setup:
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD)
	@ln -s $(abspath $(FORMAL_RTL)) $(FORMAL_BUILD)/rtl
	@ln -s $(abspath dv) $(FORMAL_BUILD)/dv
	@cp $(FORMAL_DIR)/*.sby $(FORMAL_DIR)/*.f $(FORMAL_BUILD)/

formal: formal-setup
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(FORMAL_JOBS) \
	  FORMAL_BUILD=$(FORMAL_BUILD) FORMAL_RTL=$(FORMAL_RTL) $(addprefix formal-,$(FORMAL_PROOFS)); \
	rc=$$?; cat $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_PROOFS))) 2>/dev/null; \
	echo "formal: $$(grep -l ' PASS ' $(FORMAL_BUILD)/*.result 2>/dev/null | wc -l) of \
	$(words $(FORMAL_PROOFS)) proofs passed, $$(( $$(date +%s) - start )) s"; exit $$rc

# One proof: <sby file>_<task>; the result line has the status, engine summary and wall time. The
# work folder is named (-d), so sby keeps no status database shared by the tasks of one .sby file:
# two of them starting together could crash on it (sqlite "disk I/O error").
$(addprefix formal-,$(FORMAL_SBY_PROOFS)): formal-%:
	@sby_file=trl_$(firstword $(subst _, ,$*)).sby; task=$(patsubst $(firstword $(subst _, ,$*))_%,%,$*); \
	cd $(FORMAL_BUILD) && start=$$(date +%s); \
	sby -f -d $${sby_file%.sby}_$$task $$sby_file $$task > $*.log 2>&1; rc=$$?; \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $*.log | tail -1); \
	how=$$(sed -n 's/.*summary: \(successful proof.*\|engine_0 ([a-z0-9 ]*) returned.*\)/\1/p' $*.log | tail -1); \
	printf 'formal %-18s %-7s %4d s  %s\n' $* "$${status:-ERROR}" $$(( $$(date +%s) - start )) "$$how" \
	  > $*.result; exit $$rc

# ctx_check_crc: Yosys miter of the check's row update against the bitwise CRC-32
# (trl_ctx_check_crc.ys), then ABC on its AIGER: random simulation for a counterexample, then global
# BDDs (collapse), which decide this XOR equivalence where SAT sweeping does not.
CRC_FILES := rtl/trl_pkg.sv rtl/trl_tmr_reg.sv rtl/trl_ctx_check.sv dv/sva/trl_formal_ctx_props.sv \
             dv/formal/trl_formal_crc_check.sv dv/formal/trl_formal_crc_ref.sv dv/formal/trl_ctx.f \
             dv/formal/trl_ctx_check_crc.ys
formal-ctx_check_crc:
	@cd $(FORMAL_BUILD) && start=$$(date +%s); rm -rf ctx_check_crc && mkdir ctx_check_crc && \
	cp $(CRC_FILES) ctx_check_crc/ && cd ctx_check_crc && \
	{ yosys -q -l yosys.log trl_ctx_check_crc.ys && \
	  yosys-abc -c 'read_aiger miter.aig; strash; sim -F 1 -W 16' | tee sim.log && \
	  ! grep -q 'asserted output' sim.log && \
	  timeout 300 yosys-abc -c 'read_aiger miter.aig; strash; collapse; strash; iprove'; } \
	  > ../ctx_check_crc.log 2>&1; rc=$$?; cd ..; \
	if grep -q 'asserted output' ctx_check_crc.log; then status=FAIL; \
	elif [ $$rc -eq 0 ] && grep -q '^UNSATISFIABLE' ctx_check_crc.log; then status=PASS; \
	elif [ $$rc -eq 124 ]; then status=TIMEOUT; else status=ERROR; fi; \
	printf 'formal %-18s %-7s %4d s  %s\n' ctx_check_crc $$status $$(( $$(date +%s) - start )) \
	  "miter, abc sim then collapse (BDD)" > ctx_check_crc.result; [ $$status = PASS ]
