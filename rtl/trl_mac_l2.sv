// Layer 2 of one module in trl_mac: 80 lanes, MAC k = 10 j + r on lane j at row r, two neuron
// segments per lane, per-neuron reduction and output stage. Datapath only (no reset).
module trl_mac_l2
  import trl_pkg::*;
(
    input  logic                                        clk_i,
    input  logic [CYCLES_PER_XING-1:0]                  next_phase_i,   // one-hot, from trl_mac
    input  logic [     L1_OUTPUTS-1:0][   ACT_BITS-1:0] in_i,           // layer-1 outputs
    /* verilator lint_off UNUSEDSIGNAL */  // unused slots and bits [31:30] carry no weight
    input  logic [   CTX_L2_WORDS-1:0][  DATA_BITS-1:0] weight_word_i,  // words 1..16
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      DATA_BITS-1:0]                  param_word_i,   // parameter word
    output logic [    NUM_LATENTS-1:0][LATENT_BITS-1:0] latent_o,       // loaded at (t+4,8)
    output logic [    LATENT_BITS-1:0]                  threshold_o     // loaded at (t+4,8)
);
  // Schedule of frame t, cycle (crossing, phase); row r is on the stream at phase (r + 2) mod 10:
  //   (t+3,5)..(t+4,4)     product of every lane at rows 3..9, 0, 1, 2
  //   (t+3,6)              segments loaded with the row-3 product; rows 4..2 added after it
  //   (t+4,6)              reduction, stage 1: three partial sums per neuron, bias in the third
  //   (t+4,7)              reduction, stage 2: pre-activation
  //   (t+4,8)              ReLU, round, shift, saturate; latents and threshold loaded
  // The parameter word is registered once, so row r's fields are taken one cycle after row r;
  // frame t+1's row 3 (biases of latents 2, 3) then lands at (t+4,6), after stage 1 read frame t's.
  localparam logic [PHASE_BITS-1:0] PH_SEG_LOAD = PHASE_BITS'(6);
  localparam logic [PHASE_BITS-1:0] PH_REDUCE1 = PHASE_BITS'(6);
  localparam logic [PHASE_BITS-1:0] PH_REDUCE2 = PHASE_BITS'(7);
  localparam logic [PHASE_BITS-1:0] PH_OUT = PHASE_BITS'(8);
  localparam int unsigned PROD_BITS = ACT_BITS + WEIGHT_BITS;  // unsigned 8 x signed 6
  localparam int unsigned MAX_SEGS = 8;  // segments of one neuron (7 or 8 lanes)
  localparam int unsigned PARTS = 3;  // stage-1 partial sums, three operands each
  localparam int unsigned BIASES_PER_WORD = DATA_BITS / BIAS_BITS;
  localparam int unsigned L1_BIASES = L1_FILTERS;  // bias[0..3]; latent n has bias[4 + n]
  localparam int unsigned SHIFT_ROW = 8;  // parameter row 8: [7:4] SHIFT_L2
  localparam int unsigned SHIFT_L2_LSB = 4;
  localparam int unsigned THRESHOLD_ROW = 9;  // parameter row 9: [5:0] THRESHOLD
  localparam int unsigned THRESHOLD_LSB = 0;

  // ------------------------------------------------------------ lane schedule (constant table)
  function automatic int unsigned mac_index(int unsigned lane, int unsigned row);
    return CTX_ROWS * lane + row;
  endfunction

  function automatic bit mac_used(int unsigned lane, int unsigned row);
    return mac_index(lane, row) < L2_MACS;
  endfunction

  function automatic int unsigned mac_neuron(int unsigned lane, int unsigned row);
    return mac_index(lane, row) / L1_OUTPUTS;
  endfunction

  function automatic int unsigned mac_input(int unsigned lane, int unsigned row);
    return mac_index(lane, row) % L1_OUTPUTS;
  endfunction

  // Rows of a lane whose MAC belongs to its second neuron (the high segment).
  function automatic logic [CTX_ROWS-1:0] lane_hi_rows(int unsigned lane);
    logic [CTX_ROWS-1:0] rows = '0;
    for (int unsigned r = 0; r < CTX_ROWS; r++) begin
      rows[r] = mac_used(lane, r) && mac_neuron(lane, r) != mac_neuron(lane, 0);
    end
    return rows;
  endfunction

  function automatic int unsigned neuron_first_lane(int unsigned n);
    return L1_OUTPUTS * n / CTX_ROWS;
  endfunction

  function automatic int unsigned neuron_lane_count(int unsigned n);
    return (L1_OUTPUTS * n + L1_OUTPUTS - 1) / CTX_ROWS - neuron_first_lane(n) + 1;
  endfunction

  // The neuron's first lane started with the previous neuron: its high segment is this one's.
  function automatic bit neuron_starts_mid_lane(int unsigned n);
    return CTX_ROWS * neuron_first_lane(n) < L1_OUTPUTS * n;
  endfunction

  // 3:2 carry-save compression, then one carry-propagate add (two's complement, modulo 2^20).
  function automatic logic [ACC_BITS-1:0] add3(
      input logic [ACC_BITS-1:0] a, input logic [ACC_BITS-1:0] b, input logic [ACC_BITS-1:0] c);
    localparam int unsigned CW = ACC_BITS - 1;  // the top carry leaves the 20-bit range
    logic [ACC_BITS-1:0] sum;
    logic [CW-1:0] carry;
    sum   = a ^ b ^ c;
    carry = (a[CW-1:0] & b[CW-1:0]) | (b[CW-1:0] & c[CW-1:0]) | (a[CW-1:0] & c[CW-1:0]);
    return sum + {carry, 1'b0};
  endfunction

  // ------------------------------------------------------------ stream rows and parameters
  logic [CYCLES_PER_XING-1:0] phase_now;  // one-hot copy of this cycle's phase
  logic [CTX_ROWS-1:0] row_now;  // one-hot: row on the stream in this cycle
  logic [CTX_ROWS-1:0] row_prev;  // one-hot: row of the previous cycle (products, param_q)
  logic [DATA_BITS-1:0] param_q;
  logic signed [BIAS_BITS-1:0] bias_q[NUM_LATENTS];
  logic [SHIFT_BITS-1:0] shift_q;
  logic [LATENT_BITS-1:0] threshold_q;
  logic seg_load;
  logic signed [ACC_BITS-1:0] seg_lo[L2_LANES];  // segment of the lane's first neuron
  logic signed [ACC_BITS-1:0] seg_hi[L2_LANES];  // segment of its second neuron, split lanes

  // This instance's copy of the phase (trl_mac says where it differs from the phase itself). keep:
  // flattened synthesis would otherwise merge the equal copies of every module into one.
  (* keep *)
  always_ff @(posedge clk_i) begin
    phase_now <= next_phase_i;
  end

  always_comb begin
    for (int r = 0; r < CTX_ROWS; r++) begin
      row_now[r]  = phase_now[(r+STREAM_LAT)%CYCLES_PER_XING];
      row_prev[r] = phase_now[(r+STREAM_LAT+1)%CYCLES_PER_XING];
    end
  end

  assign seg_load = phase_now[PH_SEG_LOAD];

  always_ff @(posedge clk_i) begin
    param_q <= param_word_i;
  end

  for (genvar n = 0; n < NUM_LATENTS; n++) begin : g_bias
    localparam int unsigned BIAS_IDX = L1_BIASES + n;
    always_ff @(posedge clk_i) begin
      if (row_prev[BIAS_IDX/BIASES_PER_WORD]) begin
        bias_q[n] <= param_q[BIAS_BITS*(BIAS_IDX%BIASES_PER_WORD)+:BIAS_BITS];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_prev[SHIFT_ROW]) begin
      shift_q <= param_q[SHIFT_L2_LSB+:SHIFT_BITS];
    end
    if (row_prev[THRESHOLD_ROW]) begin
      threshold_q <= param_q[THRESHOLD_LSB+:LATENT_BITS];
    end
    if (phase_now[PH_OUT]) begin
      threshold_o <= threshold_q;
    end
  end

  // ------------------------------------------------------------ lanes
  for (genvar j = 0; j < L2_LANES; j++) begin : g_lane
    localparam logic [CTX_ROWS-1:0] HI_ROWS = lane_hi_rows(j);

    if (!mac_used(j, 0)) begin : g_idle
      // Lanes 77..79: no MAC in the schedule.
      assign seg_lo[j] = '0;
      assign seg_hi[j] = '0;
    end else begin : g_mac
      logic [CTX_ROWS-1:0][ACT_BITS-1:0] row_value;
      logic [ACT_BITS-1:0] operand;
      logic signed [WEIGHT_BITS-1:0] weight;
      logic signed [PROD_BITS-1:0] prod_q;
      logic signed [ACC_BITS-1:0] prod_ext;
      logic prod_hi;
      logic signed [ACC_BITS-1:0] seg_lo_q;

      for (genvar r = 0; r < CTX_ROWS; r++) begin : g_row
        if (mac_used(j, r)) begin : g_used
          assign row_value[r] = in_i[mac_input(j, r)];
        end else begin : g_unused
          assign row_value[r] = '0;
        end
      end

      always_comb begin
        operand = '0;
        for (int r = 0; r < CTX_ROWS; r++) begin
          operand |= row_value[r] & {ACT_BITS{row_now[r]}};
        end
      end

      assign weight = weight_word_i[j/WEIGHTS_PER_WORD][WEIGHT_BITS*(j%WEIGHTS_PER_WORD)+:WEIGHT_BITS];

      always_ff @(posedge clk_i) begin
        prod_q <= PROD_BITS'($signed({1'b0, operand}) * weight);
      end

      assign prod_ext = ACC_BITS'(prod_q);
      assign prod_hi  = |(row_prev & HI_ROWS);

      always_ff @(posedge clk_i) begin
        seg_lo_q <= (seg_load ? '0 : seg_lo_q) + (prod_hi ? '0 : prod_ext);
      end
      assign seg_lo[j] = seg_lo_q;

      if (HI_ROWS != '0) begin : g_split
        logic signed [ACC_BITS-1:0] seg_hi_q;
        always_ff @(posedge clk_i) begin
          seg_hi_q <= (seg_load ? '0 : seg_hi_q) + (prod_hi ? prod_ext : '0);
        end
        assign seg_hi[j] = seg_hi_q;
      end else begin : g_single
        assign seg_hi[j] = '0;
      end
    end
  end

  // ------------------------------------------------------------ per-neuron reduction
  for (genvar n = 0; n < NUM_LATENTS; n++) begin : g_neuron
    localparam int unsigned FIRST_LANE = neuron_first_lane(n);
    localparam int unsigned LANE_COUNT = neuron_lane_count(n);

    logic [MAX_SEGS-1:0][ACC_BITS-1:0] seg;
    logic [PARTS-1:0][ACC_BITS-1:0] part_q;
    logic [ACC_BITS-1:0] pre_q;
    logic [LATENT_BITS-1:0] latent_d;

    if (LANE_COUNT > MAX_SEGS) begin : g_check
      $error("latent %0d spans %0d lanes, more than %0d", n, LANE_COUNT, MAX_SEGS);
    end

    for (genvar s = 0; s < MAX_SEGS; s++) begin : g_seg
      if (s >= LANE_COUNT) begin : g_none
        assign seg[s] = '0;
      end else if (s == 0 && neuron_starts_mid_lane(n)) begin : g_hi
        assign seg[s] = seg_hi[FIRST_LANE];
      end else begin : g_lo
        assign seg[s] = seg_lo[FIRST_LANE+s];
      end
    end

    always_ff @(posedge clk_i) begin
      if (phase_now[PH_REDUCE1]) begin
        part_q[0] <= add3(seg[0], seg[1], seg[2]);
        part_q[1] <= add3(seg[3], seg[4], seg[5]);
        part_q[2] <= add3(seg[6], seg[7], ACC_BITS'(bias_q[n]));
      end
      if (phase_now[PH_REDUCE2]) begin
        pre_q <= add3(part_q[0], part_q[1], part_q[2]);
      end
    end

    trl_mac_requant #(
        .OUT_BITS(LATENT_BITS)
    ) u_requant (
        .pre_i  (pre_q),
        .shift_i(shift_q),
        .out_o  (latent_d)
    );

    always_ff @(posedge clk_i) begin
      if (phase_now[PH_OUT]) begin
        latent_o[n] <= latent_d;
      end
    end
  end
endmodule
