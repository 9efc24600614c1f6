// Lane frame checker: collects one frame over phases 0..9 and walks its packets (order, lengths,
// flags, zero fill, work conservation and max-min fairness of the packer, BC field).
// Instanced by the top and packer checkers; the fields of every packet are given to the parent.
module trl_frame_checker
  import trl_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 active_i,       // lock and reset settled
    input logic [PHASE_BITS-1:0]                phase_i,        // phase of the words on the lanes
    input logic [ NUM_LANES-1:0][LANE_BITS-1:0] lane_data_i,
    input logic                                 lane_sof_i,
    // sampled with lane_sof_i
    input logic                                 bc_exact_i,     // compare BC with bc_i
    input logic [           8:0]                bc_i,           // BC[8:0], the header field
    input logic                                 bcr_i,          // BCR on this frame's crossing
    input logic                                 train_known_i,  // compare the training state
    input logic                                 train_i,

    output logic                                                     done_o,        // fields valid
    output logic                                                     train_o,
    output logic [NUM_MODULES-1:0]                                   pkt_q_o,
    output logic [NUM_MODULES-1:0]                                   pkt_t_o,
    output logic [NUM_MODULES-1:0]                                   pkt_c_o,
    output logic [NUM_MODULES-1:0]                                   overloaded_o,
    output logic [NUM_MODULES-1:0][NUM_LATENTS-1:0]                  presence_o,
    output logic [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] latent_o       // by index
);
  localparam int unsigned BC_FIELD_BITS = 9;
  localparam int unsigned LAST_PHASE = CYCLES_PER_XING - 1;

  typedef struct packed {
    logic order_ok;  // module ids 0..N-1
    logic fit_ok;  // sum of lengths <= C
    logic tq_ok;  // T never with Q
    logic tmin_ok;  // T only with >= K latents
    logic zero_ok;  // zero fill after the packets
    logic bc_same;  // one BC in all headers
    logic slack_ok;  // T only if < 6 bits left
    logic fair_ok;  // grants above K differ <= 1
    logic [BC_FIELD_BITS-1:0] bc;
    logic [NUM_MODULES-1:0] q;
    logic [NUM_MODULES-1:0] t;
    logic [NUM_MODULES-1:0] c;
    logic [NUM_MODULES-1:0] overloaded;
    logic [NUM_MODULES-1:0][NUM_LATENTS-1:0] presence;
    logic [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] latent;
  } walk_t;

  // Frame bit 0 is the MSB of the flat vector: word 0 on top, word bit 15 first.
  function automatic walk_t walk(input logic [LINK_BITS-1:0] flat);
    walk_t res;
    int unsigned ptr;
    int unsigned n;
    int unsigned grant;
    int unsigned grant_t_min;
    int unsigned grant_t_max;
    int unsigned grant_whole_max;
    logic [HDR_BITS-1:0] hdr;
    logic [MAP_BITS-1:0] pres;
    logic any_t;
    res = '0;
    res.order_ok = 1'b1;
    res.fit_ok = 1'b1;
    res.tq_ok = 1'b1;
    res.tmin_ok = 1'b1;
    res.bc_same = 1'b1;
    res.fair_ok = 1'b1;
    ptr = 0;
    any_t = 1'b0;
    grant_t_min = NUM_LATENTS;
    grant_t_max = 0;
    grant_whole_max = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (ptr + HDR_BITS > LINK_BITS) begin
        res.fit_ok = 1'b0;
        break;
      end
      hdr = flat[LINK_BITS-1-ptr-:HDR_BITS];
      ptr += HDR_BITS;
      if (hdr[15:12] != MOD_BITS'(m)) res.order_ok = 1'b0;
      if (m == 0) res.bc = hdr[11:3];
      else if (hdr[11:3] != res.bc) res.bc_same = 1'b0;
      res.t[m] = hdr[2];
      res.q[m] = hdr[1];
      res.c[m] = hdr[0];
      if (hdr[1]) begin
        if (hdr[2]) res.tq_ok = 1'b0;
        continue;
      end
      if (ptr + MAP_BITS > LINK_BITS) begin
        res.fit_ok = 1'b0;
        break;
      end
      pres = flat[LINK_BITS-1-ptr-:MAP_BITS];
      ptr += MAP_BITS;
      n = 0;
      // presence bit j is latent j; kept latents follow in ascending index order
      for (int j = 0; j < NUM_LATENTS; j++) begin
        res.presence[m][j] = pres[j];
        if (pres[j]) begin
          if (ptr + LATENT_BITS > LINK_BITS) begin
            res.fit_ok = 1'b0;
          end else begin
            res.latent[m][j] = flat[LINK_BITS-1-ptr-:LATENT_BITS];
            ptr += LATENT_BITS;
          end
          n++;
        end
      end
      if (!res.fit_ok) break;
      res.overloaded[m] = hdr[2] || (BASE_PKT_BITS + LATENT_BITS * n > GUARANTEE_BITS);
      grant = (n > KEEP_MIN) ? n - KEEP_MIN : 0;
      if (hdr[2]) begin
        any_t = 1'b1;
        if (n < KEEP_MIN) res.tmin_ok = 1'b0;
        if (grant < grant_t_min) grant_t_min = grant;
        if (grant > grant_t_max) grant_t_max = grant;
      end else if (res.overloaded[m] && grant > grant_whole_max) begin
        grant_whole_max = grant;
      end
    end
    if (res.fit_ok) begin
      res.zero_ok  = ((flat << ptr) == '0);
      res.slack_ok = !any_t || (LINK_BITS - ptr < LATENT_BITS);
    end
    // Full rounds give every wanting module the level l, the partial round one more at most: a
    // truncated module has l or l + 1, a module served whole above K at most l + 1.
    if (any_t) begin
      res.fair_ok = (grant_t_max <= grant_t_min + 1) && (grant_whole_max <= grant_t_min + 1);
    end
    return res;
  endfunction

  logic  [   LINK_WORDS-1:0][LANE_BITS-1:0] words_q;  // word 0 at the top
  logic                                     collect_q;
  logic                                     done_q;
  logic                                     bc_exact_q;
  logic  [BC_FIELD_BITS-1:0]                bc_q;
  logic                                     bcr_q;
  logic                                     train_known_q;
  logic                                     train_q;
  logic                                     prev_valid_q;
  logic  [BC_FIELD_BITS-1:0]                prev_bc_q;
  logic                                     is_train;
  logic                                     all_train;
  walk_t                                    res;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !active_i) begin
      collect_q <= 1'b0;
      done_q <= 1'b0;
      words_q <= '0;
      bc_exact_q <= 1'b0;
      bc_q <= '0;
      bcr_q <= 1'b0;
      train_known_q <= 1'b0;
      train_q <= 1'b0;
    end else begin
      done_q <= collect_q && (phase_i == PHASE_BITS'(LAST_PHASE));
      if (lane_sof_i) begin
        collect_q <= 1'b1;
        bc_exact_q <= bc_exact_i;
        bc_q <= bc_i;
        bcr_q <= bcr_i;
        train_known_q <= train_known_i;
        train_q <= train_i;
      end else if (phase_i == PHASE_BITS'(LAST_PHASE)) begin
        collect_q <= 1'b0;
      end
      if (lane_sof_i || collect_q) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          words_q[LINK_WORDS-1-(int'(phase_i)*NUM_LANES+l)] <= lane_data_i[l];
        end
      end
    end
  end

  // Word 0 of a packet frame starts with module 0, so 0xC35A there can only be training.
  assign is_train = (words_q[LINK_WORDS-1] == TRAIN_WORD);
  always_comb begin
    all_train = 1'b1;
    for (int w = 0; w < LINK_WORDS; w++) begin
      if (words_q[w] != TRAIN_WORD) all_train = 1'b0;
    end
  end
  // The walk on the done cycle only, not on every word: each use of its fields is gated by done_q.
  always_comb begin
    res = '0;
    if (done_q) res = walk(words_q);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !active_i) begin
      prev_valid_q <= 1'b0;
      prev_bc_q <= '0;
    end else if (done_q) begin
      prev_valid_q <= !is_train;
      prev_bc_q <= res.bc;
    end
  end

  assign done_o = done_q;
  assign train_o = is_train;
  assign pkt_q_o = res.q;
  assign pkt_t_o = res.t;
  assign pkt_c_o = res.c;
  assign overloaded_o = res.overloaded;
  assign presence_o = res.presence;
  assign latent_o = res.latent;

  // A frame starts on phase 0 only, one per crossing.
  a_sof_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i) lane_sof_i |-> phase_i == 0)
  else $error("lane_sof on phase %0d", phase_i);

  a_train_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i) done_q && is_train |-> all_train)
  else $error("training frame with a word other than 0x%h", TRAIN_WORD);

  a_train_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i)
      done_q && train_known_q |-> is_train == train_q)
  else $error("training frame %0d, expected %0d", is_train, train_q);

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i) done_q && !is_train |-> res.order_ok)
  else $error("packets not in module order 0..N-1");

  a_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i) done_q && !is_train |-> res.fit_ok)
  else $error("packets longer than the link capacity");

  a_t_with_q :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i) done_q && !is_train |-> res.tq_ok)
  else $error("T set together with Q, q=%b t=%b", res.q, res.t);

  a_t_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i) done_q && !is_train |-> res.tmin_ok)
  else $error("truncated packet with fewer than K latents");

  a_zero_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i)
      done_q && !is_train && res.fit_ok |-> res.zero_ok)
  else $error("frame not zero after the last packet");

  a_slack :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i)
      done_q && !is_train && res.fit_ok |-> res.slack_ok)
  else $error("packet truncated while a latent still fits");

  a_fair :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i)
      done_q && !is_train && res.fit_ok |-> res.fair_ok)
  else $error("grants of overloaded modules differ by more than one");

  a_bc_same :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i) done_q && !is_train |-> res.bc_same)
  else $error("packets of one frame carry different BC fields");

  a_bc_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i)
      done_q && !is_train && bc_exact_q |-> res.bc == bc_q)
  else $error("BC field 0x%h, expected 0x%h", res.bc, bc_q);

  // Next BC is the previous one plus one, or 0 at the orbit wrap, or anything on a BCR.
  a_bc_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i)
      done_q && !is_train && prev_valid_q && !bcr_q
      |-> res.bc == prev_bc_q + 1'b1 || res.bc == '0)
  else $error("BC field 0x%h after 0x%h without BCR", res.bc, prev_bc_q);
endmodule
