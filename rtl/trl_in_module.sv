// One module's input path: input register, 16-crossing ring, aligned read, decode, pedestal,
// gain and requantization to 48 activations (S0 and S1). Phase control comes from trl_in.
module trl_in_module
  import trl_pkg::*;
#(
    localparam int unsigned BEAT_IDX_BITS = $clog2(NUM_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,
    input tmr_rst_t rst_tmr_ni,  // one per TMR copy
    // port beat
    input logic in_valid_i,
    input logic [BEAT_BITS-1:0] in_data_i,
    // shared phase control
    input logic wr_en_i,  // ring write of last cycle's beat
    input logic [SLOT_BITS-1:0] wr_slot_i,  // arrival crossing mod 16
    input logic [BEAT_IDX_BITS-1:0] wr_beat_i,
    input logic cut_en_i,  // a phase restart cuts the arrival after last cycle's beat
    input logic cut_first_i,  // that beat was beat 0
    input logic ring_clear_i,  // unlocked: every slot counts as not written
    input logic rd_en_i,  // ring read, phases 0..7
    input logic [SLOT_BITS-1:0] rd_slot_base_i,  // current crossing - 1, mod 16
    input logic [BEAT_IDX_BITS-1:0] rd_beat_i,
    input logic [BEAT_IDX_BITS-1:0] dec_beat_i,  // beat on the ring output
    input logic test_i,  // aligned crossing uses TEST_PATTERN
    input logic act_en_i,  // activation register load
    input logic [BEAT_IDX_BITS-1:0] act_beat_i,
    // configuration in force for the current crossing
    input logic [ALIGN_BITS-1:0] align_delay_i,
    input logic [SHIFT_BITS-1:0] shift_in_i,
    input logic [NUM_CELLS-1:0][PED_BITS-1:0] pedestal_i,
    input logic [NUM_CELLS-1:0][GAIN_BITS-1:0] gain_i,
    input logic [NUM_CELLS-1:0][CODE_BITS-1:0] test_pattern_i,
    // results
    output logic [NUM_CELLS-1:0][ACT_BITS-1:0] act_o,
    output logic frame_err_o,  // one cycle, arrival with a missing beat
    output logic mismatch_o
);
  localparam int unsigned RING_DEPTH = RING_SLOTS * NUM_BEATS;  // 128
  localparam int unsigned RING_ADDR_BITS = SLOT_BITS + BEAT_IDX_BITS;
  localparam int unsigned DIFF_BITS = VALUE_BITS + 1;  // sign of v - ped
  localparam int unsigned PROD_BITS = VALUE_BITS + GAIN_BITS;  // 30
  localparam int unsigned GAIN_FRAC_BITS = 9;  // gain 512 = 1.0, s = 9 + SHIFT_IN
  // (p + 2^(s-1)) >> s = ((p >> (s-1)) + 1) >> 1: shift by s-1 = 8 + SHIFT_IN first
  localparam int unsigned HALF_BITS = PROD_BITS - (GAIN_FRAC_BITS - 1);  // 22
  localparam int unsigned SAT_BITS = ACT_BITS + 1;  // half-units below the saturation limit
  localparam logic [BEAT_IDX_BITS-1:0] LAST_BEAT = BEAT_IDX_BITS'(NUM_BEATS - 1);

  // ---------------------------------------------------------------- S0: input register and ring write
  logic                 beat_valid_q;
  logic [BEAT_BITS-1:0] beat_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= in_valid_i;
    end
  end

  // A missing beat is stored as six zero codes.
  always_ff @(posedge clk_i) begin
    beat_data_q <= in_valid_i ? in_data_i : '0;
  end

  // Written-slot bits: a slot counts as written once its last beat is in, so an ALIGN_DELAY 15
  // read in the slot's own arrival crossing still sees the state before that crossing. Cleared
  // while unlocked: after a phase restart no slot of the old crossing count is read.
  logic [RING_SLOTS-1:0] written_d;
  logic [RING_SLOTS-1:0] written_q;
  logic                  written_en;
  logic                  written_mismatch;

  assign written_en = wr_en_i && (wr_beat_i == LAST_BEAT);
  assign written_d  = ring_clear_i ? '0 : written_q | (RING_SLOTS'(1) << wr_slot_i);

  trl_tmr_reg #(
      .WIDTH      (RING_SLOTS),
      .RESET_VALUE('0)
  ) u_written (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (written_en || ring_clear_i),
      .d_i       (written_d),
      .q_o       (written_q),
      .mismatch_o(written_mismatch)
  );

  // Missing-beat flag of the arrival crossing, restarted by beat 0. Judged with the last beat, or
  // with the last one seen of an arrival cut by a phase restart.
  logic first_beat;
  logic missing_d;
  logic missing_q;
  logic missing_mismatch;

  assign first_beat = cut_en_i ? cut_first_i : (wr_beat_i == '0);
  assign missing_d  = (first_beat ? 1'b0 : missing_q) | !beat_valid_q;

  trl_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_missing (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (wr_en_i || cut_en_i),
      .d_i       (missing_d),
      .q_o       (missing_q),
      .mismatch_o(missing_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_err_o <= 1'b0;
    end else begin
      frame_err_o <= (written_en || cut_en_i) && missing_d;
    end
  end

  assign mismatch_o = written_mismatch || missing_mismatch;

  // ---------------------------------------------------------------- S1: aligned read
  logic [     SLOT_BITS-1:0] rd_slot;
  logic [RING_ADDR_BITS-1:0] rd_addr;
  logic [RING_ADDR_BITS-1:0] wr_addr;
  logic [     BEAT_BITS-1:0] ring_data;
  logic                      rd_unwritten_q;  // slot never written: zero codes

  assign rd_slot = rd_slot_base_i - SLOT_BITS'(align_delay_i);
  assign rd_addr = {rd_slot, rd_beat_i};
  assign wr_addr = {wr_slot_i, wr_beat_i};

  trl_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(BEAT_BITS)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (wr_en_i),
      .waddr_i(wr_addr),
      .wdata_i(beat_data_q),
      .re_i   (rd_en_i),
      .raddr_i(rd_addr),
      .rdata_o(ring_data)
  );

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_unwritten_q <= !written_q[rd_slot];
    end
  end

  // ---------------------------------------------------------------- S1 stage 1: decode and pedestal
  logic [CODES_PER_BEAT-1:0][VALUE_BITS-1:0] diff_q;  // v - ped, meaningful when not negative
  logic [CODES_PER_BEAT-1:0]                 neg_q;  // v < ped: activation 0
  logic [CODES_PER_BEAT-1:0][ GAIN_BITS-1:0] gain_q;
  logic [    SHIFT_BITS-1:0]                 shift_q;

  for (genvar j = 0; j < CODES_PER_BEAT; j++) begin : g_dec
    logic [ CODE_BITS-1:0] ring_code;
    logic [ CODE_BITS-1:0] code;
    logic [VALUE_BITS-1:0] value;
    logic [  PED_BITS-1:0] ped;
    logic [ DIFF_BITS-1:0] diff;

    assign ring_code = rd_unwritten_q ? '0 : ring_data[CODE_BITS*j+:CODE_BITS];
    assign code = test_i ? test_pattern_i[CODES_PER_BEAT*dec_beat_i+j] : ring_code;
    assign value = decode_code(code);
    assign ped = pedestal_i[CODES_PER_BEAT*dec_beat_i+j];
    assign diff = {1'b0, value} - DIFF_BITS'(ped);

    always_ff @(posedge clk_i) begin
      diff_q[j] <= diff[VALUE_BITS-1:0];
      neg_q[j]  <= diff[DIFF_BITS-1];
      gain_q[j] <= gain_i[CODES_PER_BEAT*dec_beat_i+j];
    end
  end

  // SHIFT_IN travels with the beat: the tail of beat 7 runs after the phase-9 commit.
  always_ff @(posedge clk_i) begin
    shift_q <= shift_in_i;
  end

  // ---------------------------------------------------------------- S1 stage 2: gain
  logic [CODES_PER_BEAT-1:0][PROD_BITS-1:0] prod_q;
  logic [CODES_PER_BEAT-1:0]                prod_neg_q;
  logic [    SHIFT_BITS-1:0]                prod_shift_q;

  for (genvar j = 0; j < CODES_PER_BEAT; j++) begin : g_mul
    always_ff @(posedge clk_i) begin
      prod_q[j]     <= PROD_BITS'(diff_q[j]) * PROD_BITS'(gain_q[j]);
      prod_neg_q[j] <= neg_q[j];
    end
  end

  always_ff @(posedge clk_i) begin
    prod_shift_q <= shift_q;
  end

  // ---------------------------------------------------------------- S1 stage 3: round, shift, saturate
  logic [CODES_PER_BEAT-1:0][      ACT_BITS-1:0]               beat_act;
  logic [     NUM_BEATS-1:0][CODES_PER_BEAT-1:0][ACT_BITS-1:0] act_q;  // cell 6 b + j

  for (genvar j = 0; j < CODES_PER_BEAT; j++) begin : g_rnd
    logic [HALF_BITS-1:0] half;  // p >> (s - 1)
    logic [   SAT_BITS:0] rounded;  // low SAT_BITS bits of half, plus one
    logic                 saturate;

    assign half = prod_q[j][PROD_BITS-1:GAIN_FRAC_BITS-1] >> prod_shift_q;
    assign rounded = {1'b0, half[SAT_BITS-1:0]} + 1'b1;
    assign saturate = (|half[HALF_BITS-1:SAT_BITS]) || rounded[SAT_BITS];
    assign beat_act[j] = prod_neg_q[j] ? '0 : saturate ? '1 : rounded[SAT_BITS-1:1];
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NUM_BEATS; b++) begin
      if (act_en_i && (act_beat_i == BEAT_IDX_BITS'(b))) begin
        act_q[b] <= beat_act;
      end
    end
  end

  assign act_o = act_q;
endmodule
