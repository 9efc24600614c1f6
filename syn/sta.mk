# Extra target run inside the flow's make environment: slow-corner timing of the synthesized netlist.
.PHONY: trl-sta
trl-sta:
	$(OPENROAD_CMD) $(TRL_SYN_DIR)/sta.tcl 2>&1 | tee $(REPORTS_DIR)/timing_wc.txt
