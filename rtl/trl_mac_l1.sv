// Layer 1 of one module in trl_mac: 64 lanes, one per output i = 16 f + 4 oy + ox, tap r on row r.
// Datapath only (no reset): every register is reloaded in each crossing by the fixed schedule.
module trl_mac_l1
  import trl_pkg::*;
(
    input  logic                                     clk_i,
    input  logic [CYCLES_PER_XING-1:0]               next_phase_i,   // one-hot, from trl_mac
    input  logic                                     valid_next_i,   // act.valid of the next cycle
    input  logic [      NUM_CELLS-1:0][ACT_BITS-1:0] act_i,
    /* verilator lint_off UNUSEDSIGNAL */  // slot 4 and bits [31:30] carry no layer-1 weight
    input  logic [      DATA_BITS-1:0]               weight_word_i,  // layer-1 view, word 0
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      DATA_BITS-1:0]               param_word_i,   // layer-1 view, parameter word
    output logic [     L1_OUTPUTS-1:0][ACT_BITS-1:0] out_o           // held (t+3,5)..(t+4,4)
);
  // Schedule of frame t, cycle (crossing, phase); row r is on the stream at phase (r + 2) mod 10:
  //   (t+2,1)              map captured
  //   (t+2,2)..(t+3,0)     product of tap r = row r, r = 0..8 (row 9 has no tap)
  //   (t+2,3)              accumulator loaded with the tap-0 product; taps 1..8 added after it
  //   (t+3,2)              bias added, in the row-9 slot of the accumulator
  //   (t+3,3)              ReLU, round, shift, saturate
  //   (t+3,4)              output register loaded; layer 2 reads it through (t+4,4)
  localparam logic [PHASE_BITS-1:0] PH_BIAS = PHASE_BITS'(2);
  localparam logic [PHASE_BITS-1:0] PH_ACC_LOAD = PHASE_BITS'(3);
  localparam logic [PHASE_BITS-1:0] PH_REQUANT = PHASE_BITS'(3);
  localparam logic [PHASE_BITS-1:0] PH_OUT = PHASE_BITS'(4);
  localparam int unsigned PROD_BITS = ACT_BITS + WEIGHT_BITS;  // unsigned 8 x signed 6
  localparam int unsigned QUAD_DIM = MAP_DIM / 2;  // the map is three 4 x 4 quadrants
  localparam int unsigned QUAD_CELLS = QUAD_DIM * QUAD_DIM;
  localparam int unsigned KERNEL_DIM = 3;
  localparam int unsigned STRIDE = 2;
  localparam int unsigned SHIFT_ROW = 8;  // parameter row 8: [3:0] SHIFT_L1
  localparam int unsigned SHIFT_L1_LSB = 0;
  localparam int unsigned BIASES_PER_WORD = DATA_BITS / BIAS_BITS;

  // Cell at map position (row, col), -1 for the zero quadrant and the padding (Arithmetic, Map).
  function automatic int map_cell(int unsigned row, int unsigned col);
    if (row >= MAP_DIM || col >= MAP_DIM) begin
      return -1;
    end
    if (row >= QUAD_DIM && col >= QUAD_DIM) begin
      return -1;
    end
    if (row >= QUAD_DIM) begin
      return int'(2 * QUAD_CELLS + QUAD_DIM * (row - QUAD_DIM) + col);
    end
    if (col >= QUAD_DIM) begin
      return int'(QUAD_CELLS + QUAD_DIM * row + col - QUAD_DIM);
    end
    return int'(QUAD_DIM * row + col);
  endfunction

  logic [CYCLES_PER_XING-1:0] phase_now;  // one-hot copy of this cycle's phase
  logic [CTX_ROWS-1:0] row_now;  // one-hot: row on the stream in this cycle
  logic [NUM_CELLS-1:0][ACT_BITS-1:0] map_q;
  logic signed [BIAS_BITS-1:0] bias_q[L1_FILTERS];
  logic [SHIFT_BITS-1:0] shift_q;
  logic bias_phase;
  logic acc_load;
  logic act_valid_q;  // this instance's copy of act.valid, phase 1 of crossing t+2

  // This instance's copies of the phase (trl_mac says where it differs from the phase itself) and
  // of act.valid, equal to it on every cycle. keep: flattened synthesis would otherwise merge the
  // equal copies of every module into one (opt_merge), and the fan-out would come back.
  (* keep *)
  always_ff @(posedge clk_i) begin
    phase_now   <= next_phase_i;
    act_valid_q <= valid_next_i;
  end

  always_comb begin
    for (int r = 0; r < CTX_ROWS; r++) begin
      row_now[r] = phase_now[(r+STREAM_LAT)%CYCLES_PER_XING];
    end
  end

  assign bias_phase = phase_now[PH_BIAS];
  assign acc_load   = phase_now[PH_ACC_LOAD];

  // One map register: frame t+1 is captured at (t+3,1), after tap 8 of frame t at (t+3,0).
  always_ff @(posedge clk_i) begin
    if (act_valid_q) begin
      map_q <= act_i;
    end
  end

  // Filter f's bias is in parameter row f / 2; held until the bias slot at (t+3,2).
  for (genvar f = 0; f < L1_FILTERS; f++) begin : g_bias
    always_ff @(posedge clk_i) begin
      if (row_now[f/BIASES_PER_WORD]) begin
        bias_q[f] <= param_word_i[BIAS_BITS*(f%BIASES_PER_WORD)+:BIAS_BITS];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_now[SHIFT_ROW]) begin
      shift_q <= param_word_i[SHIFT_L1_LSB+:SHIFT_BITS];
    end
  end

  for (genvar oy = 0; oy < L1_DIM; oy++) begin : g_oy
    for (genvar ox = 0; ox < L1_DIM; ox++) begin : g_ox
      // The input of position (oy, ox) is common to the four filters.
      logic [L1_TAPS-1:0][ACT_BITS-1:0] tap_value;
      logic [ACT_BITS-1:0] tap_act;

      for (genvar r = 0; r < L1_TAPS; r++) begin : g_tap
        localparam int CELL = map_cell(STRIDE * oy + r / KERNEL_DIM, STRIDE * ox + r % KERNEL_DIM);
        if (CELL < 0) begin : g_zero
          assign tap_value[r] = '0;
        end else begin : g_cell
          assign tap_value[r] = map_q[CELL];
        end
      end

      always_comb begin
        tap_act = '0;
        for (int r = 0; r < L1_TAPS; r++) begin
          tap_act |= tap_value[r] & {ACT_BITS{row_now[r]}};
        end
      end

      for (genvar f = 0; f < L1_FILTERS; f++) begin : g_lane
        localparam int unsigned LANE = f * L1_DIM * L1_DIM + oy * L1_DIM + ox;

        logic signed [WEIGHT_BITS-1:0] weight;
        logic signed [PROD_BITS-1:0] prod_q;
        logic signed [ACC_BITS-1:0] addend;
        logic signed [ACC_BITS-1:0] acc_q;
        logic [ACT_BITS-1:0] out_d;
        logic [ACT_BITS-1:0] out_stage_q;

        assign weight = weight_word_i[WEIGHT_BITS*f+:WEIGHT_BITS];

        always_ff @(posedge clk_i) begin
          prod_q <= PROD_BITS'($signed({1'b0, tap_act}) * weight);
        end

        assign addend = bias_phase ? ACC_BITS'(bias_q[f]) : ACC_BITS'(prod_q);

        always_ff @(posedge clk_i) begin
          acc_q <= (acc_load ? '0 : acc_q) + addend;
        end

        trl_mac_requant #(
            .OUT_BITS(ACT_BITS)
        ) u_requant (
            .pre_i  (acc_q),
            .shift_i(shift_q),
            .out_o  (out_d)
        );

        // Stage then output: the output must change only at (t+3,4), when layer 2 of frame t-1
        // has read it for the last time.
        always_ff @(posedge clk_i) begin
          if (phase_now[PH_REQUANT]) begin
            out_stage_q <= out_d;
          end
          if (phase_now[PH_OUT]) begin
            out_o[LANE] <= out_stage_q;
          end
        end
      end
    end
  end
endmodule
