// One module's input path: input register, 16-crossing ring, aligned read, decode, pedestal,
// gain and requantization to 48 activations (S0 and S1), on its own copy of the phase control.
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
    // phase control of the next cycle, decoded by trl_in, registered here
    input logic wr_en_i,  // write the beat arriving now
    input logic [SLOT_BITS-1:0] wr_slot_i,  // its arrival crossing mod 16
    input logic [BEAT_IDX_BITS-1:0] wr_beat_i,
    input logic cut_en_i,  // a phase restart cut the arrival of last cycle's beat
    input logic ring_clear_i,  // unlocked: every slot counts as not written
    input logic rd_en_i,  // ring read, phases 0..7
    input logic [SLOT_BITS-1:0] rd_slot_base_i,  // crossing - 1, mod 16
    input logic [BEAT_IDX_BITS-1:0] rd_beat_i,
    input logic dec_test_i,  // decode TEST_PATTERN: phase 0 (beat 0), and TEST frames' beats 1..7
    input logic act_en_i,  // activation register load
    input logic [BEAT_IDX_BITS-1:0] act_beat_i,
    input logic act_pattern_i,  // TEST frame: beat 0's activations from the phase-0 pattern pass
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

  // ---------------------------------------------------------------- copies of the phase control
  // Loaded every cycle from trl_in's decode of the next cycle, so the controls (lock, phase and
  // the event's TEST flag included) fan out inside this module only. A copy equals the control
  // decoded from its own cycle's (lock, phase, event) wherever the result is used; where not:
  //   (0, 1)     the ring-clear copy (decoded unlocked) writes the locking cycle's beat to slot 0,
  //              beat 0, as it does on every unlocked cycle: the unlocked cycle before cannot tell
  //              a strobe. Those earlier writes are overwritten here, and slot 0 reads as zero
  //              codes until its beat 7 is in at (0, 8). ring_clear clears bits already clear; no
  //              read, and the read, decode and loads of frame -1 differ: not sent (event not valid)
  //   unlocked   no activation load (the decode loads beat 7; (1, 0) reloads it before any
  //              hand-over); slot 0, beat 0 written and the missing flag restarted every cycle
  //   forced F   read, write, decode select and load as on the phase after the one before F (a
  //              jump shown as its own value: the phase due); the relock drops those frames and
  //              restarts the ring, where no slot counts as written until its eight beats are
  //              written again. The held beat's write loads the missing flag as the decode's cut
  //              does on F (first beat: its phase was 0).
  //   F + 1      cut_en counts the cut arrival from the flag, on the cycle the decode would; the
  //              ring-clear write to slot 0, beat 0 restarts the flag after that count is taken
  //   TEST       beat 0 is loaded from the pattern pass on phase 2, not from the ring on phase 3:
  //              act_o shows it a cycle early, on phase 3, between hand-overs (valid on phase 1)

  // Ring write, written bits and missing flag: control state, triplicated like the phase, as a
  // wrong write spoils a slot read in a later crossing and a wrong clear all sixteen.
  typedef struct packed {
    logic                     ring_clear;
    logic                     wr_en;
    logic [SLOT_BITS-1:0]     wr_slot;
    logic [BEAT_IDX_BITS-1:0] wr_beat;
    logic                     cut_en;
  } wr_ctl_t;

  localparam wr_ctl_t WR_CTL_RESET = '{ring_clear: 1'b1, default: '0};

  wr_ctl_t wr_ctl_d;
  wr_ctl_t wr_ctl_q;
  logic    wr_ctl_mismatch;
  logic    wr_en;

  assign wr_ctl_d = '{
          ring_clear: ring_clear_i,
          wr_en: wr_en_i,
          wr_slot: wr_slot_i,
          wr_beat: wr_beat_i,
          cut_en: cut_en_i
      };

  trl_tmr_reg #(
      .WIDTH      ($bits(wr_ctl_t)),
      .RESET_VALUE(WR_CTL_RESET)
  ) u_wr_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (wr_ctl_d),
      .q_o       (wr_ctl_q),
      .mismatch_o(wr_ctl_mismatch)
  );

  // While clearing, slot 0, beat 0 (trl_in's decode): the last such write is the locking beat's.
  assign wr_en = wr_ctl_q.wr_en || wr_ctl_q.ring_clear;

  // Read, decode select and load: datapath, one copy, as an upset misreads, misdecodes or misloads
  // one beat, which spoils one crossing's frame (a pattern load outside TEST is overwritten).
  // keep on the processes: flattened synthesis would otherwise merge the equal copies of all
  // modules into one (opt_merge), and the fan-out this removes would come back.
  logic                     rd_en_q;
  logic [    SLOT_BITS-1:0] rd_slot_base_q;
  logic [BEAT_IDX_BITS-1:0] rd_beat_q;
  logic [BEAT_IDX_BITS-1:0] dec_beat_q;  // beat on the ring output: the one read last cycle
  logic                     dec_test_q;
  logic                     act_en_q;
  logic [BEAT_IDX_BITS-1:0] act_beat_q;
  logic                     act_pattern_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_en_q       <= 1'b0;
      act_en_q      <= 1'b0;
      act_pattern_q <= 1'b0;
    end else begin
      rd_en_q       <= rd_en_i;
      act_en_q      <= act_en_i;
      act_pattern_q <= act_pattern_i;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    rd_slot_base_q <= rd_slot_base_i;
    rd_beat_q      <= rd_beat_i;
    dec_beat_q     <= rd_beat_q;
    dec_test_q     <= dec_test_i;
    act_beat_q     <= act_beat_i;
  end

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

  assign written_en = wr_en && (wr_ctl_q.wr_beat == LAST_BEAT);
  assign written_d  = wr_ctl_q.ring_clear ? '0 : written_q | (RING_SLOTS'(1) << wr_ctl_q.wr_slot);

  trl_tmr_reg #(
      .WIDTH      (RING_SLOTS),
      .RESET_VALUE('0)
  ) u_written (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (written_en || wr_ctl_q.ring_clear),
      .d_i       (written_d),
      .q_o       (written_q),
      .mismatch_o(written_mismatch)
  );

  // Missing-beat flag of the arrival crossing, restarted by beat 0, judged with the last beat, or
  // on the cycle after a phase restart cut the arrival (its last beat seen was written on F).
  logic missing_d;
  logic missing_q;
  logic missing_mismatch;
  logic frame_err_q;

  assign missing_d = ((wr_ctl_q.wr_beat == '0) ? 1'b0 : missing_q) | !beat_valid_q;

  trl_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_missing (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (wr_en),
      .d_i       (missing_d),
      .q_o       (missing_q),
      .mismatch_o(missing_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_err_q <= 1'b0;
    end else begin
      frame_err_q <= written_en && missing_d;
    end
  end

  // A cut after beat 7 counts through both terms, in one cycle.
  assign frame_err_o = frame_err_q || (wr_ctl_q.cut_en && missing_q);

  assign mismatch_o  = wr_ctl_mismatch || written_mismatch || missing_mismatch;

  // ---------------------------------------------------------------- S1: aligned read
  logic [     SLOT_BITS-1:0] rd_slot;
  logic [RING_ADDR_BITS-1:0] rd_addr;
  logic [RING_ADDR_BITS-1:0] wr_addr;
  logic [     BEAT_BITS-1:0] ring_data;
  logic                      rd_unwritten_q;  // slot never written: zero codes

  assign rd_slot = rd_slot_base_q - SLOT_BITS'(align_delay_i);
  assign rd_addr = {rd_slot, rd_beat_q};
  assign wr_addr = {wr_ctl_q.wr_slot, wr_ctl_q.wr_beat};

  trl_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(BEAT_BITS)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (wr_en),
      .waddr_i(wr_addr),
      .wdata_i(beat_data_q),
      .re_i   (rd_en_q),
      .raddr_i(rd_addr),
      .rdata_o(ring_data)
  );

  always_ff @(posedge clk_i) begin
    if (rd_en_q) begin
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
    assign code = dec_test_q ? test_pattern_i[CODES_PER_BEAT*dec_beat_q+j] : ring_code;
    assign value = decode_code(code);
    assign ped = pedestal_i[CODES_PER_BEAT*dec_beat_q+j];
    assign diff = {1'b0, value} - DIFF_BITS'(ped);

    always_ff @(posedge clk_i) begin
      diff_q[j] <= diff[VALUE_BITS-1:0];
      neg_q[j]  <= diff[DIFF_BITS-1];
      gain_q[j] <= gain_i[CODES_PER_BEAT*dec_beat_q+j];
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
      if (act_en_q && (act_beat_q == BEAT_IDX_BITS'(b))) begin
        act_q[b] <= beat_act;
      end
    end
    if (act_pattern_q) begin
      act_q[0] <= beat_act;
    end
  end

  assign act_o = act_q;
endmodule
