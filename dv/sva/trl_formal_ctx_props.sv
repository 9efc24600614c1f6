// Context-store properties of the formal proofs: the commit check against a plain reference, the
// commit FSM's step bounds and command effects, and staging ownership of the views. Flags as in
// trl_formal_props.sv: the dv/formal harnesses assert them (FORMAL), the sims as concurrent SVA.

// Commit check, bound to trl_ctx_check. The reference is written from the specification (Context
// bank and image; Commit): rows 0..9 taken in order from start_i, a bitwise CRC-32 of the 576 row
// bits LSB first, the range rules word by word, the lowest failing code. A pass cut by a fall of
// open_i before its last row (Phase restart, cut work) keeps row 0, taken again whenever presented
// until the stream is due (third open cycle), and takes rows 1..9 again from then.
module trl_formal_check_props
  import trl_pkg::*;
#(
    // 1: the reference accumulates its own bitwise CRC; 0: it compares the check's CRC register,
    // whose every row update row_update_ok proves bitwise (the check_row task)
    parameter bit REF_CRC = 1'b1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  logic                                 open_i,
    input  logic          [        ROW_BITS-1:0] row_i,
    input  logic          [CTX_WORDS-1:0][DATA_BITS-1:0] data_i,
    input  logic          [       CTX_WORDS-1:0] uncorr_i,
    input  logic          [       DATA_BITS-1:0] stage_crc_i,
    input  logic                                 crc_written_i,
    input  logic                                 done_i,
    input  logic          [                 7:0] code_i,
    // white-box: the check's CRC register and its update (stage 2)
    input  logic                                 crc_update_i,    // s1_q.take
    input  logic                                 crc_restart_i,   // crc_d = INIT
    input  logic                                 crc_rewind_i,    // crc_d = the state after row 0
    input  logic          [       DATA_BITS-1:0] crc_q_i,
    input  logic          [       DATA_BITS-1:0] crc_d_i,
    output logic          [       DATA_BITS-1:0] crc_step_o,      // bitwise CRC of crc_q_i with the row
    output logic                                 row_update_ok_o, // update = bitwise CRC of the row
    output logic                                 update_ok_o,     // update exactly after a reference take
    output logic                                 crc_hold_ok_o,   // INIT after start, else changed only by updates
    output logic                                 result_ok_o,     // done and code as the reference
    output logic                                 contract_ok_o    // port contract the free check assumes
);
  localparam logic [DATA_BITS-1:0] POLY = 32'hEDB88320;  // IEEE 802.3, reflected
  localparam logic [WEIGHT_BITS-1:0] WEIGHT_MIN = 6'b100000;  // -32, out of range
  localparam int unsigned PIPE = 3;  // row 9 taken to done

  // ---------------------------------------------------------------- reference functions
  function automatic logic [DATA_BITS-1:0] crc_row(input logic [DATA_BITS-1:0] crc,
                                                   input logic [CTX_WORDS-1:0][DATA_BITS-1:0] row);
    for (int w = 0; w < CTX_WORDS; w++) begin
      for (int b = 0; b < DATA_BITS; b++) begin
        crc = (crc >> 1) ^ ((crc[0] ^ row[w][b]) ? POLY : '0);
      end
    end
    return crc;
  endfunction

  // Range rules of word w of row r (Commit, range check; Context bank and image).
  function automatic logic word_in_range(input int r, input int w, input logic [DATA_BITS-1:0] d);
    logic ok;
    int lane;
    ok = 1'b1;
    if (w == 0) begin
      if (d[31:30] != '0 || d[29:24] != '0) ok = 1'b0;  // reserved, slot 4
      if (r == 9 && d != '0) ok = 1'b0;  // no tap 9
      for (int f = 0; f < 4; f++) if (d[6*f+:6] == WEIGHT_MIN) ok = 1'b0;
    end else if (w <= 16) begin
      if (d[31:30] != '0) ok = 1'b0;
      for (int s = 0; s < 5; s++) begin
        lane = 5 * (w - 1) + s;
        if (10 * lane + r >= 768) begin
          if (d[6*s+:6] != '0) ok = 1'b0;  // unused layer-2 slot
        end else if (d[6*s+:6] == WEIGHT_MIN) begin
          ok = 1'b0;
        end
      end
    end else if (r <= 7) begin  // two biases in [-16384, 16383]
      if ($signed(d[15:0]) < -16384 || $signed(d[15:0]) > 16383) ok = 1'b0;
      if ($signed(d[31:16]) < -16384 || $signed(d[31:16]) > 16383) ok = 1'b0;
    end else if (r == 8) begin
      if (d[31:8] != '0) ok = 1'b0;
    end else begin
      if (d[31:6] != '0) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic row_in_range(input int r, input logic [CTX_WORDS-1:0][DATA_BITS-1:0] row);
    logic ok;
    ok = 1'b1;
    for (int w = 0; w < CTX_WORDS; w++) ok = ok && word_in_range(r, w, row[w]);
    return ok;
  endfunction

  // ---------------------------------------------------------------- reference pass
  logic ref_active_q;
  logic [ROW_BITS-1:0] ref_next_q;
  logic [1:0] ref_open_q;  // open_i 1 and 2 cycles ago
  logic ref_cut_q;
  logic ref_cut_start;
  logic ref_in_cut;
  logic ref_rows_due;
  logic ref_take;
  logic ref_first;  // row 0 taken: the pass starts with it
  logic ref_first_q;
  logic ref_restart;
  logic ref_rewind;
  logic [DATA_BITS-1:0] ref_crc0_q;  // after row 0
  logic ref_uncorr0_q;
  logic ref_range0_q;
  logic [DATA_BITS-1:0] crc0_seen_q;  // the check's CRC register update of row 0
  logic restart_prev_q;
  logic rewind_prev_q;
  logic ref_take_q;  // the row of data_prev_q was taken last cycle
  logic [CTX_WORDS-1:0][DATA_BITS-1:0] data_prev_q;  // the row an update of this cycle was taken from
  logic [DATA_BITS-1:0] ref_crc_q;
  logic [DATA_BITS-1:0] ref_crc_next;  // after the row of data_prev_q
  logic ref_uncorr_q;
  logic ref_range_q;
  logic [PIPE-1:0] ref_last_q;  // row 9 taken 1..PIPE cycles ago
  logic ref_done_q;
  logic [7:0] ref_code_q;
  logic [DATA_BITS-1:0] crc_final;
  logic [7:0] ref_code;
  logic done_prev_q;
  logic [7:0] code_prev_q;
  logic start_prev_q;
  logic update_prev_q;
  logic [DATA_BITS-1:0] crc_prev_q;

  assign ref_rows_due = open_i && ref_open_q[0] && ref_open_q[1];
  assign ref_cut_start = ref_active_q && !ref_cut_q && ref_open_q[0] && !open_i;
  assign ref_in_cut = ref_cut_q || ref_cut_start;
  assign ref_take = ref_active_q && !start_i &&
      ((row_i == ref_next_q && (!ref_in_cut || ref_rows_due)) || (ref_in_cut && row_i == '0));
  assign ref_first = ref_take && row_i == '0;
  assign ref_restart = start_i || ref_first;
  assign ref_rewind = ref_cut_start && ref_next_q != '0 && !ref_first_q && !ref_first;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_active_q <= 1'b0;
      ref_next_q <= '0;
      ref_open_q <= '0;
      ref_cut_q <= 1'b0;
      ref_first_q <= 1'b0;
      restart_prev_q <= 1'b0;
      rewind_prev_q <= 1'b0;
      ref_take_q <= 1'b0;
      ref_crc_q <= '1;
      ref_uncorr_q <= 1'b0;
      ref_range_q <= 1'b0;
      ref_last_q <= '0;
      ref_done_q <= 1'b0;
      ref_code_q <= '0;
      done_prev_q <= 1'b0;
      code_prev_q <= '0;
      start_prev_q <= 1'b0;
      update_prev_q <= 1'b0;
    end else begin
      update_prev_q <= crc_update_i && !crc_restart_i && !crc_rewind_i;
      restart_prev_q <= crc_restart_i;
      rewind_prev_q <= crc_rewind_i;
      ref_take_q <= ref_take;
      ref_first_q <= ref_first;
      ref_open_q <= {ref_open_q[0], open_i};
      done_prev_q <= done_i;
      code_prev_q <= code_i;
      start_prev_q <= start_i;
      if (ref_take_q) ref_crc_q <= ref_crc_next;
      if (ref_take_q && ref_first_q) ref_crc0_q <= ref_crc_next;
      if (crc_update_i && ref_first_q && !crc_restart_i) crc0_seen_q <= crc_d_i;
      ref_last_q <= {ref_last_q[PIPE-2:0], ref_take && row_i == ROW_BITS'(CTX_ROWS - 1)};
      if (start_i) begin
        ref_active_q <= 1'b1;
        ref_next_q <= '0;
        ref_cut_q <= 1'b0;
        ref_crc_q <= '1;
        ref_uncorr_q <= 1'b0;
        ref_range_q <= 1'b0;
        ref_last_q <= '0;
        ref_done_q <= 1'b0;
        ref_code_q <= '0;
      end else begin
        ref_cut_q <= ref_in_cut && !ref_rows_due && !(ref_take && row_i == ROW_BITS'(CTX_ROWS - 1));
        if (ref_first) begin  // the pass (again) from row 0
          ref_crc_q <= '1;
          ref_uncorr_q <= uncorr_i != '0;
          ref_range_q <= !row_in_range(0, data_i);
          ref_uncorr0_q <= uncorr_i != '0;
          ref_range0_q <= !row_in_range(0, data_i);
        end else if (ref_rewind) begin  // cut: back to the pass after row 0
          ref_next_q <= ROW_BITS'(1);
          ref_crc_q <= ref_crc0_q;
          ref_uncorr_q <= ref_uncorr0_q;
          ref_range_q <= ref_range0_q;
        end
        if (ref_take) begin
          ref_next_q <= (row_i == ROW_BITS'(CTX_ROWS - 1)) ? '0 : row_i + ROW_BITS'(1);
          ref_active_q <= row_i != ROW_BITS'(CTX_ROWS - 1);
          if (!ref_first && uncorr_i != '0) ref_uncorr_q <= 1'b1;
          if (!ref_first && !row_in_range(32'(row_i), data_i)) ref_range_q <= 1'b1;
        end
        if (ref_last_q[PIPE-2]) begin  // the whole image is in the CRC register now
          ref_done_q <= 1'b1;
          ref_code_q <= ref_code;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    crc_prev_q <= crc_q_i;
    data_prev_q <= data_i;
  end

  assign crc_final = (REF_CRC ? ref_crc_q : crc_q_i) ^ '1;
  always_comb begin
    if (ref_uncorr_q) ref_code = ERR_CHECK_UNCORR;
    else if (!crc_written_i || crc_final != stage_crc_i) ref_code = ERR_CHECK_CRC;
    else if (ref_range_q) ref_code = ERR_CHECK_RANGE;
    else ref_code = ERR_NONE;
  end

  assign ref_crc_next = crc_row(ref_crc_q, data_prev_q);
  assign crc_step_o = crc_row(crc_q_i, data_prev_q);
  assign row_update_ok_o = !(crc_update_i && !crc_restart_i && !crc_rewind_i) ||
      crc_d_i == crc_step_o;
  assign update_ok_o = crc_update_i == ref_take_q && crc_restart_i == ref_restart &&
      crc_rewind_i == ref_rewind;
  assign crc_hold_ok_o = restart_prev_q ? crc_q_i == '1 :
      rewind_prev_q ? crc_q_i == crc0_seen_q : (update_prev_q || crc_q_i == crc_prev_q);
  assign result_ok_o = done_i == ref_done_q && (!done_i || code_i == ref_code_q);
  // start clears done next cycle; a result holds until the next start; no code without done
  assign contract_ok_o = (!start_prev_q || !done_i) &&
      (!done_prev_q || start_prev_q || (done_i && code_i == code_prev_q)) && (done_i || code_i == '0);

`ifndef FORMAL
  a_check_row_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_update_ok_o)
  else $error("check CRC row update %h, bitwise reference %h", crc_d_i, crc_step_o);
  a_check_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_ok_o)
  else $error("check CRC updated %0d restart %0d rewind %0d, reference %0d %0d %0d", crc_update_i,
              crc_restart_i, crc_rewind_i, ref_take_q, ref_restart, ref_rewind);
  a_check_crc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crc_hold_ok_o)
  else $error("check CRC register changed without a row update or start");
  a_check_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_ok_o)
  else $error("check done %0d code %h, reference done %0d code %h", done_i, code_i, ref_done_q, ref_code_q);
  a_check_contract :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contract_ok_o)
  else $error("check result changed without start_i");
`endif
endmodule

// Commit FSM progress and commands, bound to trl_ctx (commit FSM, clear engine, voted module state,
// commit target): the SWAP sequence on its steps and IDLE within 16 crossings; each applied command
// with its effect at its step; a CLEAR done within its bound; selects and target owned by the
// commit (Context store operations: Commands, Commit, Clear).
module trl_formal_progress_props
  import trl_pkg::*;
#(
    // sims: a state forced by backdoor (copies disagree), or module state or target written by
    // backdoor (changed without a step), suspends the rules until IDLE with no target or select
    parameter bit FORCE_EXEMPT = 1'b0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 step_i,
    input  logic                                 cmd_accept_i,
    input  logic          [       DATA_BITS-1:0] cmd_req_i,
    input  logic                                 cmd_commit_i,
    input  logic          [       DATA_BITS-1:0] wr_data_i,
    input  commit_state_e                        state_i,
    input  logic          [3*COMMIT_STATE_BITS-1:0] state_copies_i,  // u_state copies 2, 1, 0
    input  logic          [                 7:0] result_i,
    input  logic                                 crc_written_i,
    input  logic          [     NUM_MODULES-1:0] quarantined_i,
    input  logic          [     NUM_MODULES-1:0] sel_staging_i,
    input  logic                                 target_valid_i,
    input  logic          [ MODULE_IDX_BITS-1:0] target_i,
    input  logic                                 clear_start_i,   // with step_i
    input  logic                                 clear_cmd_i,
    input  logic          [   BANK_IDX_BITS-1:0] clear_bank_i,
    input  logic                                 clear_done_i,
    output logic                                 seq_ok_o,        // SWAP j, COPY j+3, RETURN j+5, IDLE from j+9
    output logic                                 seq_bound_ok_o,  // IDLE by step j+16
    output logic                                 effect_ok_o,     // an applied command's effect at its step
    output logic                                 clear_ok_o,      // CLEAR N done at s+1, CLEAR m by s+4
    output logic                                 owner_ok_o       // select and target only for the commit
);
  localparam int unsigned STEP_BITS = 5;
  localparam int unsigned SEQ_BOUND = 16;  // STATE IDLE within 16 crossings of the SWAP
  localparam int unsigned COPY_AT = 3;
  localparam int unsigned RETURN_AT = 5;
  localparam int unsigned IDLE_AT = 9;
  localparam int unsigned CLEAR_STAGING_STEPS = 1;  // done from (s+2, 0), the cycle of step s+1
  localparam int unsigned CLEAR_MODULE_STEPS = 4;  // run at s' <= s+3 (s' >= u+4, u <= s-1): (s+5, 0)

  function automatic logic in_seq(input commit_state_e s);
    return s == CS_SWAP || s == CS_COPY || s == CS_RETURN;
  endfunction

  // ---------------------------------------------------------------- exemptions (sims only)
  logic copies_agree;
  logic backdoor;
  logic forced_q;
  logic exempt;
  logic [NUM_MODULES-1:0] quar_prev_q;
  logic [NUM_MODULES-1:0] sel_prev_q;
  logic tv_prev_q;
  logic [MODULE_IDX_BITS-1:0] target_prev_q;
  logic step_prev_q;

  assign copies_agree = state_copies_i[0+:COMMIT_STATE_BITS] ==
      state_copies_i[COMMIT_STATE_BITS+:COMMIT_STATE_BITS] &&
      state_copies_i[0+:COMMIT_STATE_BITS] == state_copies_i[2*COMMIT_STATE_BITS+:COMMIT_STATE_BITS];
  // loads happen only at a step: any other change is a backdoor write
  assign backdoor = !step_prev_q && (quarantined_i != quar_prev_q || sel_staging_i != sel_prev_q ||
      target_valid_i != tv_prev_q || target_i != target_prev_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) forced_q <= 1'b0;
    else if (FORCE_EXEMPT && (!copies_agree || backdoor)) forced_q <= 1'b1;
    else if (state_i == CS_IDLE && !target_valid_i && sel_staging_i == '0) forced_q <= 1'b0;
  end
  assign exempt = FORCE_EXEMPT && (forced_q || !copies_agree || backdoor);

  // ---------------------------------------------------------------- SWAP sequence
  logic seq_on_q;
  logic [STEP_BITS-1:0] seq_steps_q;  // steps since the SWAP step
  logic seq_sched;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_on_q <= 1'b0;
      seq_steps_q <= '0;
      quar_prev_q <= '1;
      sel_prev_q <= '0;
      tv_prev_q <= 1'b0;
      target_prev_q <= '0;
      step_prev_q <= 1'b0;
    end else begin
      quar_prev_q <= quarantined_i;
      sel_prev_q <= sel_staging_i;
      tv_prev_q <= target_valid_i;
      target_prev_q <= target_i;
      step_prev_q <= step_i;
      if (step_prev_q && state_i == CS_SWAP && seq_steps_q == '0 && !seq_on_q) begin
        seq_on_q <= 1'b1;  // first cycle after the SWAP step j
      end else if (seq_on_q && !in_seq(state_i)) begin
        seq_on_q <= 1'b0;
        seq_steps_q <= '0;
      end else if (seq_on_q && step_i && seq_steps_q != '1) begin
        seq_steps_q <= seq_steps_q + STEP_BITS'(1);
      end
    end
  end

  always_comb begin
    if (seq_steps_q < STEP_BITS'(COPY_AT)) seq_sched = state_i == CS_SWAP;
    else if (seq_steps_q < STEP_BITS'(RETURN_AT)) seq_sched = state_i == CS_COPY;
    else seq_sched = state_i == CS_RETURN;
  end
  // the sequence ends in IDLE, at step j+9 at the earliest, and within 16 crossings of the SWAP
  assign seq_ok_o = exempt || !seq_on_q || (in_seq(state_i) ? seq_sched :
      (state_i == CS_IDLE && seq_steps_q >= STEP_BITS'(IDLE_AT)));
  assign seq_bound_ok_o = exempt || !seq_on_q || !in_seq(state_i) || seq_steps_q < STEP_BITS'(SEQ_BOUND);

  // ---------------------------------------------------------------- commands at their step
  logic due_q;  // a committed CTX_CMD waits for its step
  logic [CTX_OP_BITS-1:0] due_op_q;
  logic [CTX_ARG_BITS-1:0] due_arg_q;
  logic abort_late_q;  // the ABORT was accepted in CHECKING or ARMED
  logic eff_q;  // last cycle was the step of a command
  logic [CTX_OP_BITS-1:0] eff_op_q;
  logic [CTX_ARG_BITS-1:0] eff_arg_q;
  logic eff_late_q;  // ABORT from CHECKING or ARMED
  logic eff_target_q;  // QUARANTINE of the target of a commit in CHECKING or ARMED
  logic step_effect;  // the clear start of STAGE and CLEAR, at the step itself
  commit_state_e accept_state;  // a request is checked with the command of this cycle's step applied

  // State after a command at its step, before the FSM's own transition (Commands table).
  function automatic commit_state_e cmd_state(input commit_state_e st, input logic [CTX_OP_BITS-1:0] op,
                                              input logic of_target, input logic late);
    logic busy_commit;
    busy_commit = st == CS_CHECKING || st == CS_ARMED;
    unique case (op)
      CTX_OP_STAGE: return (st == CS_IDLE || st == CS_LOADING) ? CS_LOADING : st;
      CTX_OP_COMMIT: return (st == CS_LOADING) ? CS_CHECKING : st;
      CTX_OP_ABORT: begin
        if ((late || busy_commit) && (st == CS_LOADING || busy_commit)) return CS_LOADING;
        return (st == CS_LOADING) ? CS_IDLE : st;
      end
      CTX_OP_QUARANTINE: return (of_target && busy_commit) ? CS_LOADING : st;
      default: return st;
    endcase
  endfunction

  assign accept_state = (step_i && due_q) ?
      cmd_state(state_i, due_op_q, 32'(due_arg_q) == 32'(target_i), abort_late_q) : state_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      due_q <= 1'b0;
      due_op_q <= '0;
      due_arg_q <= '0;
      abort_late_q <= 1'b0;
      eff_q <= 1'b0;
      eff_op_q <= '0;
      eff_arg_q <= '0;
      eff_late_q <= 1'b0;
      eff_target_q <= 1'b0;
    end else begin
      if (cmd_accept_i && cmd_req_i[CTX_OP_BITS-1:0] == CTX_OP_ABORT) begin
        abort_late_q <= accept_state == CS_CHECKING || accept_state == CS_ARMED;
      end
      if (cmd_commit_i) begin
        due_q <= 1'b1;
        due_op_q <= wr_data_i[CTX_OP_BITS-1:0];
        due_arg_q <= wr_data_i[CTX_ARG_LSB+:CTX_ARG_BITS];
      end else if (step_i) begin
        due_q <= 1'b0;
      end
      eff_q <= step_i && due_q;
      eff_op_q <= due_op_q;
      eff_arg_q <= due_arg_q;
      eff_late_q <= abort_late_q || state_i == CS_CHECKING || state_i == CS_ARMED;
      eff_target_q <= (state_i == CS_CHECKING || state_i == CS_ARMED) &&
          32'(due_arg_q) == 32'(target_i);
    end
  end

  always_comb begin
    step_effect = 1'b1;
    if (step_i && due_q) begin
      if (due_op_q == CTX_OP_STAGE) begin
        step_effect = clear_start_i && !clear_cmd_i && 32'(clear_bank_i) == STAGING_BANK;
      end else if (due_op_q == CTX_OP_CLEAR) begin
        step_effect = clear_start_i && clear_cmd_i && 32'(clear_bank_i) == 32'(due_arg_q);
      end
    end
  end

  always_comb begin
    effect_ok_o = step_effect;
    if (eff_q) begin
      unique case (eff_op_q)
        CTX_OP_STAGE: begin
          effect_ok_o = effect_ok_o && state_i == CS_LOADING && 32'(target_i) == 32'(eff_arg_q) &&
              !target_valid_i && !crc_written_i;
        end
        CTX_OP_COMMIT: effect_ok_o = effect_ok_o && state_i == CS_CHECKING;
        CTX_OP_ABORT: begin
          effect_ok_o = effect_ok_o && (eff_late_q ?
              (state_i == CS_LOADING && result_i == ERR_ABORT_CMD) : state_i == CS_IDLE);
        end
        CTX_OP_QUARANTINE: begin
          effect_ok_o = effect_ok_o && quarantined_i[eff_arg_q[MODULE_IDX_BITS-1:0]] &&
              (!eff_target_q || (state_i == CS_LOADING && result_i == ERR_ABORT_QUAR));
        end
        default: ;
      endcase
    end
    effect_ok_o = exempt || effect_ok_o;
  end

  // ---------------------------------------------------------------- CLEAR done within its bound
  logic clr_wait_q;
  logic clr_staging_q;
  logic [STEP_BITS-1:0] clr_steps_q;  // steps since the CLEAR's step, this one not counted

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clr_wait_q <= 1'b0;
      clr_staging_q <= 1'b0;
      clr_steps_q <= '0;
    end else if (step_i && clear_start_i && clear_cmd_i) begin
      clr_wait_q <= 1'b1;
      clr_staging_q <= 32'(clear_bank_i) == STAGING_BANK;
      clr_steps_q <= '0;
    end else if (clr_wait_q && step_i) begin
      if (clear_done_i) clr_wait_q <= 1'b0;
      else if (clr_steps_q != '1) clr_steps_q <= clr_steps_q + STEP_BITS'(1);
    end
  end

  // at the step cycle s+d, d = clr_steps_q + 1, the report must be there once d reaches the bound
  assign clear_ok_o = exempt || !(clr_wait_q && step_i) || clear_done_i ||
      32'(clr_steps_q) + 1 < (clr_staging_q ? CLEAR_STAGING_STEPS : CLEAR_MODULE_STEPS);

  // ---------------------------------------------------------------- ownership
  logic owner_sel;
  always_comb begin
    owner_sel = 1'b1;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (sel_staging_i[m] && !(target_valid_i && 32'(target_i) == m)) owner_sel = 1'b0;
    end
  end
  // the target names a module only from SWAP to RETURN, changes only at a STAGE's step
  assign owner_ok_o = exempt || ((!target_valid_i || in_seq(state_i)) && owner_sel &&
      (target_i == target_prev_q || (eff_q && eff_op_q == CTX_OP_STAGE)));

`ifndef FORMAL
  a_ctx_seq_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_ok_o)
  else $error("SWAP sequence: state %0d at %0d steps after SWAP", state_i, seq_steps_q);
  a_ctx_seq_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_bound_ok_o)
  else $error("SWAP sequence not IDLE %0d steps after SWAP (state %0d)", seq_steps_q, state_i);
  a_ctx_cmd_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) effect_ok_o)
  else $error("command op %0d arg %0d: effect missing at its step (state %0d)", eff_op_q, eff_arg_q, state_i);
  a_ctx_clear_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_ok_o)
  else $error("CLEAR not done %0d steps after its step", clr_steps_q + 1);
  a_ctx_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_ok_o)
  else $error("select %b or target %0d/%0d outside the commit (state %0d)", sel_staging_i,
              target_valid_i, target_i, state_i);
`endif
endmodule

// Views of the context store, bound to trl_ctx: module m's views show its own bank, or staging only
// while its frame select is set and the commit target names m; the target names a module only from
// SWAP to RETURN, and a module's select is set only while the target names it; the stream row is
// (phase - 2) mod 10 and always 0..9 (what the check proof assumes).
module trl_formal_view_props
  import trl_pkg::*;
#(
    parameter bit FORCE_EXEMPT = 1'b0  // sims: select or target written by backdoor
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  locked_i,
    input  logic          [PHASE_BITS-1:0]                        phase_i,
    input  logic          [  ROW_BITS-1:0]                        row_i,
    input  logic          [NUM_MODULES-1:0]                       l1_sel_i,
    input  logic          [NUM_MODULES-1:0]                       l2_sel_i,
    input  logic          [NUM_MODULES-1:0][DATA_BITS-1:0]        l1_word_i,
    input  logic          [NUM_MODULES-1:0][DATA_BITS-1:0]        l1_param_i,
    input  logic          [NUM_MODULES-1:0][1:0]                  l1_uncorr_i,
    input  logic          [NUM_MODULES-1:0][CTX_L2_WORDS-1:0][DATA_BITS-1:0] l2_word_i,
    input  logic          [NUM_MODULES-1:0][DATA_BITS-1:0]        l2_param_i,
    input  logic          [NUM_MODULES-1:0][CTX_L2_WORDS:0]       l2_uncorr_i,
    input  logic          [NUM_BANKS-1:0][CTX_WORDS-1:0][DATA_BITS-1:0] bank_data_i,  // decoded, presented
    input  logic          [NUM_BANKS-1:0][CTX_WORDS-1:0]          bank_uncorr_i,
    input  logic                                                  flags_on_i,    // post-reset clear done
    input  logic                                                  target_valid_i,
    input  logic          [MODULE_IDX_BITS-1:0]                   target_i,
    input  logic          [NUM_MODULES-1:0]                       sel_staging_i,
    input  logic                                                  target_en_i,   // the commit FSM's loads
    input  logic                                                  sel_en_i,
    input  commit_state_e                                         state_i,
    output logic          [NUM_MODULES-1:0]                       view_ok_o,
    output logic                                                  owner_ok_o,
    output logic                                                  row_ok_o
);
  logic [1:0] locked_age_q;  // cycles locked, saturating at 2
  logic [NUM_MODULES-1:0] sel_prev_q;
  logic tv_prev_q;
  logic [MODULE_IDX_BITS-1:0] target_prev_q;
  logic target_en_prev_q;
  logic sel_en_prev_q;
  logic backdoor_q;
  logic backdoor_now;  // select or target changed without the commit FSM's load
  logic [ROW_BITS-1:0] row_expected;
  logic forced;  // a phase outside 0..9 (phase restart, simulation): no row is expected of it

`ifdef FORMAL
  assign forced = 1'b0;
`else
  assign forced = phase_i > PHASE_BITS'(CYCLES_PER_XING - 1);
`endif

  assign backdoor_now = FORCE_EXEMPT && ((!target_en_prev_q && (target_valid_i != tv_prev_q ||
      target_i != target_prev_q)) || (!sel_en_prev_q && sel_staging_i != sel_prev_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_age_q <= '0;
      sel_prev_q <= '0;
      tv_prev_q <= 1'b0;
      target_prev_q <= '0;
      target_en_prev_q <= 1'b0;
      sel_en_prev_q <= 1'b0;
      backdoor_q <= 1'b0;
    end else begin
      if (!locked_i || forced) locked_age_q <= '0;
      else if (locked_age_q != 2'd2) locked_age_q <= locked_age_q + 2'd1;
      sel_prev_q <= sel_staging_i;
      tv_prev_q <= target_valid_i;
      target_prev_q <= target_i;
      target_en_prev_q <= target_en_i;
      sel_en_prev_q <= sel_en_i;
      if (backdoor_now) begin
        backdoor_q <= 1'b1;
      end else if (state_i == CS_IDLE && !target_valid_i && sel_staging_i == '0) begin
        backdoor_q <= 1'b0;
      end
    end
  end

  assign row_expected = (phase_i >= PHASE_BITS'(STREAM_LAT)) ? ROW_BITS'(phase_i - PHASE_BITS'(STREAM_LAT)) :
      ROW_BITS'(phase_i + PHASE_BITS'(CTX_ROWS - STREAM_LAT));
  assign row_ok_o = row_i < ROW_BITS'(CTX_ROWS) &&
      (locked_age_q != 2'd2 || forced || row_i == row_expected);

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      logic hit;
      int unsigned l1_bank;
      int unsigned l2_bank;
      hit = target_valid_i && 32'(target_i) == m;
      l1_bank = (l1_sel_i[m] && hit) ? STAGING_BANK : m;
      l2_bank = (l2_sel_i[m] && hit) ? STAGING_BANK : m;
      view_ok_o[m] = l1_word_i[m] == bank_data_i[l1_bank][0] &&
          l1_param_i[m] == bank_data_i[l1_bank][CTX_PARAM_WORD] &&
          l1_uncorr_i[m] == ({bank_uncorr_i[l1_bank][CTX_PARAM_WORD], bank_uncorr_i[l1_bank][0]} &
                             {2{flags_on_i}}) &&
          l2_word_i[m] == bank_data_i[l2_bank][CTX_L2_WORDS:1] &&
          l2_param_i[m] == bank_data_i[l2_bank][CTX_PARAM_WORD] &&
          l2_uncorr_i[m] == ({bank_uncorr_i[l2_bank][CTX_PARAM_WORD], bank_uncorr_i[l2_bank][CTX_L2_WORDS:1]} &
                             {(CTX_L2_WORDS + 1){flags_on_i}});
    end
  end

  logic sel_owned;
  always_comb begin
    sel_owned = 1'b1;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (sel_staging_i[m] && !(target_valid_i && 32'(target_i) == m)) sel_owned = 1'b0;
    end
  end
  assign owner_ok_o = backdoor_now || (FORCE_EXEMPT && backdoor_q) ||
      (sel_owned && (!target_valid_i || state_i == CS_SWAP || state_i == CS_COPY || state_i == CS_RETURN));

`ifndef FORMAL
  a_ctx_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &view_ok_o)
  else $error("view of modules %b not its own bank, or staging without select and target", ~view_ok_o);
  a_ctx_view_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owner_ok_o)
  else $error("select %b or target %0d/%0d outside SWAP..RETURN (state %0d)", sel_staging_i,
              target_valid_i, target_i, state_i);
  a_ctx_stream_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_ok_o)
  else $error("stream row %0d at phase %0d", row_i, phase_i);
`endif
endmodule
