# Stock OpenROAD flow on ASAP7 for make synth and make pnr. One block per run: SYN_UNIT = trl_top or
# one of its modules as the top (interface ports flattened by read_slang), SYN_BUILD = large or small.
SYN_BUILD ?= large
SYN_UNIT ?= trl_top
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Blocks that are a module with the parameters of its instances in trl_top: module, then parameters
# (VERILOG_TOP_PARAMS). A misspelt parameter name is ignored by read_slang, so check against the RTL.
unit_trl_regarray := trl_regarray ROWS trl_pkg::CTX_ROWS WORDS trl_pkg::CTX_WORDS WIDTH trl_pkg::CODEWORD_BITS
unit_trl_ctx_scrub := trl_ctx_scrub KEEP_RAW 0
unit_trl_ctx_scrub_staging := trl_ctx_scrub KEEP_RAW 1
# CAL_RESET of trl_regfile: gain 512, pedestal 0
unit_trl_regfile_cal := trl_regfile_field WIDTH trl_regfile_pkg::CAL_BITS RESET_VALUE 512<<trl_pkg::PED_BITS
syn_top = $(or $(unit_$(SYN_UNIT)),$(SYN_UNIT))

export DESIGN_NAME = $(firstword $(syn_top))
export DESIGN_NICKNAME = $(SYN_UNIT)
export VERILOG_TOP_PARAMS = $(wordlist 2,$(words $(syn_top)),$(syn_top))
export PLATFORM = asap7
export FLOW_VARIANT = $(SYN_BUILD)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export VERILOG_FILES = $(shell sed -e 's://.*::' -e '/^\s*$$/d' -e '/^+/d' $(REPO)/rtl/trl_common.f $(REPO)/rtl/trl_units.f | sed 's:^:$(REPO)/:')
export VERILOG_DEFINES = -D TRL_ASAP7_MACROS $(if $(filter small,$(SYN_BUILD)),-D TRL_BUILD_SMALL)
export SDC_FILE = $(REPO)/syn/constraints.sdc
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
# Context banks are flop arrays by design (ten rows fit no macro, every row is read each crossing):
# let the register-array wrapper's 7,020-bit arrays through as flops.
export SYNTH_MEMORY_MAX_BITS = 16384

# Floorplan to routing (make pnr). Utilization leaves room for the buffered reset tree and hold
# buffers; the die follows from it. Blocks cut out at a wide interface have more pins than a 40 %
# die's edge holds (PPL-0024): they get the utilization at which the flow's pin placer fits them.
util_trl_ctx_acc := 12
util_trl_regfile_read := 6
export CORE_UTILIZATION = $(or $(util_$(SYN_UNIT)),40)
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100
# After DRT-9419 (a far-missed clock stops the router): no repair between global and detailed route.
export SKIP_INCREMENTAL_REPAIR = 1
# Hold is repaired only at CTS, on placement parasitics, which the routed wires miss by a few ps
# (trl_pack_lane: -1.2 ps at BC with no margin; trl_in_module: -2.9 ps with 10, a register into the
# ring RAM's read address). Repair to +20 ps: a repair margin, not a constraint.
# trl_regarray: its 7,020 array flops hold through their own enable multiplexer (Q to D of one
# flop, no clock skew in the path) at +2 ps; a margin would buffer every one (7,531 buffers, then
# RSZ-0060, the repair's buffer limit), so it is repaired to zero slack.
hold_trl_regarray := 0
export HOLD_SLACK_MARGIN = $(or $(hold_$(SYN_UNIT)),20)
