// Packet descriptor checker on trl_desc_if: valid on phase 1 once per crossing, and every
// descriptor consistent (count, length, ranks a value-descending order of the present latents).
// Strobes before aligned crossing 0 carry xmeta.valid = 0 and are not checked for content.
module trl_desc_checker
  import trl_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        locked_i,
    input logic      [ PHASE_BITS-1:0] phase_i,
    input logic                        valid_i,
    input pkt_desc_t [NUM_MODULES-1:0] desc_i,
    input logic                        xmeta_valid_i
);
  localparam int unsigned DESC_PHASE = 1;

  // Bit m set when module m's descriptor is inconsistent, one vector per rule.
  function automatic logic [NUM_MODULES-1:0] count_bad(input pkt_desc_t [NUM_MODULES-1:0] desc);
    logic [NUM_MODULES-1:0] bad;
    bad = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (32'(desc[m].count) != 32'($countones(desc[m].present))) bad[m] = 1'b1;
    end
    return bad;
  endfunction

  function automatic logic [NUM_MODULES-1:0] len_bad(input pkt_desc_t [NUM_MODULES-1:0] desc);
    logic [NUM_MODULES-1:0] bad;
    int unsigned want;
    bad = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      want = desc[m].header_only ? HDR_BITS : BASE_PKT_BITS + LATENT_BITS * 32'(desc[m].count);
      if (32'(desc[m].len) != want) bad[m] = 1'b1;
    end
    return bad;
  endfunction

  // Present latent n outranks present latent j when larger, or equal with the lower index.
  function automatic logic [NUM_MODULES-1:0] rank_bad(input pkt_desc_t [NUM_MODULES-1:0] desc);
    logic [NUM_MODULES-1:0] bad;
    logic                   outranks;
    bad = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      for (int n = 0; n < NUM_LATENTS; n++) begin
        if (!desc[m].present[n]) continue;
        if (desc[m].rank[n] >= desc[m].count) bad[m] = 1'b1;
        for (int j = 0; j < NUM_LATENTS; j++) begin
          if (j == n || !desc[m].present[j]) continue;
          outranks = (desc[m].latent[n] > desc[m].latent[j]) ||
              (desc[m].latent[n] == desc[m].latent[j] && n < j);
          if (outranks != (desc[m].rank[n] < desc[m].rank[j])) bad[m] = 1'b1;
        end
      end
    end
    return bad;
  endfunction

  logic running_q;  // first strobe seen: one per crossing from now on
  logic frames_q;  // first descriptor of aligned crossing 0 seen
  logic real_desc;
  logic paused;

  assign real_desc = valid_i && xmeta_valid_i;

  // Phase restart: from the new lock's descriptors of aligned crossing 0 (5, 1) on, as after reset.
  trl_sva_relock #(
      .RESUME_XING (5),
      .RESUME_PHASE(DESC_PHASE)
  ) u_relock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .locked_i(locked_i),
      .phase_i (phase_i),
      .paused_o(paused)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || paused) begin
      running_q <= 1'b0;
      frames_q  <= 1'b0;
    end else begin
      if (valid_i) running_q <= 1'b1;
      if (real_desc) frames_q <= 1'b1;
    end
  end

  a_desc_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused)
      valid_i |-> locked_i && phase_i == PHASE_BITS'(DESC_PHASE))
  else $error("desc.valid on phase %0d, locked %0d", phase_i, locked_i);

  a_desc_every_xing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused)
      running_q && phase_i == PHASE_BITS'(DESC_PHASE) |-> valid_i)
  else $error("desc.valid missing in a crossing");

  a_desc_xmeta :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) frames_q && valid_i |-> xmeta_valid_i)
  else $error("descriptor with xmeta.valid low after aligned crossing 0");

  a_desc_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) real_desc |-> count_bad(desc_i) == '0)
  else $error("count != popcount(present), modules %b", count_bad(desc_i));

  a_desc_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) real_desc |-> len_bad(desc_i) == '0)
  else $error("len != 16 / 28 + 6 count, modules %b", len_bad(desc_i));

  a_desc_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) real_desc |-> rank_bad(desc_i) == '0)
  else $error("ranks not value-descending over the present latents, modules %b", rank_bad(desc_i));
endmodule
