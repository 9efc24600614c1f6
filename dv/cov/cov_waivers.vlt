`verilator_config
// Coverage exclusions of rtl/, each with its reason; read before the sources by the instrumented
// builds (TB_COV_FLAGS in dv/tb/tb.mk). Line ranges are those of the functions named.

// Constant functions: called only from localparams or with a generate index, so evaluated at
// elaboration; no simulation executes their bodies.
coverage_off -file "*rtl/trl_mac_l1.sv" -lines 37-51      // map_cell
coverage_off -file "*rtl/trl_mac_l2.sv" -lines 43-49      // mac_used, mac_neuron
coverage_off -file "*rtl/trl_mac_l2.sv" -lines 56-75      // lane_hi_rows, neuron_first_lane, neuron_lane_count, neuron_starts_mid_lane
coverage_off -file "*rtl/trl_pack_alloc.sv" -lines 43-60  // lcm_upto
coverage_off -file "*rtl/trl_pack_alloc.sv" -lines 74-99  // share_table, div6_exact
coverage_off -file "*rtl/trl_health.sv" -lines 25-42      // cnt_addr
coverage_off -file "*rtl/trl_ctx_check.sv" -lines 34-59   // crc_step, crc_data_mask, crc_state_column
coverage_off -file "*rtl/trl_ctx_check.sv" -lines 76-114  // range_zero_masks

// Deficit saturation: the Packer section's bound |D_m| <= (N - 1) S / 2 keeps every sum inside
// the deficit's range, so neither clamp is reached (proved for the formal build, pack_deficit).
coverage_off -file "*rtl/trl_pack_alloc.sv" -lines 387-390
