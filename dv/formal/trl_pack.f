trl_pkg.sv
trl_timing_if.sv
trl_desc_if.sv
trl_health_if.sv
trl_tmr_reg.sv
trl_pack_alloc.sv
trl_pack_frame.sv
trl_pack_lane.sv
trl_pack.sv
trl_formal_props.sv
trl_formal_pack.sv
