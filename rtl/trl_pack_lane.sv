// Lane frame output (stage S6): per cycle, the NUM_LANES words of the next phase are located
// among the packets (offset compare) and then cut from at most two packets; training and idle fill.
module trl_pack_lane
  import trl_pkg::*;
#(
    localparam int unsigned OFFSET_BITS = $clog2(LINK_BITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CYCLES_PER_XING-1:0] ph_i,  // ph_i[k]: locked and phase k, 0 on a forced phase
    input logic [PHASE_BITS-1:0] phase_i,  // for the word locate copies only
    input logic frame_valid_i,  // captured on phase 1
    input logic frame_train_i,
    input logic [NUM_MODULES-1:0][OFFSET_BITS-1:0] offset_i,  // phase 8 .. next 7
    input logic [OFFSET_BITS-1:0] total_i,
    input logic [NUM_MODULES-1:0][MAX_PKT_BITS-1:0] packet_i,  // phase 9 .. next 8
    output logic [NUM_LANES-1:0][LANE_BITS-1:0] lane_data_o,
    output logic lane_sof_o,
    output logic train_drop_o
);
  localparam int unsigned PH_SEND = 8;  // send flags of the next frame, with its packets
  localparam int unsigned PH_FIRST = CYCLES_PER_XING - 1;  // builds word set 0 of a frame
  localparam int unsigned LOCATE_AHEAD = 2;  // locate on phase p for output on p + 2
  localparam int unsigned WORD_IDX_BITS = $clog2(LINK_WORDS + 1);
  localparam int unsigned WORD_SHIFT = $clog2(LANE_BITS);
  localparam int unsigned DEPTH_BITS = $clog2(MAX_PKT_BITS + 1);  // 1 .. MAX_PKT_BITS

  // ---------------------------------------------------------------- locate
  // Word w covers frame bits 16w .. 16w+15. Packet A holds bit 16w (d = 16w - offset_A); packet B
  // starts inside the word (e = offset_B - 16w, 1..15). Every packet is at least 16 bits, so a
  // word touches at most these two.
  //
  // Each lane registers its own word index, loaded with the next cycle's, so the phase nets end in
  // these flops and not in the lanes' offset compares. Single copies (datapath): an upset
  // misplaces one word of one frame, and the copy reloads every cycle. A copy differs from the
  // decode of its own cycle only after an unlocked cycle, where it locates for phase 1 (the first
  // locked phase) whatever comes, and on a forced phase (the phase due); the send flags are clear
  // or cut (ph_i is 0) on those cycles, so no word they locate is sent.
  logic [PHASE_BITS-1:0] next_phase;  // unlocked (0): 1; forced: 0, unlocked
  logic [PHASE_BITS-1:0] next_locate_phase;
  logic [NUM_LANES-1:0][WORD_IDX_BITS-1:0] word_q;  // per lane (keep: synthesis merges equal flops)
  logic [NUM_LANES-1:0][NUM_MODULES-1:0] sel_a_d;
  logic [NUM_LANES-1:0][NUM_MODULES-1:0] sel_b_d;
  logic [NUM_LANES-1:0][DEPTH_BITS-1:0] cut_a_d;  // MAX_PKT_BITS - d
  logic [NUM_LANES-1:0][WORD_SHIFT-1:0] lead_b_d;
  logic [NUM_LANES-1:0][NUM_MODULES-1:0] sel_a_q;
  logic [NUM_LANES-1:0][NUM_MODULES-1:0] sel_b_q;
  logic [NUM_LANES-1:0][DEPTH_BITS-1:0] cut_a_q;
  logic [NUM_LANES-1:0][WORD_SHIFT-1:0] lead_b_q;

  assign next_phase = (phase_i >= PHASE_BITS'(CYCLES_PER_XING - 1)) ? '0 : phase_i + PHASE_BITS'(1);
  assign next_locate_phase = (next_phase >= PHASE_BITS'(CYCLES_PER_XING - LOCATE_AHEAD)) ?
      next_phase - PHASE_BITS'(CYCLES_PER_XING - LOCATE_AHEAD) : next_phase + PHASE_BITS'(LOCATE_AHEAD);

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      word_q[l] <= WORD_IDX_BITS'(next_locate_phase) * WORD_IDX_BITS'(NUM_LANES) + WORD_IDX_BITS'(l);
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [WORD_IDX_BITS-1:0] word;
      logic [  OFFSET_BITS-1:0] word_pos;
      logic [    NUM_MODULES:0] started;  // packet m starts at or before bit 16w
      logic [  OFFSET_BITS-1:0] offset_a;
      word = word_q[l];
      word_pos = OFFSET_BITS'(word) << WORD_SHIFT;
      for (int m = 0; m < NUM_MODULES; m++) begin
        started[m] = offset_i[m] <= word_pos;
      end
      started[NUM_MODULES] = 1'b0;
      offset_a = '0;
      lead_b_d[l] = '0;
      for (int m = 0; m < NUM_MODULES; m++) begin
        sel_a_d[l][m] = started[m] && !started[m+1] && word_pos < total_i;
        sel_b_d[l][m] = offset_i[m][OFFSET_BITS-1:WORD_SHIFT] == (OFFSET_BITS - WORD_SHIFT)'(word) &&
            offset_i[m][WORD_SHIFT-1:0] != '0;
        offset_a = offset_a | (sel_a_d[l][m] ? offset_i[m] : '0);
        lead_b_d[l] = lead_b_d[l] | (sel_b_d[l][m] ? offset_i[m][WORD_SHIFT-1:0] : '0);
      end
      cut_a_d[l] = DEPTH_BITS'(OFFSET_BITS'(MAX_PKT_BITS) - (word_pos - offset_a));
    end
  end

  always_ff @(posedge clk_i) begin
    sel_a_q  <= sel_a_d;
    sel_b_q  <= sel_b_d;
    cut_a_q  <= cut_a_d;
    lead_b_q <= lead_b_d;
  end

  // ---------------------------------------------------------------- cut and send
  logic                                send_valid_q;
  logic                                send_train_q;
  logic [NUM_LANES-1:0][LANE_BITS-1:0] word_d;
  logic [NUM_LANES-1:0][LANE_BITS-1:0] lane_data_q;
  logic                                lane_sof_q;
  logic                                train_drop_q;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [MAX_PKT_BITS-1:0] packet_a;
      logic [LANE_BITS-1:0]    head_b;
      packet_a = '0;
      head_b   = '0;
      for (int m = 0; m < NUM_MODULES; m++) begin
        packet_a = packet_a | (sel_a_q[l][m] ? packet_i[m] : '0);
        head_b   = head_b | (sel_b_q[l][m] ? packet_i[m][MAX_PKT_BITS-1-:LANE_BITS] : '0);
      end
      // packet bit d at word bit 15; bits past a packet's length are zero, so the parts OR
      word_d[l] = LANE_BITS'({packet_a, LANE_BITS'(0)} >> cut_a_q[l]) | (head_b >> lead_b_q[l]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
      send_train_q <= 1'b0;
      lane_data_q  <= '0;
      lane_sof_q   <= 1'b0;
      train_drop_q <= 1'b0;
    end else begin
      // No phase enable: unlocked or a forced phase; the frame being sent is cut.
      if (ph_i[PH_SEND] || (ph_i == '0)) begin
        send_valid_q <= frame_valid_i && (ph_i != '0);
        send_train_q <= frame_train_i;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!send_valid_q) begin
          lane_data_q[l] <= '0;
        end else if (send_train_q) begin
          lane_data_q[l] <= TRAIN_WORD;
        end else begin
          lane_data_q[l] <= word_d[l];
        end
      end
      lane_sof_q   <= ph_i[PH_FIRST] && send_valid_q;
      train_drop_q <= ph_i[PH_FIRST] && send_valid_q && send_train_q;  // one per frame
    end
  end

  assign lane_data_o  = lane_data_q;
  assign lane_sof_o   = lane_sof_q;
  assign train_drop_o = train_drop_q;
endmodule
