# Netlist tests (outside CI): a routed block (after make pnr) or the small top's synthesized netlist
# (after make synth SYN_BUILD=small) in Icarus from unknown values (X-start, one-copy upsets), and the
# routed trl_fc inside the small top bench against the model (smoke).
GLS_BUILD   := $(CURDIR)/build/gls
GLS_CELLS   := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v dv/gls/fakeregfile_128x64.v

.PHONY: gls gls-xstart gls-upset gls-port gls-top-xstart gls-top-upset
gls: gls-xstart gls-upset gls-port

# X-start and upsets on one routed block: GLS_BLOCK = BUILD.MODULE of make pnr.
GLS_BLOCK ?= small.trl_fc
gls_top = $(word 2,$(subst ., ,$(GLS_BLOCK)))
gls_dir = $(GLS_BUILD)/$(GLS_BLOCK)
# GLS_PNR: make pnr's results, here or in another tree.
GLS_PNR ?= $(CURDIR)/build/pnr/results/asap7
gls_netlist = $(GLS_PNR)/$(gls_top)/$(word 1,$(subst ., ,$(GLS_BLOCK)))/6_final.v

# gls_run: directory, netlist, top, gen_dut options, test, vvp options.
define gls_run
	@mkdir -p $(1)
	python3 dv/gls/gen_dut.py $(2) $(3) $(4) > $(1)/tb_netlist_dut.svh
	iverilog -g2012 -I$(1) -s tb_netlist -o $(1)/tb.vvp dv/gls/tb_netlist.sv $(2) \
	  $(GLS_CELLS) > $(1)/iverilog.log 2>&1 || (grep -v "ifnone with an edge" $(1)/iverilog.log; exit 1)
	/usr/bin/time -f "vvp: %e s, %M kB" vvp -n $(1)/tb.vvp +TEST=$(5) $(6) 2>&1 | tee $(1)/$(5).log
	grep -q '^RESULT PASS' $(1)/$(5).log
endef

gls-xstart gls-upset: gls-%:
	$(call gls_run,$(gls_dir),$(gls_netlist),$(gls_top),,$*,)

# The whole small top, synthesized (1_2_yosys.v, hierarchical), one instance (two would not fit in
# memory beside the other builds), through its ports: lock, BCR and LINK_RESET by fast commands,
# ORBIT_LEN written over I2C, random module inputs. X-start records the outputs; the upset run flips
# GLS_TOP_FLIPS copy flops of the configuration registers and the commit FSM's state and command
# (every register, evenly over its copies and bits), outputs against that record (same seed and
# stimulus), then two copies of an ORBIT_LEN bit, which must change an output.
GLS_TOP_NETLIST ?= $(CURDIR)/build/syn/results/asap7/trl_top/small/1_2_yosys.v
GLS_TOP_UPSET   ?= u_regfile\.(u_ctrl|u_orbit_len|u_bcr_value|u_train_len)\.u_reg\.|u_commit\.(u_state|u_cmd)\.
GLS_TOP_CONTROL ?= u_orbit_len
GLS_TOP_FLIPS   ?= 24
GLS_TOP_DIR     := $(GLS_BUILD)/small.trl_top

$(GLS_TOP_DIR)/tb.vvp: $(GLS_TOP_NETLIST) dv/gls/tb_netlist.sv dv/gls/gen_dut.py
	@mkdir -p $(@D)
	python3 dv/gls/gen_dut.py $< trl_top --duts 1 --upset '$(GLS_TOP_UPSET)' --max $(GLS_TOP_FLIPS) \
	  --control '$(GLS_TOP_CONTROL)' > $(@D)/tb_netlist_dut.svh
	/usr/bin/time -f "iverilog: %e s, %M kB" iverilog -g2012 -I$(@D) -s tb_netlist -o $@ dv/gls/tb_netlist.sv $< \
	  $(GLS_CELLS) > $(@D)/iverilog.log 2>&1 || (grep -v "ifnone with an edge" $(@D)/iverilog.log; exit 1)
	tail -1 $(@D)/iverilog.log

$(GLS_TOP_DIR)/ref_outs.txt: $(GLS_TOP_DIR)/tb.vvp
	/usr/bin/time -f "vvp: %e s, %M kB" vvp -n $< +TEST=xstart +REF_OUT=$@.part 2>&1 | \
	  tee $(GLS_TOP_DIR)/xstart.log
	grep -q '^RESULT PASS' $(GLS_TOP_DIR)/xstart.log
	mv $@.part $@

gls-top-xstart: $(GLS_TOP_DIR)/ref_outs.txt

gls-top-upset: $(GLS_TOP_DIR)/ref_outs.txt
	/usr/bin/time -f "vvp: %e s, %M kB" vvp -n $(GLS_TOP_DIR)/tb.vvp +TEST=upset +REF_IN=$< 2>&1 | \
	  tee $(GLS_TOP_DIR)/upset.log
	grep -q '^RESULT PASS' $(GLS_TOP_DIR)/upset.log

# Small top bench with trl_fc as its netlist; the bench takes only smoke in this build (TB_FC_NETLIST).
GLS_TB_DIR := $(GLS_BUILD)/tb_small_fc
GLS_RTL    := $(filter-out rtl/trl_fc.sv,$(shell sed -e 's://.*::' -e '/^\s*$$/d' -e '/^+/d' \
                rtl/trl_common.f rtl/trl_units.f))

$(GLS_BUILD)/trl_fc_netlist.v: $(GLS_PNR)/trl_fc/small/6_final.v
	@mkdir -p $(@D)
	sed 's/^module trl_fc\b/module trl_fc_netlist/' $< > $@
	grep -q '^module trl_fc_netlist ' $@

$(GLS_TB_DIR)/Vtb_top: $(GLS_BUILD)/trl_fc_netlist.v dv/gls/trl_fc_netlist_wrap.sv $(TB_SV) $(TB_INCS) $(TB_SVA)
	@mkdir -p $(@D)
	verilator $(subst -j $(TB_JOBS),-j 2,$(TB_VFLAGS)) -MAKEFLAGS "$(TB_MAKEFLAGS)" -Wno-SPECIFYIGN -Wno-lint -Wno-style \
	  +define+TRL_BUILD_SMALL +define+TB_FC_NETLIST --Mdir $(@D) $(GLS_RTL) dv/gls/trl_fc_netlist_wrap.sv \
	  $(GLS_BUILD)/trl_fc_netlist.v $(GLS_CELLS) $(TB_SVA) $(TB_SV) $(abspath $(TB_MODEL_SRC)) \
	  > $(@D)/verilator.log 2>&1 || (tail -40 $(@D)/verilator.log; exit 1)

gls-port: $(GLS_TB_DIR)/Vtb_top
	$< +TEST=smoke +SEED=1 +verilator+rand+reset+2 +verilator+seed+1 | tee $(GLS_BUILD)/port.log | tail -5
	grep -q '^RESULT PASS' $(GLS_BUILD)/port.log

# The small top bench with the whole small top's netlist as its DUT: smoke through the ports only,
# module 0 staged and committed over I2C (TB_TOP_NETLIST compiles every backdoor out and refuses the
# other tests). GLS_TOP_PORT_SRC='-f rtl/trl_small.f' with another GLS_TOP_PORT_DIR builds the same
# bench on the RTL. The build alone: make <GLS_TOP_PORT_DIR>/Vtb_top.
GLS_TOP_PORT_DIR ?= $(GLS_BUILD)/tb_small_top
GLS_TOP_PORT_SRC ?= rtl/trl_pkg.sv rtl/trl_regfile_pkg.sv $(GLS_TOP_NETLIST) $(GLS_CELLS)

.PHONY: gls-top-port
$(GLS_TOP_PORT_DIR)/Vtb_top: $(filter %.v %.sv,$(GLS_TOP_PORT_SRC)) $(TB_RTL_DEPS) $(TB_SV) $(TB_INCS) $(TB_MODEL_SRC)
	@mkdir -p $(GLS_TOP_PORT_DIR)
	verilator $(subst -j $(TB_JOBS),-j 2,$(TB_VFLAGS)) -MAKEFLAGS "$(TB_MAKEFLAGS)" -Wno-SPECIFYIGN -Wno-lint -Wno-style \
	  +define+TRL_BUILD_SMALL +define+TB_TOP_NETLIST --Mdir $(GLS_TOP_PORT_DIR) $(GLS_TOP_PORT_SRC) $(TB_SV) \
	  $(abspath $(TB_MODEL_SRC)) > $(GLS_TOP_PORT_DIR)/verilator.log 2>&1 || (tail -40 $(GLS_TOP_PORT_DIR)/verilator.log; exit 1)
	grep -h '^- Verilator: Walltime' $(GLS_TOP_PORT_DIR)/verilator.log

gls-top-port: $(GLS_TOP_PORT_DIR)/Vtb_top
	/usr/bin/time -f "run: %e s, %M kB" $(GLS_TOP_PORT_DIR)/Vtb_top +TEST=smoke +SEED=1 +verilator+rand+reset+2 \
	  +verilator+seed+1 2>&1 | tee $(GLS_TOP_PORT_DIR)/port.log | tail -6
	grep -q '^RESULT PASS' $(GLS_TOP_PORT_DIR)/port.log
