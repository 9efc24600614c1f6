// Commit check of the staging image (CHECKING): one pass over stream rows 0..9, CRC-32 against
// STAGE_CRC, uncorrectable flags and the range check; lowest failing code wins. A pass the lock
// drop cuts before its last row reads its rows again in crossing 0 of the new lock.
module trl_ctx_check
  import trl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // single-copy flops
    input tmr_rst_t rst_tmr_ni,  // one per TMR copy
    input logic start_i,  // step entering CHECKING, (k+1, 0)
    input logic open_i,  // locked, post-reset clear done: falls on F + 1 of a phase restart
    input logic [ROW_BITS-1:0] row_i,  // stream row presented this cycle
    input logic [CTX_WORDS-1:0][DATA_BITS-1:0] data_i,  // staging row, corrected, from flops
    input logic [CTX_WORDS-1:0] uncorr_i,  // staging row uncorrectable flags
    input logic [DATA_BITS-1:0] stage_crc_i,
    input logic crc_written_i,
    output logic done_o,  // result valid until next start_i
    output logic [7:0] code_o,  // with done_o
    output logic mismatch_o  // voter mismatch, this cycle
);
  // ---------------------------------------------------------------- CRC-32 as zlib computes it
  // Reflected: image bit 32 w + b of a row (word w, bit b) is consumed in that order, LSB first,
  // which is the little-endian byte order of the image. One row per cycle: the register update
  // is S' = A S ^ D(row), A = 576 zero-bit steps of the state, D linear in the row bits. D runs
  // in CRC_GROUPS registered partial sums; only the 32 x 32 A S and a 3-input XOR close the loop.
  localparam int unsigned ROW_DATA_BITS = CTX_WORDS * DATA_BITS;  // 576
  localparam logic [DATA_BITS-1:0] CRC_POLY = 32'hEDB88320;
  localparam logic [DATA_BITS-1:0] CRC_INIT = '1;
  localparam logic [DATA_BITS-1:0] CRC_XOR_OUT = '1;
  localparam int unsigned CRC_IDX_BITS = $clog2(DATA_BITS);
  localparam int unsigned CRC_GROUPS = 3;
  localparam int unsigned GROUP_WORDS = CTX_WORDS / CRC_GROUPS;  // 6
  localparam int unsigned GROUP_BITS = GROUP_WORDS * DATA_BITS;

  // One bit step with a zero data bit.
  function automatic logic [DATA_BITS-1:0] crc_step(input logic [DATA_BITS-1:0] state);
    return (state >> 1) ^ (state[0] ? CRC_POLY : '0);
  endfunction

  // Row bits feeding state bit o: data bit j adds crc_step^(575 - j)(CRC_POLY) at the row's end.
  function automatic logic [ROW_DATA_BITS-1:0] crc_data_mask(input logic [CRC_IDX_BITS-1:0] o);
    logic [ROW_DATA_BITS-1:0] mask;
    logic [DATA_BITS-1:0] column;
    mask   = '0;
    column = CRC_POLY;
    for (int j = ROW_DATA_BITS - 1; j >= 0; j--) begin
      mask[j] = column[o];
      column  = crc_step(column);
    end
    return mask;
  endfunction

  // Where state bit i goes after a row: crc_step^576(e_i).
  function automatic logic [DATA_BITS-1:0] crc_state_column(input logic [CRC_IDX_BITS-1:0] i);
    logic [DATA_BITS-1:0] column;
    column = DATA_BITS'(1) << i;
    for (int unsigned j = 0; j < ROW_DATA_BITS; j++) begin
      column = crc_step(column);
    end
    return column;
  endfunction

  // ---------------------------------------------------------------- range check tables
  // Bits that must be zero, per row: reserved bits [31:30] of weight words, layer-1 slots past the
  // four filters, row 9 word 0 (no tap 9), unused layer-2 slots (MAC k = 10 lane + r >= 768) and
  // the reserved bits of parameter words 8 and 9. Weights of -32 and biases are checked apart.
  localparam int unsigned WEIGHT_FIELD_BITS = WEIGHTS_PER_WORD * WEIGHT_BITS;  // 30
  localparam int unsigned BIAS_ROWS = 8;  // parameter words 0..7 hold two biases each
  localparam int unsigned BIASES_PER_WORD = DATA_BITS / BIAS_BITS;
  localparam int unsigned PARAM_ROW_SHIFTS = 8;
  localparam int unsigned PARAM_ROW_THRESHOLD = 9;
  localparam int unsigned SHIFT_FIELD_BITS = 2 * SHIFT_BITS;  // SHIFT_L1, SHIFT_L2
  localparam int unsigned THRESHOLD_BITS = LATENT_BITS;  // compared with 6-bit latents
  localparam logic [WEIGHT_BITS-1:0] WEIGHT_MIN = {1'b1, {(WEIGHT_BITS - 1) {1'b0}}};  // -32

  typedef logic [CTX_ROWS-1:0][CTX_WORDS-1:0][DATA_BITS-1:0] zero_masks_t;

  function automatic zero_masks_t range_zero_masks();
    zero_masks_t masks;
    int unsigned lane;
    masks = '0;
    for (int unsigned r = 0; r < CTX_ROWS; r++) begin
      for (int unsigned w = 0; w <= CTX_L2_WORDS; w++) begin
        for (int unsigned b = WEIGHT_FIELD_BITS; b < DATA_BITS; b++) begin
          masks[r][w][b] = 1'b1;
        end
      end
      for (int unsigned b = L1_FILTERS * WEIGHT_BITS; b < DATA_BITS; b++) begin
        masks[r][0][b] = 1'b1;
      end
      if (r >= L1_TAPS) begin
        masks[r][0] = '1;
      end
      for (int unsigned w = 1; w <= CTX_L2_WORDS; w++) begin
        for (int unsigned s = 0; s < WEIGHTS_PER_WORD; s++) begin
          lane = WEIGHTS_PER_WORD * (w - 1) + s;
          if (CTX_ROWS * lane + r >= L2_MACS) begin
            for (int unsigned b = 0; b < WEIGHT_BITS; b++) begin
              masks[r][w][WEIGHT_BITS*s+b] = 1'b1;
            end
          end
        end
      end
      if (r == PARAM_ROW_SHIFTS) begin
        for (int unsigned b = SHIFT_FIELD_BITS; b < DATA_BITS; b++) begin
          masks[r][CTX_PARAM_WORD][b] = 1'b1;
        end
      end
      if (r == PARAM_ROW_THRESHOLD) begin
        for (int unsigned b = THRESHOLD_BITS; b < DATA_BITS; b++) begin
          masks[r][CTX_PARAM_WORD][b] = 1'b1;
        end
      end
    end
    return masks;
  endfunction

  localparam zero_masks_t RANGE_ZERO_MASK = range_zero_masks();

  // ---------------------------------------------------------------- row presented: stage 1 inputs
  logic                                 active;  // pass open, waiting for next_row
  logic [  ROW_BITS-1:0]                next_row;
  logic                                 take;
  logic                                 first_row;  // row 0 taken: the pass starts with it
  logic                                 restart;  // CRC and flags back to the pass's start
  logic                                 rewind;  // CRC and flags back to the state after row 0
  logic                                 cut_start;
  logic                                 in_cut;
  logic                                 rows_due;
  logic                                 row_uncorr;
  logic                                 row_range_err;
  logic                                 zero_err;
  logic                                 weight_err;
  logic                                 bias_err;
  logic [CRC_GROUPS-1:0][DATA_BITS-1:0] crc_part_d;

  // ---------------------------------------------------------------- phase restart (cut pass)
  // Spec (Phase restart, cut work): a pass cut before its last row runs again in crossing 0, rows
  // 0..9 presented (0, 2)..(1, 1). The stream presents the row due only from (0, 3): (0, 1) and
  // (0, 2) carry free rows read while unlocked. So a cut pass keeps row 0, as last presented
  // (before the forced value, or again while cut up to (0, 2)), and takes rows 1..9 from (0, 3),
  // the third open cycle. A fall of open_i after row 9 was taken, (k+2, 1), cuts nothing.
  typedef struct packed {
    logic open_1;  // open_i one cycle ago
    logic open_2;  // two cycles ago
  } open_hist_t;

  open_hist_t open_hist_d;
  open_hist_t open_hist_q;
  logic       mm_open;

  assign open_hist_d = '{open_1: open_i, open_2: open_hist_q.open_1};

  trl_tmr_reg #(
      .WIDTH($bits(open_hist_t))
  ) u_open_hist (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (open_hist_d),
      .q_o       (open_hist_q),
      .mismatch_o(mm_open)
  );

  logic cut_q;

  assign rows_due = open_i && open_hist_q.open_1 && open_hist_q.open_2;
  assign cut_start = active && !cut_q && open_hist_q.open_1 && !open_i;
  assign in_cut = cut_q || cut_start;

  // Rows in image order only: row 0 is the first presented after start_i, then every next row;
  // in a cut pass row 0 whenever presented, the next row only once the stream is due again.
  assign take = active && !start_i
      && (((row_i == next_row) && (!in_cut || rows_due)) || (in_cut && (row_i == '0)));
  assign first_row = take && (row_i == '0);
  assign restart = start_i || first_row;

  // Flags are gathered into vectors and reduced, so synthesis builds trees, not OR chains.
  localparam int unsigned WEIGHT_SLOTS = (CTX_L2_WORDS + 1) * WEIGHTS_PER_WORD;  // words 0..16

  logic [CTX_WORDS-1:0][DATA_BITS-1:0] zero_mask;
  logic [WEIGHT_SLOTS-1:0] weight_min_hit;
  logic [BIASES_PER_WORD-1:0] bias_out;

  assign zero_mask = (row_i < ROW_BITS'(CTX_ROWS)) ? RANGE_ZERO_MASK[row_i] : '0;
  assign zero_err  = |(data_i & zero_mask);

  always_comb begin
    for (int unsigned w = 0; w <= CTX_L2_WORDS; w++) begin
      for (int unsigned s = 0; s < WEIGHTS_PER_WORD; s++) begin
        weight_min_hit[WEIGHTS_PER_WORD*w+s] = data_i[w][WEIGHT_BITS*s+:WEIGHT_BITS] == WEIGHT_MIN;
      end
    end
  end

  assign weight_err = |weight_min_hit;

  // A bias is in [-16384, 16383] when its two top bits agree.
  always_comb begin
    for (int unsigned h = 0; h < BIASES_PER_WORD; h++) begin
      bias_out[h] = data_i[CTX_PARAM_WORD][BIAS_BITS*h+BIAS_BITS-1]
          != data_i[CTX_PARAM_WORD][BIAS_BITS*h+BIAS_BITS-2];
    end
  end

  assign bias_err = (|bias_out) && (row_i < ROW_BITS'(BIAS_ROWS));

  assign row_uncorr    = |uncorr_i;
  assign row_range_err = zero_err || weight_err || bias_err;

  for (genvar o = 0; o < DATA_BITS; o++) begin : g_crc_data
    localparam logic [ROW_DATA_BITS-1:0] DATA_MASK = crc_data_mask(CRC_IDX_BITS'(o));
    for (genvar g = 0; g < CRC_GROUPS; g++) begin : g_group
      assign crc_part_d[g][o] = ^(data_i[g*GROUP_WORDS+:GROUP_WORDS] & DATA_MASK[g*GROUP_BITS+:GROUP_BITS]);
    end
  end

  // ---------------------------------------------------------------- sequencer (triplicated)
  typedef struct packed {
    logic                active;
    logic                cut;       // cut before its last row, the stream not yet due again
    logic [ROW_BITS-1:0] next_row;
  } seq_t;

  seq_t seq_d;
  seq_t seq_q;
  logic mm_seq;

  always_comb begin
    seq_d = seq_q;
    if (start_i) begin
      seq_d.active   = 1'b1;
      seq_d.cut      = 1'b0;
      seq_d.next_row = '0;
    end else begin
      if (rewind) begin
        seq_d.next_row = ROW_BITS'(1);
      end
      if (take) begin
        seq_d.active   = row_i != ROW_BITS'(CTX_ROWS - 1);
        seq_d.next_row = seq_d.active ? row_i + ROW_BITS'(1) : '0;
      end
      seq_d.cut = seq_d.active && in_cut && !rows_due;
    end
  end

  trl_tmr_reg #(
      .WIDTH($bits(seq_t))
  ) u_seq (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (seq_d),
      .q_o       (seq_q),
      .mismatch_o(mm_seq)
  );

  assign active   = seq_q.active;
  assign cut_q    = seq_q.cut;
  assign next_row = seq_q.next_row;

  // ---------------------------------------------------------------- stage 1: row taken
  typedef struct packed {
    logic take;
    logic first;  // row 0
    logic last;  // row 9
    logic uncorr;
    logic range_err;
  } row_flags_t;

  row_flags_t                                 s1_d;
  row_flags_t                                 s1_q;
  logic                                       mm_s1;
  logic       [CRC_GROUPS-1:0][DATA_BITS-1:0] crc_part_q;

  always_comb begin
    s1_d.take      = take;
    s1_d.first     = first_row;
    s1_d.last      = take && (row_i == ROW_BITS'(CTX_ROWS - 1));
    s1_d.uncorr    = take && row_uncorr;
    s1_d.range_err = take && row_range_err;
  end

  trl_tmr_reg #(
      .WIDTH($bits(row_flags_t))
  ) u_s1 (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (s1_d),
      .q_o       (s1_q),
      .mismatch_o(mm_s1)
  );

  // Datapath: used only with s1_q.take, so no reset.
  always_ff @(posedge clk_i) begin
    crc_part_q <= crc_part_d;
  end

  // ---------------------------------------------------------------- stage 2: accumulate
  // The CRC register, its row-0 copy and the partial sums are single copies: the state restarts at
  // every pass, and an upset in any changes the final CRC, so it can only fail a good image
  // (CHECK_CRC), never pass a bad one (beyond the 2^-32 chance of any CRC). Flags are triplicated.
  logic [DATA_BITS-1:0] crc_q;
  logic [DATA_BITS-1:0] crc_row0_q;  // state after row 0, for a cut pass
  logic [DATA_BITS-1:0] crc_fed;
  logic [DATA_BITS-1:0] crc_d;

  // A S: column i of A is where state bit i goes; each state bit o XORs its row of A.
  logic [DATA_BITS-1:0][DATA_BITS-1:0] crc_moved;  // [i] = column i, gated by crc_q[i]
  logic [DATA_BITS-1:0][DATA_BITS+CRC_GROUPS-1:0] crc_terms;  // [o]: row o of A S, then the parts

  for (genvar i = 0; i < DATA_BITS; i++) begin : g_crc_state
    localparam logic [DATA_BITS-1:0] STATE_COLUMN = crc_state_column(CRC_IDX_BITS'(i));
    assign crc_moved[i] = crc_q[i] ? STATE_COLUMN : '0;
  end

  always_comb begin
    for (int unsigned o = 0; o < DATA_BITS; o++) begin
      for (int unsigned i = 0; i < DATA_BITS; i++) begin
        crc_terms[o][i] = crc_moved[i][o];
      end
      for (int unsigned g = 0; g < CRC_GROUPS; g++) begin
        crc_terms[o][DATA_BITS+g] = crc_part_q[g][o];
      end
      crc_fed[o] = ^crc_terms[o];
    end
  end

  // A cut that finds row 0 taken and not in stage 1 goes back to the state after it; with row 0 in
  // stage 1 the update itself gives that state.
  assign rewind = cut_start && (next_row != '0) && !s1_q.first && !first_row;

  always_comb begin
    if (restart) begin
      crc_d = CRC_INIT;
    end else if (rewind) begin
      crc_d = crc_row0_q;
    end else if (s1_q.take) begin
      crc_d = crc_fed;
    end else begin
      crc_d = crc_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crc_q <= CRC_INIT;
    end else begin
      crc_q <= crc_d;
    end
  end

  // Datapath: read only by a rewind, which needs row 0 taken since start_i, so no reset.
  always_ff @(posedge clk_i) begin
    if (s1_q.take && s1_q.first) begin
      crc_row0_q <= crc_fed;
    end
  end

  // Sticky flags of the pass and the 'CRC final' marker.
  typedef struct packed {
    logic uncorr;
    logic range_err;
    logic final_row;  // crc_q and the flags hold the whole image
  } pass_t;

  pass_t pass_d;
  pass_t pass_q;
  logic  mm_pass;

  // Row 0's flags, for a rewind.
  typedef struct packed {
    logic uncorr;
    logic range_err;
  } row0_flags_t;

  row0_flags_t row0_d;
  row0_flags_t row0_q;
  logic        mm_row0;

  assign row0_d = '{uncorr: s1_q.uncorr, range_err: s1_q.range_err};

  trl_tmr_reg #(
      .WIDTH($bits(row0_flags_t))
  ) u_row0 (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (s1_q.take && s1_q.first),
      .d_i       (row0_d),
      .q_o       (row0_q),
      .mismatch_o(mm_row0)
  );

  always_comb begin
    if (restart) begin
      pass_d = '0;
    end else if (rewind) begin
      pass_d = '{uncorr: row0_q.uncorr, range_err: row0_q.range_err, final_row: 1'b0};
    end else begin
      pass_d.uncorr    = pass_q.uncorr || s1_q.uncorr;
      pass_d.range_err = pass_q.range_err || s1_q.range_err;
      pass_d.final_row = s1_q.last;
    end
  end

  trl_tmr_reg #(
      .WIDTH($bits(pass_t))
  ) u_pass (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (pass_d),
      .q_o       (pass_q),
      .mismatch_o(mm_pass)
  );

  // ---------------------------------------------------------------- stage 3: result
  typedef struct packed {
    logic       done;
    logic [7:0] code;
  } result_t;

  logic    crc_ok;
  result_t result_d;
  result_t result_q;
  logic    mm_result;

  assign crc_ok = crc_written_i && ((crc_q ^ CRC_XOR_OUT) == stage_crc_i);

  always_comb begin
    result_d.done = !start_i;
    if (start_i) begin
      result_d.code = ERR_NONE;
    end else if (pass_q.uncorr) begin
      result_d.code = ERR_CHECK_UNCORR;
    end else if (!crc_ok) begin
      result_d.code = ERR_CHECK_CRC;
    end else if (pass_q.range_err) begin
      result_d.code = ERR_CHECK_RANGE;
    end else begin
      result_d.code = ERR_NONE;
    end
  end

  trl_tmr_reg #(
      .WIDTH($bits(result_t))
  ) u_result (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (start_i || pass_q.final_row),
      .d_i       (result_d),
      .q_o       (result_q),
      .mismatch_o(mm_result)
  );

  assign done_o     = result_q.done;
  assign code_o     = result_q.code;
  assign mismatch_o = mm_open || mm_seq || mm_s1 || mm_row0 || mm_pass || mm_result;
endmodule
