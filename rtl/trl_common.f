// Shared sources of every build, in compile order. Paths are relative to the repository root.
rtl/trl_pkg.sv
rtl/trl_timing_if.sv
rtl/trl_cfg_if.sv
rtl/trl_act_if.sv
rtl/trl_lat_if.sv
rtl/trl_desc_if.sv
rtl/trl_ctx_stream_if.sv
rtl/trl_ctx_acc_if.sv
rtl/trl_reg_if.sv
rtl/trl_health_if.sv
rtl/trl_tmr_reg.sv
rtl/trl_rst_sync.sv
rtl/trl_rst_vote.sv
rtl/trl_sync2.sv
rtl/trl_ram_1r1w.sv
