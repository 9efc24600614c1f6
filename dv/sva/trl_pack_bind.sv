// Binds of the packer's own assertions, read by the top-level bench and the packer unit bench.
// The frame checker is bound through trl_pack, which holds the frame's valid and descriptors.

bind trl_pack trl_pack_sva u_pack_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .phase_i     (timing.phase),
    .ph_i        (ph),
    .desc_valid_i(desc.valid)
);

bind trl_pack trl_pack_frame_sva u_frame_sva (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .ph_i    (ph),
    .valid_i (cap_flags_q.valid),
    .desc_i  (cap_desc_q),
    .kept_i  (u_frame.kept_q),
    .trunc_i (u_frame.trunc_q),
    .len_d_i (u_frame.len_d),
    .offset_i(u_frame.offset_q),
    .total_i (u_frame.total_q),
    .packet_i(u_frame.packet_q)
);

bind trl_pack_lane trl_pack_lane_sva u_lane_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .send_valid_i(send_valid_q),
    .sel_a_i     (sel_a_q),
    .sel_b_i     (sel_b_q)
);

bind trl_pack_alloc trl_pack_alloc_sva #(
    .DEFICIT_BITS(DEFICIT_BITS),
    .QUANTA_BITS (QUANTA_BITS),
    .ORDER_BITS  (ORDER_BITS)
) u_alloc_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ph_i           (ph_i),
    .valid_i        (valid_i),
    .state_en_i     (|deficit_en),
    .deficit_q_i    (deficit_q),
    .deficit_d_i    (deficit_d),
    .full_grant_i   (full_grant_q),
    .win_i          (win),
    .wanting_i      (wanting_q),
    .wanting_count_i(wanting_count),
    .spare_i        (spare_q),
    .quanta_i       (quanta_q)
);
