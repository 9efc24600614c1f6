// ABORT and QUARANTINE of the target requested around an ARMED commit's orbit-boundary step:
// on the step's own cycle (where the specification allows two outcomes) and the cycles either side.
// Frames and register answers against the model throughout.

/* verilator lint_off WIDTHEXPAND */
localparam int SPEC_ABORT_QUAR = 'h14;  // Refusals table
localparam int SPEC_COMMITTED = 'h01;  // Commit results and errors
localparam int STEP_ORBIT_LEN = 4095;  // no boundary but the BCRs the test sends
localparam int STEP_CASES = 6;  // {ABORT, QUARANTINE} x {(x-1, 9), (x, 0), (x, 1)}

// A CTX_CMD write requested on (x, 0), the cycle of step x - 1, through the register-bus
// backdoor. The model holds no request on that cycle (its settle rule leaves the answer open), so
// it is given the reading the DUT took, seen in the commit FSM state after the step (Test access):
// still ARMED, the command checked before the FSM's transition, which is the same command
// requested on (x-1, 9) (in force from x, accepted before step x - 1); SWAP, after it: the
// request on (x, 0) with the model's step x - 1 run. The answer is then checked against the model.
task automatic step_cycle_cmd(input int x, input int unsigned data, output reg_op op,
                              output bit swapped);
  /*verilator no_inline_task*/
  run_to(x - 2, 0);
  // a read compare or another request would run the model's store past step x - 1
  while (reg_q.size() != 0 || !bus_free() || read_cmp_q.size() != 0) tick();
  if (xing >= x - 1) fail("register bus not idle before the step's cycle");
  run_to(x, 1);  // (x, 0) driven: a request set now is sampled by the edge that ends it
  op = new;
  op.write = 1;
  op.addr = REG_CTX_CMD;
  op.data = data;
  op.at_xing = x;
  op.at_phase = 0;
  op.req_xing = x;
  op.req_phase = 0;
  op.req_cycle = cycle - 1;
  op.req_seen = 1;
  op.expect_code = -1;
  if (!bd_force) fail("register-bus backdoor not forcing");
  bd_req_valid = 1'b1;
  bd_req_write = 1'b1;
  bd_req_addr = 16'(REG_CTX_CMD);
  bd_req_wdata = data;
  reg_cur = op;  // the engine takes the answer (reg_complete) and ends the request next cycle
  reg_wait = 0;
  @(posedge clk);  // step x - 1
  #0.5;
  swapped = dut.u_ctx.u_commit.u_state.copy_q[0] == CS_SWAP;
  if (swapped) op.model_err = trl_model_reg_write(x, 0, REG_CTX_CMD, data);
  else op.model_err = trl_model_reg_write(x - 1, CYCLES_PER_XING - 1, REG_CTX_CMD, data);
  if (op.model_err == 0) write_commit_xing[x] = 1;
  next_write_xing = x + 1;
  reg_wait_done(op);
endtask

// One case: COMMIT m, a BCR in crossing x - 1 (BC(x - 1) = 0, so step x - 1 is the boundary),
// the command requested on (x - 1, 9), (x, 0) or (x, 1) by pos 0, 1, 2. m is quarantined first,
// so a SWAP shows in its frames (released, reading staging). Allowed, by the specification:
//   (x-1, 9): accepted, no SWAP, LOADING at step x with ABORT_CMD or ABORT_QUAR;
//   (x, 0):   as (x-1, 9), or the SWAP at step x - 1 with the ABORT refused (CMD_REFUSED) or
//             the QUARANTINE accepted as a plain one (m quarantined from frame x), to IDLE;
//   (x, 1):   SWAP at step x - 1; ABORT refused, QUARANTINE accepted; IDLE, COMMITTED.
task automatic abort_step_case(input int m, input int op_code, input int pos, input int salt);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int unsigned data;
  int unsigned err_code;
  int unsigned err_status;
  logic [NUM_MODULES-1:0] q;
  int k;
  int j;
  int x;
  int sw_m;
  int sw_before;
  int sw_after;
  bit swapped;
  bit want_swap;
  int want_result;
  int want_code;
  string what;
  reg_op op;
  data = ctx_word(op_code, (op_code == CTX_OP_QUARANTINE) ? m : 0);
  what = $sformatf(
      "%s on %s",
      pick(
          op_code == CTX_OP_ABORT, "ABORT", "QUARANTINE"
      ),
      pick(
          pos == 0, "(x-1, 9)", pick(pos == 1, "(x, 0)", "(x, 1)")
      )
  );
  ctx_status(v);
  if (st_of(v) == CS_IDLE) begin
    stage_open(m);
    make_image(32'h3E00 + salt, -1, img);
    stage_fill(img, 0);
  end else if (st_of(v) != CS_LOADING) begin
    fail($sformatf("%s: CTX_STATUS %08h before the COMMIT", what, v));
    return;
  end
  ctx_cmd(CTX_OP_QUARANTINE, m, 0);
  reg_write(REG_ERR_CODE, 0, 0);
  reg_write(REG_ERR_STATUS, 32'hFF, 0);
  sw_before = trl_model_last_swap(sw_m);
  commit_at(m, xing + 1, k, j);
  x = k + 4 + lcg_range(rng, 0, 2);  // boundary x - 1 >= k + 3
  fc_sched[x-1] = FC_BCR;
  case (pos)
    0:
    ctx_cmd_at(x - 1, CYCLES_PER_XING - 1, op_code, (op_code == CTX_OP_QUARANTINE) ? m : 0, 0, op);
    1: step_cycle_cmd(x, data, op, swapped);
    default:
    ctx_cmd_at(x, 1, op_code, (op_code == CTX_OP_QUARANTINE) ? m : 0,
               (op_code == CTX_OP_ABORT) ? SPEC_CMD_REFUSED : 0, op);
  endcase
  if (op.req_xing != ((pos == 0) ? x - 1 : x) || op.req_phase != ((pos == 0) ? 9 : pos - 1))
    fail($sformatf(
         "%s: requested on (%0d, %0d), not the planned cycle", what, op.req_xing, op.req_phase));
  want_swap = (pos == 2) || (pos == 1 && swapped);
  if (want_swap) begin
    want_result = SPEC_COMMITTED;
    want_code   = (op_code == CTX_OP_ABORT) ? SPEC_CMD_REFUSED : 0;
    if (pos == 1 && (op.rsp_ok ? 0 : op.rsp_err) != want_code)
      fail($sformatf(
           "%s: SWAP at step %0d, answer ok %0d err %02h", what, x - 1, op.rsp_ok, op.rsp_err));
    run_to(x + 1, 2);
    poll_state(CS_IDLE, 18, v);
  end else begin
    want_result = (op_code == CTX_OP_ABORT) ? SPEC_ABORT_CMD : SPEC_ABORT_QUAR;
    want_code   = (op_code == CTX_OP_ABORT) ? 0 : SPEC_ABORT_QUAR;
    if (!op.rsp_ok) fail($sformatf("%s: refused (%02h) and no SWAP", what, op.rsp_err));
    run_to(x + 1, 2);
    poll_state(CS_LOADING, 2, v);
  end
  read_quar(q);
  reg_read(REG_ERR_CODE, err_code, 0);
  reg_read(REG_ERR_STATUS, err_status, 0);
  sw_after = trl_model_last_swap(sw_m);
  $display(
      "FIGURE ctx_abort_step: %s, boundary %0d, COMMIT step %0d: requested (%0d, %0d), ok %0d err %02h, SWAP %0d (model %0d), STATE %s, RESULT %02h, module %0d quarantined %0d, ERR_CODE %08h",
      what, x - 1, k, op.req_xing, op.req_phase, op.rsp_ok, op.rsp_err, want_swap,
      sw_after != sw_before, state_name(st_of(v)), result_of(v), m, q[m], err_code);
  if (result_of(v) != want_result)
    fail($sformatf("%s: RESULT %02h, expected %02h", what, result_of(v), want_result));
  if (want_swap && (sw_after != x - 1 || sw_m != m))
    fail(
        $sformatf(
        "%s: the model swaps module %0d at %0d, expected %0d at %0d", what, sw_m, sw_after, m, x - 1
        ));
  if (!want_swap && sw_after != sw_before) fail($sformatf("%s: the model swapped", what));
  // released by the SWAP unless the QUARANTINE came after it
  if (q[m] != (!want_swap || op_code == CTX_OP_QUARANTINE))
    fail($sformatf("%s: module %0d quarantined %0d", what, m, q[m]));
  if (want_code == 0 && err_code != 0) fail($sformatf("%s: ERR_CODE %08h", what, err_code));
  if (want_code != 0 && err_code != {REG_CTX_CMD, 8'h00, 8'(want_code)})
    fail($sformatf(
         "%s: ERR_CODE %08h, expected code %02h at %04h", what, err_code, want_code, REG_CTX_CMD));
  if (err_status[ERRS_COMMIT] != (want_code == SPEC_ABORT_QUAR) ||
      err_status[ERRS_REG] != (want_code == SPEC_CMD_REFUSED))
    fail($sformatf("%s: ERR_STATUS %02h", what, err_status));
endtask

// +STEP_CASES=mask selects cases (bit 3 op + pos, op 0 ABORT, 1 QUARANTINE); all by default.
task automatic test_ctx_abort_step();
  /*verilator no_inline_task*/
  int m;
  int mask;
  int n_run;
  mask = (1 << STEP_CASES) - 1;
  void'($value$plusargs("STEP_CASES=%d", mask));
  set_state('0, '0);
  orbit_setup(STEP_ORBIT_LEN);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  n_run = 0;
  for (int c = 0; c < STEP_CASES; c++) begin
    if (!mask[c]) continue;
    abort_step_case(m, (c < 3) ? CTX_OP_ABORT : CTX_OP_QUARANTINE, c % 3, c);
    n_run++;
  end
  $display("FIGURE ctx_abort_step: %0d cases, module %0d", n_run, m);
endtask

task automatic run_ctx_step_test();
  /*verilator no_inline_task*/
  mod_state_by_model = 1;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  ctx_start(-1);
  test_ctx_abort_step();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
