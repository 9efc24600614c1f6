// Packer checker, bound to trl_pack: descriptors in, lane frame out one crossing later, and every
// packet of the frame consistent with its descriptor (flags, kept latents are the top-ranked).
module trl_pack_checker
  import trl_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        locked_i,
    input logic       [ PHASE_BITS-1:0]                phase_i,
    input logic                                        desc_valid_i,
    input pkt_desc_t  [NUM_MODULES-1:0]                desc_i,
    input xing_meta_t                                  xmeta_i,
    input logic       [  NUM_LANES-1:0][LANE_BITS-1:0] lane_data_i,
    input logic                                        lane_sof_i,
    input logic                                        train_drop_i
);
  localparam int unsigned SOF_DELAY = 9;  // desc at (t+5, 1), frame from (t+6, 0)

  logic [SOF_DELAY-1:0] desc_sr_q;
  pkt_desc_t [NUM_MODULES-1:0] desc_q;  // latched at desc.valid
  logic [8:0] bc_q;  // of the latched descriptors
  logic train_q;
  pkt_desc_t [NUM_MODULES-1:0] frame_desc_q;  // descriptors of the frame on the lanes
  logic frame_done;
  logic frame_train;
  logic [NUM_MODULES-1:0] pkt_q;
  logic [NUM_MODULES-1:0] pkt_t;
  logic [NUM_MODULES-1:0] pkt_c;
  logic [NUM_MODULES-1:0] overloaded;
  logic [NUM_MODULES-1:0][NUM_LATENTS-1:0] presence;
  logic [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] latent;
  logic [NUM_MODULES-1:0] all_over;
  logic real_desc;  // a descriptor of aligned crossing >= 0 (earlier strobes send no frame)
  logic paused;

  assign real_desc = desc_valid_i && xmeta_i.valid;

  // Phase restart: the frame being sent is cut; from the new lock's descriptors of aligned
  // crossing 0 (5, 1) on, as after reset.
  trl_sva_relock #(
      .RESUME_XING (5),
      .RESUME_PHASE(1)
  ) u_relock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .locked_i(locked_i),
      .phase_i (phase_i),
      .paused_o(paused)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || paused) begin
      desc_sr_q <= '0;
      desc_q <= '0;
      bc_q <= '0;
      train_q <= 1'b0;
      frame_desc_q <= '0;
    end else begin
      desc_sr_q <= {desc_sr_q[SOF_DELAY-2:0], real_desc};
      if (real_desc) begin
        desc_q <= desc_i;
        bc_q <= xmeta_i.bc[8:0];
        train_q <= xmeta_i.train;
      end
      if (lane_sof_i) frame_desc_q <= desc_q;
    end
  end

  trl_desc_checker u_desc_chk (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .locked_i(locked_i),
      .phase_i (phase_i),
      .valid_i (desc_valid_i),
      .desc_i  (desc_i),
      .xmeta_valid_i(xmeta_i.valid)
  );

  trl_frame_checker u_frame_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (locked_i && !paused),
      .phase_i      (phase_i),
      .lane_data_i  (lane_data_i),
      .lane_sof_i   (lane_sof_i),
      .bc_exact_i   (1'b1),
      .bc_i         (bc_q),
      .bcr_i        (1'b1),
      .train_known_i(1'b1),
      .train_i      (train_q),
      .done_o       (frame_done),
      .train_o      (frame_train),
      .pkt_q_o      (pkt_q),
      .pkt_t_o      (pkt_t),
      .pkt_c_o      (pkt_c),
      .overloaded_o (overloaded),
      .presence_o   (presence),
      .latent_o     (latent)
  );

  // Packet m against its descriptor; bit m set on a difference.
  function automatic logic [NUM_MODULES-1:0] flag_bad(input pkt_desc_t [NUM_MODULES-1:0] desc,
                                                      input logic [NUM_MODULES-1:0] q,
                                                      input logic [NUM_MODULES-1:0] c);
    logic [NUM_MODULES-1:0] bad;
    for (int m = 0; m < NUM_MODULES; m++) begin
      bad[m] = (q[m] != desc[m].header_only) || (c[m] != desc[m].c_flag);
    end
    return bad;
  endfunction

  // Kept latents: a prefix of the ranking, their values, T exactly when one was dropped, and a
  // packet within the guarantee sent whole.
  function automatic logic [NUM_MODULES-1:0] keep_bad(
      input pkt_desc_t [NUM_MODULES-1:0] desc, input logic [NUM_MODULES-1:0] q,
      input logic [NUM_MODULES-1:0] t, input logic [NUM_MODULES-1:0][NUM_LATENTS-1:0] pres,
      input logic [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] lat);
    logic [NUM_MODULES-1:0] bad;
    int unsigned kept;
    bad = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (q[m]) continue;
      kept = $countones(pres[m]);
      if ((pres[m] & ~desc[m].present) != '0) bad[m] = 1'b1;
      if (t[m] != (pres[m] != desc[m].present)) bad[m] = 1'b1;
      if (32'(desc[m].len) <= GUARANTEE_BITS && t[m]) bad[m] = 1'b1;
      for (int n = 0; n < NUM_LATENTS; n++) begin
        if (!desc[m].present[n]) continue;
        if (pres[m][n] != (32'(desc[m].rank[n]) < kept)) bad[m] = 1'b1;
        if (pres[m][n] && lat[m][n] != desc[m].latent[n]) bad[m] = 1'b1;
      end
    end
    return bad;
  endfunction

  a_sof_after_desc :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) lane_sof_i == desc_sr_q[SOF_DELAY-1])
  else $error("lane_sof %0d, descriptor 9 cycles ago %0d", lane_sof_i, desc_sr_q[SOF_DELAY-1]);

  a_pkt_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) frame_done && !frame_train |-> flag_bad(
      frame_desc_q, pkt_q, pkt_c
  ) == '0)
  else
    $error("Q or C differs from the descriptor, modules %b", flag_bad(frame_desc_q, pkt_q, pkt_c));

  a_pkt_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) frame_done && !frame_train |-> keep_bad(
      frame_desc_q, pkt_q, pkt_t, presence, latent
  ) == '0)
  else
    $error(
        "kept latents are not the top-ranked ones, modules %b",
        keep_bad(
            frame_desc_q, pkt_q, pkt_t, presence, latent
        )
    );

  // ---------------------------------------------------------------- coverage
  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      all_over[m] = !desc_i[m].header_only && 32'(desc_i[m].len) > GUARANTEE_BITS;
    end
  end

  c_resync_all_over :
  cover property (@(posedge clk_i) disable iff (!rst_ni) real_desc && xmeta_i.resync && &all_over);
  c_test_train :
  cover property (@(posedge clk_i) disable iff (!rst_ni) real_desc && xmeta_i.test && xmeta_i.train);
  c_truncated_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_done && !frame_train && |pkt_t);
  c_all_overloaded_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_done && !frame_train && &overloaded);
  c_train_report_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      real_desc && xmeta_i.train && xmeta_i.report_corrected);
  c_train_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) train_drop_i);
endmodule
