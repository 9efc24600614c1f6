// Top-level tests of the I2C target's line conditioning (Interface specification, Slow control): a
// reset inside another device's transfer, zero-hold SDA changes on ringing SCL falls, two SDA
// edges within one START/STOP window.

// Register addresses (16 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int LINE_OTHER_ACK_FALL = 8;  // other_read_txn: the fall that opens the device's ACK slot
localparam int LINE_OTHER_FALLS = 9 + 9 * 7;  // its slots, with seven data bytes
localparam int LINE_HELD_AFTER = 100;  // cycles the held phase lasts after the reset's release
localparam int LINE_PROFILE = -1;  // start(): context profile and threshold bound of the relocks
localparam int LINE_MAX_THRESHOLD = 2;
localparam realtime LINE_T_SU_STO = 260.0;  // the controller's tSU;STO and tSU;STA, ns
localparam realtime LINE_T_CLK = 2.5;

int line_accesses = 20;  // i2c_scl_ring: +I2C_ACCESSES=n
int line_rounds = 3;  // i2c_double_edge: +I2C_ROUNDS=n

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
// is not joined (Interface specification, Slow control): i2c_sda_oe_o 0 throughout, no register-bus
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
// Zero hold with a ringing SCL fall (Interface specification, Slow control: an SDA change is data
// when SCL falls within the START/STOP window after it). A write of 0x00000025 to CTRL whose data
// byte 0 bit 2 rises on a ringing fall; a read of a TEST_PATTERN word holding 0x12345679 whose byte
// 0 the controller ACKs (SDA falls: bit 0 of 0x79 is 1) on a ringing fall; then random
// configuration writes and reads through the pins with every fall ringing, 50 ns spikes in 30 % of
// the windows for the second half. Every answer against the model; set-up and read-backs of the two
// cases by backdoor.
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

// ---------------------------------------------------------------- close SDA edges
// Two SDA edges in one SCL-high time, the second 26..45 cycles (plus up to one) after the first:
// the filter passes the level between them (24 samples), and the second falls inside the first's
// 48-cycle window, so the first takes effect at once and the second waits its own 48 (Slow
// control, Line conditioning). Both end a write 1..3 bytes into a word (STOP, START: PARTIAL_STOP;
// START, STOP: PARTIAL_RSTART) and a read in the controller's ACK slot (STOP, START) and NACK slot
// (START, STOP). The target's report is given to the model at the second edge.
function automatic realtime line_edge_gap();
  return real'(lcg_range(rng, 26, 45)) * LINE_T_CLK + real'(lcg_range(rng, 0, 2499)) / 1000.0;
endfunction

// After the caller's [address W] [pointer]: n_bytes bytes, then a clock of its own and, with SCL
// high, two close SDA edges: STOP then START when first_stop (a START in force after them), else
// START then STOP. 1..3 bytes: the partial word at ptr is reported, nothing written, no request.
task automatic line_write_edges(input int ptr, input int n_bytes, input bit first_stop,
                                input string what);
  /*verilator no_inline_task*/
  bit ack;
  for (int i = 0; i < n_bytes; i++) begin
    u_i2c_ctrl.send_byte(8'(lcg_next(rng)), ack);
    if (!ack) fail($sformatf("%s: byte %0d not ACKed", what, i));
  end
  u_i2c_ctrl.cond_edges(first_stop, 2, line_edge_gap(),
                        LINE_T_SU_STO + real'(lcg_range(rng, 0, 2499)) / 1000.0);
  // the first condition acts at the second edge, the newest the bench has seen
  trl_model_i2c_event(i2c_cond_xing, i2c_cond_phase, I2C_EVENT_SLACK,
                      first_stop ? int'(ERR_PARTIAL_STOP) : int'(ERR_PARTIAL_RSTART), ptr);
  i2c_check_expect(what);
endtask

// [address R] (after a START in force) and n bytes from the pointer, expected at ptr: one
// register-bus read per word, the pins' bytes against the bus's word (the bus against the model in
// the monitor). Every byte ACKed but the last; the last ACKed and ended by STOP, START in its ACK
// slot (no SCL fall ends the slot, so no further word is read) when edges_in_ack, else NACKed and
// ended by START, STOP. rd: the words as the bus returned them.
task automatic line_read_edges(input int ptr, input int n, input bit edges_in_ack,
                               input string what, output reg_op rd[$]);
  /*verilator no_inline_task*/
  logic [7:0] b;
  logic [7:0] bytes[$];
  bit ack;
  rd = {};
  for (int w = 0; w < (n + 3) / 4; w++) begin
    rd.push_back(i2c_op(0, (ptr + 4 * w) & 32'hFFFF, 0, 0));
    i2c_expect_q.push_back(rd[w]);
  end
  u_i2c_ctrl.send_byte({u_i2c_ctrl.addr, 1'b1}, ack);
  if (!ack) fail($sformatf("%s: address R not ACKed", what));
  for (int i = 0; i < n; i++) begin
    u_i2c_ctrl.recv_byte(b, i != n - 1 || edges_in_ack, i % 4 == 0);
    bytes.push_back(b);
  end
  u_i2c_ctrl.sda_edges(2, line_edge_gap());
  i2c_check_expect(what);
  foreach (bytes[i]) begin
    if (rd[i/4].req_seen && !rd[i/4].dropped && bytes[i] != 8'(rd[i/4].rsp_rdata >> (8 * (i % 4))))
      fail($sformatf("%s: byte %0d of the word at %04h %02h on the pins, the bus returned %08h",
                     what, i % 4, rd[i/4].addr, bytes[i], rd[i/4].rsp_rdata));
  end
  foreach (rd[w]) rd[w].done = 1;
endtask

// A word read through the pins against the value expected there.
function automatic void line_word_check(input reg_op rd, input int unsigned want,
                                        input string what);
  if (!rd.req_seen || rd.rsp_rdata != want)
    fail($sformatf("%s: the word at %04h reads %08h (request %0d), expected %08h", what, rd.addr,
                   rd.rsp_rdata, rd.req_seen, want));
endfunction

// Per round, on a TEST_PATTERN word set by backdoor:
//   [W ptr][m bytes] STOP,START [R][k + 1 bytes, ACKed] STOP,START [R][1 byte, NACKed] START,STOP
//   (PARTIAL_STOP; both reads at the word, the second at the next word after k = 3);
//   [W ptr][m' bytes] START,STOP, then START [R][1 byte] STOP (PARTIAL_RSTART; the read at the
//   word). m and m' walk 1..3 over the rounds, k 0..3 from a drawn start. ERR_CODE, ERR_STATUS
//   and the word (unwritten) checked after each. Then a whole word written through the pins and
//   read back through them.
task automatic test_i2c_double_edge(input int n_rounds);
  /*verilator no_inline_task*/
  int unsigned old_v;
  int unsigned v;
  int unsigned wr;
  int ptr;
  int m;
  int k;
  int k0;
  int edges_before;
  string what;
  logic [7:0] rd_bytes[$];
  reg_op rd[$];
  reg_path = PATH_BACKDOOR;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.0;
  set_state('0, '0);
  edges_before = u_i2c_ctrl.n_close_edges;
  k0 = lcg_range(rng, 0, 3);
  for (int r = 0; r < n_rounds; r++) begin
    // STOP, START after m bytes; a read ended in its ACK slot, one in its NACK slot
    ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 2);
    m = 1 + r % 3;
    k = (k0 + r) % 4;
    what = $sformatf("i2c_double_edge STOP, START after %0d bytes", m);
    reg_write(ptr, lcg_next(rng), 0);
    reg_write(ptr + 4, lcg_next(rng), 0);
    run_xings(1);  // the reads from the crossing after the writes' commit
    reg_read(ptr, old_v, 0);
    i2c_raw_begin();
    u_i2c_ctrl.address_ptr(ptr);
    line_write_edges(ptr, m, 1, what);
    line_read_edges(ptr, k + 1, 1, $sformatf("%s, read of %0d bytes", what, k + 1), rd);
    line_word_check(rd[0], old_v, what);
    line_read_edges((k == 3) ? ptr + 4 : ptr, 1, 0,
                    $sformatf("%s, read after STOP, START in the ACK slot of byte %0d", what, k), rd);
    i2c_raw_end();
    run_xings(2);  // status registers: events of earlier crossings
    i2c_event_check(ERR_PARTIAL_STOP, ptr, 0, what);
    reg_read(ptr, v, 0);
    if (v != old_v) fail($sformatf("%s: word %04h reads %08h, was %08h", what, ptr, v, old_v));
    $display("FIGURE %s: PARTIAL_STOP at %04h, read of %0d bytes ended by STOP, START in its ACK slot, then START, STOP in a NACK slot",
             what, ptr, k + 1);
    // START, STOP after m bytes; a new transfer reads from the pointer, left at the word
    ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 1);
    m = 1 + (r + 1) % 3;
    what = $sformatf("i2c_double_edge START, STOP after %0d bytes", m);
    reg_write(ptr, lcg_next(rng), 0);
    run_xings(1);
    reg_read(ptr, old_v, 0);
    i2c_raw_begin();
    u_i2c_ctrl.address_ptr(ptr);
    line_write_edges(ptr, m, 0, what);
    rd = {i2c_op(0, ptr, 0, 0)};
    i2c_expect_q.push_back(rd[0]);
    u_i2c_ctrl.read_txn(1, 0, rd_bytes);
    i2c_raw_end();
    if (rd[0].req_seen && rd_bytes[0] != rd[0].rsp_rdata[7:0])
      fail($sformatf("%s: byte 0 of the read at %04h %02h on the pins, %02h on the bus", what, ptr,
                     rd_bytes[0], rd[0].rsp_rdata[7:0]));
    line_word_check(rd[0], old_v, what);
    run_xings(2);
    i2c_event_check(ERR_PARTIAL_RSTART, ptr, 0, what);
    $display("FIGURE %s: PARTIAL_RSTART at %04h, the read from the pointer at the word, unwritten",
             what, ptr);
  end
  // a whole word through the pins, read back through them
  wr = lcg_next(rng) & 32'h07FF_FFFF;  // TEST_PATTERN keeps [26:0]
  i2c_raw_begin();
  i2c_write_words(ptr, {i2c_op(1, ptr, wr, 0)});
  rd = {i2c_op(0, ptr, 0, 0)};
  i2c_read_words(ptr, rd);
  i2c_raw_end();
  line_word_check(rd[0], wr, "i2c_double_edge whole word");
  $display("FIGURE i2c_double_edge: %08h written to %04h and read back through the pins", wr, ptr);
  $display("FIGURE i2c_double_edge: %0d close SDA edges, %0.3f..%0.3f ns after the one before",
           u_i2c_ctrl.n_close_edges - edges_before, u_i2c_ctrl.close_gap_min,
           u_i2c_ctrl.close_gap_max);
  if (u_i2c_ctrl.n_close_edges - edges_before != 4 * n_rounds)
    fail($sformatf("%0d close SDA edges, %0d expected", u_i2c_ctrl.n_close_edges - edges_before,
                   4 * n_rounds));
endtask

function automatic bit i2c_line_test_known(input string name);
  return name == "i2c_reset_foreign" || name == "i2c_scl_ring" || name == "i2c_double_edge";
endfunction

task automatic run_i2c_line_test(input string name);
  /*verilator no_inline_task*/
  void'($value$plusargs("I2C_ACCESSES=%d", line_accesses));
  void'($value$plusargs("I2C_ROUNDS=%d", line_rounds));
  start(LINE_PROFILE, LINE_MAX_THRESHOLD, FC_IDLE);
  case (name)
    "i2c_reset_foreign": test_i2c_reset_foreign();
    "i2c_scl_ring": test_i2c_scl_ring(line_accesses);
    "i2c_double_edge": test_i2c_double_edge(line_rounds);
    default: ;
  endcase
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
