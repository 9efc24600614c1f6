// Bind of the packer's formal-proof properties (trl_formal_props.sv), so the top bench and the
// trl_pack unit bench check what SymbiYosys proves at N = 3.

bind trl_pack trl_formal_pack_props #(
    // D_m width of the build (Packer, deficit table)
    .DEFICIT_BITS((trl_pkg::NUM_MODULES == 12) ? 20 : (trl_pkg::NUM_MODULES == 4) ? 7 : 6)
) u_formal_pack (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .locked_i     (timing.locked),
    .phase_i      (timing.phase),
    .desc_valid_i (desc.valid),
    .desc_i       (desc.desc),
    .xmeta_i      (desc.xmeta),
    .lane_data_i  (lane_data_o),
    .lane_sof_i   (lane_sof_o),
    .deficit_c0_i (u_alloc.u_deficit.copy_q[0]),
    .deficit_c1_i (u_alloc.u_deficit.copy_q[1]),
    .deficit_c2_i (u_alloc.u_deficit.copy_q[2]),
    .start_c0_i   (u_alloc.u_start.copy_q[0]),
    .start_c1_i   (u_alloc.u_start.copy_q[1]),
    .start_c2_i   (u_alloc.u_start.copy_q[2]),
    .sof_ok_o     (),
    .frame_check_o(),
    .train_check_o(),
    .fit_ok_o     (),
    .min_ok_o     (),
    .once_ok_o    (),
    .cap_ok_o     (),
    .train_ok_o   (),
    .deficit_ok_o (),
    .start_ok_o   ()
);

bind trl_pack trl_formal_pack_stage_props u_formal_pack_stage (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .locked_i       (timing.locked),
    .phase_i        (timing.phase),
    .desc_valid_i   (desc.valid),
    .desc_i         (desc.desc),
    .xmeta_i        (desc.xmeta),
    .overloaded_i   (overloaded),
    .want_i         (want),
    .grant_i        (grant),
    .offset_i       (offset),
    .total_i        (total),
    .packet_i       (packet),
    .lane_data_i    (lane_data_o),
    .lane_sof_i     (lane_sof_o),
    .pick_module_i  ('0),  // the sims check whole packets (content_ok)
    .pick_slot_i    ('0),
    .alloc_ok_o     (),
    .alloc_hold_ok_o(),
    .content_ok_o   (),
    .chain_ok_o     (),
    .slice_ok_o     (),
    .offsets_ok_o   (),
    .guarantee_ok_o (),
    .frame_hold_ok_o(),
    .lane_ok_o      ()
);
