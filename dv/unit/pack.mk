# trl_pack unit bench for N = 12, 4 and 3; included by the top Makefile (run from the repository root).
# make unit_pack (all), unit_pack_<n> (one build), PACK_SEEDS / PACK_XINGS to change the runs.

PACK_NS       := 12 4 3
PACK_SEEDS    ?= 1 2 3
PACK_XINGS    ?= 2000
PACK_OUT      ?= build
PACK_DEF_12   :=
PACK_DEF_4    := +define+TRL_BUILD_SMALL
PACK_DEF_3    := +define+TRL_BUILD_FORMAL3
PACK_MODEL_C   = $(filter-out dv/model/trl_model_test.c,$(wildcard dv/model/*.c))
PACK_RTL       = rtl/trl_pkg.sv $(wildcard rtl/trl_*_if.sv) rtl/trl_tmr_reg.sv $(wildcard rtl/trl_pack*.sv)
PACK_DV        = dv/sva/trl_frame_checker.sv dv/sva/trl_desc_checker.sv dv/sva/trl_pack_checker.sv \
                 dv/sva/trl_formal_props.sv dv/sva/trl_formal_pack_bind.sv \
                 dv/sva/trl_sva_restart.sv dv/sva/trl_sva_relock.sv $(wildcard dv/sva/trl_pack*_sva.sv) dv/sva/trl_pack_bind.sv \
                 dv/unit/tb_pack.sv
PACK_VFLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --build-jobs 4 --timescale 1ns/1ps \
                 -CFLAGS "-O2 -I$(CURDIR)/dv/model" --top-module tb_pack -Irtl

.PHONY: unit_pack $(addprefix unit_pack_,$(PACK_NS)) $(addprefix unit_pack_build_,$(PACK_NS))

unit_pack: $(addprefix unit_pack_,$(PACK_NS))

$(addprefix unit_pack_build_,$(PACK_NS)): unit_pack_build_%:
	@mkdir -p $(PACK_OUT)/unit_pack_$*
	@verilator $(PACK_VFLAGS) $(PACK_DEF_$*) -Mdir $(PACK_OUT)/unit_pack_$* -o Vtb_pack \
	  $(PACK_RTL) $(PACK_DV) $(abspath $(PACK_MODEL_C)) > $(PACK_OUT)/unit_pack_$*/build.log 2>&1 \
	  || { tail -n 30 $(PACK_OUT)/unit_pack_$*/build.log; echo "unit_pack N=$* BUILD FAILED"; exit 1; }

# One result line per seed; a failing seed prints its log tail and fails the target.
$(addprefix unit_pack_,$(PACK_NS)): unit_pack_%: unit_pack_build_%
	@fail=0; for s in $(PACK_SEEDS); do \
	  log=$(PACK_OUT)/unit_pack_$*/seed_$$s.log; \
	  if $(PACK_OUT)/unit_pack_$*/Vtb_pack +seed=$$s +xings=$(PACK_XINGS) > $$log 2>&1; then \
	    grep '^tb_pack N=' $$log; grep 'fairness\|spread' $$log; \
	  else \
	    tail -n 20 $$log; echo "unit_pack N=$* seed=$$s FAIL"; fail=1; \
	  fi; \
	done; exit $$fail
