// Top-level tests of the I2C target's line conditioning (Slow control, Line conditioning): a
// reset inside another device's transfer, zero-hold SDA changes on ringing SCL falls.

// Register addresses (16 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int LINE_OTHER_ACK_FALL = 8;  // other_read_txn: the fall that opens the device's ACK slot
localparam int LINE_OTHER_FALLS = 9 + 9 * 7;  // its slots, with seven data bytes
localparam int LINE_HELD_AFTER = 100;  // cycles the held phase lasts after the reset's release
localparam int LINE_PROFILE = -1;  // start(): context profile and threshold bound of the relocks
localparam int LINE_MAX_THRESHOLD = 2;

int line_accesses = 20;  // i2c_scl_ring: +I2C_ACCESSES=n

// Reset from the cycle being driven, held n_low cycles, while a transfer is on the pins: the
// bookkeeping of bring_up (which waits for the pins to be idle), the model reset on that cycle.
task automatic line_reset(input int n_low);
  /*verilator no_inline_task*/
  rst_n = 1'b0;
  read_cmp(1);
  trl_model_reset(NUM_MODULES);
  fc_class_at.delete();
  locked   = 0;
  lock_req = 0;
  reg_q.delete();
  if (reg_cur != null) begin
    reg_cur.done = 1;
    reg_cur.dropped = 1;
    reg_cur = null;
  end
  i2c_expect_q.delete();
  mon_cur = null;
  i2c_rise_cycle = -1;
  next_write_xing = 0;
  fc_sched.delete();
  fc_off_sched.delete();
  fc_off_code.delete();
  fc_noise_sched.delete();
  fc_off_all = 0;
  sched_quar.delete();
  sched_sel.delete();
  impulse_at.delete();
  st_quar = '1;
  st_sel = '0;
  commit_target = -1;
  for (int m = 0; m < NUM_MODULES; m++) begin
    align_delay[m] = 0;
    miss_count[m]  = 0;
    lat_pending[m].delete();
  end
  n_fc_invalid = 0;
  n_fc_offphase = 0;
  relock_allowed = 0;
  relock_trip_xing = -1;
  n_train_seen = 0;
  repeat (n_low) tick();
  rst_n = 1'b1;
  tick();
endtask

// After line_reset: the bank clear, the banks loaded again and the lock, as start() does.
task automatic line_relock();
  /*verilator no_inline_task*/
`ifndef TB_TOP_NETLIST
  for (int k = 0; dut.u_ctx.clear_done !== 1'b1; k++) begin
    if (k > 200) begin
      fail("clear_done not seen 200 cycles after reset");
      return;
    end
    tick();
  end
  load_contexts(LINE_PROFILE, LINE_MAX_THRESHOLD);
`endif
  lock(FC_IDLE);
endtask

// ---------------------------------------------------------------- reset in another device's transfer
// The controller reads from another device (the bench playing it); its data bytes spell [own
// address W] [pointer 0x0008, CTRL] [0x03A55A01]. The slot opened by fall number fall of that
// transfer (tb_i2c_ctrl other_read_txn) holds SCL high (low: held_low) for offset + n_low + 100
// cycles, rst_ni low for n_low cycles offset cycles into it. A transfer under way when reset ends
// is not joined (Slow control, Line conditioning): i2c_sda_oe_o 0 throughout, no register-bus
// request; the banks are loaded and the block locked meanwhile, every frame after against the
// model; then CTRL reads 0 by backdoor and through the pins.
task automatic line_reset_case(input int fall, input bit held_low, input int offset,
                               input int n_low);
  /*verilator no_inline_task*/
  logic [7:0] data[$];
  logic [7:0] own_w;  // a queue's concatenation takes its operands as elements
  logic [6:0] other;
  int unsigned v;
  int n_oe;
  bit done;
  string what;
  reg_op rd[$];
  what = $sformatf(
      "i2c_reset_foreign fall %0d (SCL %s) +%0d cycles, %0d low",
      fall,
      held_low ? "low" : "high",
      offset,
      n_low
  );
  do other = 7'(lcg_range(rng, 8, 119)); while (other == i2c_addr);
  own_w = {i2c_addr, 1'b0};
  data = {own_w, 8'h00, 8'h08, 8'h01, 8'h5A, 8'hA5, 8'h03};
  reg_path = PATH_BACKDOOR;
  i2c_raw_begin();
  u_i2c_ctrl.pause_fall = u_i2c_ctrl.n_falls + fall;
  u_i2c_ctrl.pause_low = held_low;
  u_i2c_ctrl.pause_cycles = offset + n_low + LINE_HELD_AFTER;
  n_oe = 0;
  done = 0;
  fork
    begin
      u_i2c_ctrl.other_read_txn(other, data);
      done = 1;
    end
    begin
      while (!u_i2c_ctrl.in_pause) tick();
      repeat (offset) tick();
      line_reset(n_low);
      line_relock();
    end
    while (!done) begin
      tick();
      if (i2c_sda_oe !== 1'b0 && n_oe++ == 0)
        fail($sformatf("%s: i2c_sda_oe_o %b in another device's transfer", what, i2c_sda_oe));
    end
  join
  u_i2c_ctrl.pause_fall = -1;
  i2c_raw_end();  // the bus monitor failed on any request
  run_xings(1);
  reg_read(REG_CTRL, v, 0);  // against the model's reset value
  if (v != 0) fail($sformatf("%s: CTRL reads %08h, reset value 0", what, v));
  i2c_raw_begin();
  rd = {i2c_op(0, REG_CTRL, 0, 0)};
  i2c_read_words(REG_CTRL, rd);
  i2c_raw_end();
  if (!rd[0].req_seen || rd[0].rsp_rdata != 0)
    fail($sformatf(
         "%s: CTRL through the pins %08h (request %0d)", what, rd[0].rsp_rdata, rd[0].req_seen));
  $display("FIGURE %s: i2c_sda_oe_o high %0d cycles, CTRL %08h", what, n_oe, v);
endtask

// In the device's ACK slot (SCL high, SDA low) at 20, 35, 50 cycles for 4, 8, 12 cycles; then
// address bit 7, data bit 7, a controller ACK, the final NACK (SCL high), a data bit's SCL-low
// phase and two drawn places.
task automatic test_i2c_reset_foreign();
  /*verilator no_inline_task*/
  int offsets  [3] = '{20, 35, 50};
  int lengths  [3] = '{4, 8, 12};
  int fall;
  bit held_low;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.0;
  foreach (offsets[i])
    foreach (lengths[j]) line_reset_case(LINE_OTHER_ACK_FALL, 0, offsets[i], lengths[j]);
  line_reset_case(0, 0, lcg_range(rng, 20, 50), lcg_range(rng, 4, 12));
  line_reset_case(9, 0, lcg_range(rng, 20, 50), lcg_range(rng, 4, 12));
  line_reset_case(17 + 9 * 2, 0, lcg_range(rng, 20, 50), lcg_range(rng, 4, 12));
  line_reset_case(17 + 9 * 6, 0, lcg_range(rng, 20, 50), lcg_range(rng, 4, 12));
  line_reset_case(9 + 9 * 3 + 2, 1, lcg_range(rng, 20, 50), lcg_range(rng, 4, 12));
  for (int k = 0; k < 2; k++) begin
    fall = lcg_range(rng, 0, LINE_OTHER_FALLS - 1);
    held_low = lcg_range(rng, 0, 1) == 1;
    line_reset_case(fall, held_low, lcg_range(rng, 20, 50), lcg_range(rng, 4, 12));
  end
endtask

// ---------------------------------------------------------------- ringing SCL falls
// Zero hold with a ringing SCL fall (Slow control, Line conditioning: an SDA change is data when
// SCL falls within the START/STOP window after it). A write of 0x00000025 to CTRL whose data byte 0 bit 2 rises
// on a ringing fall; a read of a TEST_PATTERN word holding 0x12345679 whose byte 0 the controller
// ACKs (SDA falls: bit 0 of 0x79 is 1) on a ringing fall; then random configuration writes and
// reads through the pins with every fall ringing, 50 ns spikes in 30 % of the windows for the
// second half. Every answer against the model; set-up and read-backs of the two cases by backdoor.
task automatic line_ring_edge(input int want, input string what);
  /*verilator no_inline_task*/
  if (u_i2c_ctrl.ring_sda_edge != want)
    fail($sformatf(
         "%s: SDA %s on the ringing fall",
         what,
         (u_i2c_ctrl.ring_sda_edge == 0) ? "kept" : (u_i2c_ctrl.ring_sda_edge > 0) ? "rose" : "fell"
         ));
endtask

task automatic test_i2c_scl_ring(input int n_accesses);
  /*verilator no_inline_task*/
  int unsigned v;
  int ptr;
  int rings;
  reg_op op;
  reg_op rd[$];
  reg_path = PATH_BACKDOOR;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.0;
  set_state('0, '0);
  // falls of the write: 0..26 address and pointer, 27 + 7 - i bit i of data byte 0
  i2c_raw_begin();
  u_i2c_ctrl.ring_fall = u_i2c_ctrl.n_falls + 27 + 7 - 2;
  i2c_write_words(REG_CTRL, {i2c_op(1, REG_CTRL, 32'h0000_0025, 0)});
  i2c_raw_end();
  line_ring_edge(1, "i2c_scl_ring CTRL write");
  run_xings(1);
  reg_read(REG_CTRL, v, 0);
  if (v != 1) fail($sformatf("i2c_scl_ring: CTRL reads %08h after 0x00000025, expected 1", v));
  // falls of the read: 0..26 address and pointer, 27 repeated START, 28..36 address R, 37..44
  // byte 0, 45 its ACK
  ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 1);
  reg_write(ptr, 32'h1234_5679, 0);
  run_xings(1);
  i2c_raw_begin();
  u_i2c_ctrl.ring_fall = u_i2c_ctrl.n_falls + 45;
  rd = {i2c_op(0, ptr, 0, 0)};
  i2c_read_words(ptr, rd);
  i2c_raw_end();
  u_i2c_ctrl.ring_fall = -1;
  line_ring_edge(-1, "i2c_scl_ring TEST_PATTERN read");
  if (rd[0].rsp_rdata != 32'h0234_5679)  // TEST_PATTERN keeps [26:0]
    fail($sformatf(
         "i2c_scl_ring: TEST_PATTERN %04h read %08h through the pins", ptr, rd[0].rsp_rdata));
  $display(
      "FIGURE i2c_scl_ring: CTRL %08h after a ring on bit 2 of byte 0, TEST_PATTERN %08h after a ring on the ACK of byte 0",
      v, rd[0].rsp_rdata);
  // every fall rings
  rings = u_i2c_ctrl.n_rings;
  u_i2c_ctrl.ring_on = 1;
  reg_path = PATH_I2C;
  for (int i = 0; i < n_accesses; i++) begin
    if (i == n_accesses / 2) u_i2c_ctrl.spike_pct = 30;
    repeat (lcg_range(rng, 0, 40)) tick();
    do random_config_write(-1); while (reg_q.size() == 0);  // it draws no access at times
    op = reg_q[$];
    reg_wait_done(op);
    if (op.write && op.model_err == ERR_ALIGN_ACTIVE) reg_write(REG_ERR_CODE, 0, 0);
  end
  u_i2c_ctrl.ring_on   = 0;
  u_i2c_ctrl.spike_pct = 0;
  $display("FIGURE i2c_scl_ring: %0d accesses through the pins, %0d ringing falls, %0d spikes",
           n_accesses, u_i2c_ctrl.n_rings - rings, u_i2c_ctrl.n_spikes);
  if (u_i2c_ctrl.n_rings - rings < 50 * n_accesses)  // 63 falls or more per access
    fail($sformatf("%0d ringing falls for %0d accesses", u_i2c_ctrl.n_rings - rings, n_accesses));
endtask

function automatic bit i2c_line_test_known(input string name);
  return name == "i2c_reset_foreign" || name == "i2c_scl_ring";
endfunction

task automatic run_i2c_line_test(input string name);
  /*verilator no_inline_task*/
  void'($value$plusargs("I2C_ACCESSES=%d", line_accesses));
  start(LINE_PROFILE, LINE_MAX_THRESHOLD, FC_IDLE);
  case (name)
    "i2c_reset_foreign": test_i2c_reset_foreign();
    "i2c_scl_ring": test_i2c_scl_ring(line_accesses);
    default: ;
  endcase
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
