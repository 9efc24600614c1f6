// Assertions of trl_ctx_commit, bound to it: how SWAP, ARMED and the sequence flags are entered,
// the commit target, one pending command kept to its step, starts only at a step.
module trl_ctx_commit_sva
  import trl_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             step_i,
    input logic                             bc_zero_i,
    input commit_state_e                    st_q_i,
    input commit_state_e                    st_d_i,
    input logic                             armed_ok_q_i,
    input logic                             armed_ok_d_i,
    input logic                             chk_run_q_i,
    input logic                             seq_ok_q_i,
    input logic                             seq_ok_d_i,
    input logic                             swap_block_i,
    input logic                             check_done_i,
    input logic          [             7:0] check_code_i,
    input logic                             swap_entry_i,      // step from ARMED into SWAP
    input logic                             target_en_i,
    input logic                             target_valid_d_i,
    input logic                             cmd_commit_i,
    input logic          [ CTX_OP_BITS-1:0] cmd_commit_op_i,   // of the committing write
    input logic          [CTX_ARG_BITS-1:0] cmd_commit_arg_i,
    input logic                             cmd_pending_i,     // accepted, waiting for its step
    input logic          [ CTX_OP_BITS-1:0] cmd_op_i,          // the pending command
    input logic          [CTX_ARG_BITS-1:0] cmd_arg_i,
    input logic                             cmd_ok_i,
    input logic                             chk_start_i,
    input logic                             clr_start_i,
    input logic                             clear_free_i
);
  function automatic logic in_seq(input commit_state_e s);
    return (s == CS_SWAP) || (s == CS_COPY) || (s == CS_RETURN);
  endfunction

  // SWAP is entered only from ARMED, and ARMED only by a passing check of a started commit.
  a_swap_from_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (st_d_i == CS_SWAP) && (st_q_i != CS_SWAP) |-> step_i && (st_q_i == CS_ARMED) && armed_ok_q_i
      && !swap_block_i && bc_zero_i);
  a_armed_by_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      armed_ok_d_i && !armed_ok_q_i |-> step_i && (st_q_i == CS_CHECKING)
      && chk_run_q_i && check_done_i && (check_code_i == ERR_NONE));
  a_seq_from_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_ok_d_i && !seq_ok_q_i |-> swap_entry_i);

  // The commit target names its module as valid only from SWAP to the end of RETURN.
  a_target_in_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      target_en_i && target_valid_d_i |-> in_seq(
      st_d_i
  ));

  // At most one command pending; a command applies only at a step.
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_commit_i |-> !cmd_pending_i || step_i);

  // The last committed command, kept here from the write itself: it waits for the next step made,
  // across a phase restart too (no step from the forced value to step 0 of the new lock).
  logic                    due_q;
  logic [ CTX_OP_BITS-1:0] due_op_q;
  logic [CTX_ARG_BITS-1:0] due_arg_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      due_q     <= 1'b0;
      due_op_q  <= '0;
      due_arg_q <= '0;
    end else if (cmd_commit_i) begin
      due_q     <= 1'b1;
      due_op_q  <= cmd_commit_op_i;
      due_arg_q <= cmd_commit_arg_i;
    end else if (step_i) begin
      due_q <= 1'b0;
    end
  end

  // A committed command is never overwritten before a step applies it, and no request is accepted
  // while it waits for a step other than this cycle's.
  a_cmd_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_commit_i |-> !due_q || step_i);
  a_cmd_wait_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_q && !step_i |-> !cmd_ok_i);
  // The command applied at a step is the one committed last, and none is applied without one.
  a_cmd_applied_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_i |-> (cmd_pending_i == due_q)
      && (!due_q || ((cmd_op_i == due_op_q) && (cmd_arg_i == due_arg_q))));
  a_check_start_at_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_start_i |-> step_i);
  a_clear_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clr_start_i |-> step_i && clear_free_i);
endmodule
