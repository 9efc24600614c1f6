// Top-level tests of the I2C target's line conditioning (Interface specification, Slow control): a
// reset inside another device's transfer or released just before a line's edge, zero-hold SDA
// changes on ringing SCL falls, two SDA edges within one START/STOP window.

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

// Cycles from the release of rst_ni (cycle 0: the first whose closing edge samples it high) to the
// first cycle whose closing edge samples SCL, SDA changed from their level on cycle 0; -1 until
// then. Sampled on the clock edge, as the target's synchronizers do.
int line_since_release = -1;
int line_scl_after = -1;
int line_sda_after = -1;
logic line_scl_at_release;
logic line_sda_at_release;
always @(posedge clk) begin
  if (!rst_n) begin
    line_since_release <= -1;
    line_scl_after <= -1;
    line_sda_after <= -1;
  end else if (line_since_release < 0) begin
    line_since_release <= 0;
    line_scl_at_release <= i2c_scl;
    line_sda_at_release <= i2c_sda;
  end else begin
    line_since_release <= line_since_release + 1;
    if (line_scl_after < 0 && i2c_scl !== line_scl_at_release)
      line_scl_after <= line_since_release + 1;
    if (line_sda_after < 0 && i2c_sda !== line_sda_at_release)
      line_sda_after <= line_since_release + 1;
  end
end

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
// The other device's data bytes: [own address W] [pointer 0x0008, CTRL] [0x03A55A01].
function automatic void line_other_data(output logic [7:0] data[$]);
  logic [7:0] own_w;  // a queue's concatenation takes its operands as elements
  own_w = {i2c_addr, 1'b0};
  data = {own_w, 8'h00, 8'h08, 8'h01, 8'h5A, 8'hA5, 8'h03};
endfunction

// A reset around a transfer on the pins, the bench's controller playing the other side: the
// controller reads from another device (line_other_data), or, with own, sends [own address W]
// STOP. fall >= 0: the slot opened by fall number fall of the read (tb_i2c_ctrl other_read_txn)
// holds SCL high (low: held_low) for offset + n_low + held_after cycles (held_after < 0: the
// pause ends before the release), rst_ni low for n_low cycles offset cycles into it. fall < 0:
// rst_ni low for n_low cycles with the bus idle, the transfer's START start_after cycles after
// the release. The model reset on the reset's cycle, the banks loaded and the block locked
// meanwhile, every frame after against the model. A transfer under way when reset ends is not
// joined (Interface specification, Slow control): in the other device's read i2c_sda_oe_o is 0
// throughout; no register-bus request in either. Then CTRL reads 0 by backdoor. ack: the own
// address was ACKed.
task automatic line_reset_run(input string what, input int fall, input bit held_low,
                              input int offset, input int n_low, input int held_after,
                              input int start_after, input bit own, output bit ack);
  /*verilator no_inline_task*/
  logic [7:0] data[$];
  logic [6:0] other;
  int unsigned v;
  int n_oe;
  bit done;
  do other = 7'(lcg_range(rng, 8, 119)); while (other == i2c_addr);
  line_other_data(data);
  ack = 0;
  reg_path = PATH_BACKDOOR;
  i2c_raw_begin();
  u_i2c_ctrl.pause_fall = (fall >= 0) ? u_i2c_ctrl.n_falls + fall : -1;
  u_i2c_ctrl.pause_low = held_low;
  u_i2c_ctrl.pause_cycles = offset + n_low + held_after;
  n_oe = 0;
  done = 0;
  fork
    begin
      if (fall < 0) begin
        line_reset(n_low);
        repeat (start_after - 1) tick();  // line_reset returns one cycle after the release
      end
      if (own) begin
        u_i2c_ctrl.start_cond();
        u_i2c_ctrl.send_byte({i2c_addr, 1'b0}, ack);
        u_i2c_ctrl.stop_cond();
      end else begin
        u_i2c_ctrl.other_read_txn(other, data);
      end
      done = 1;
    end
    begin
      if (fall >= 0) begin
        while (!u_i2c_ctrl.in_pause) tick();
        repeat (offset) tick();
        line_reset(n_low);
      end else begin  // the other branch's reset
        while (rst_n) tick();
        while (!rst_n) tick();
      end
      line_relock();
    end
    while (!done) begin
      tick();
      if (!own && i2c_sda_oe !== 1'b0 && n_oe++ == 0)
        fail($sformatf("%s: i2c_sda_oe_o %b in another device's transfer", what, i2c_sda_oe));
    end
  join
  u_i2c_ctrl.pause_fall = -1;
  i2c_raw_end();  // the bus monitor failed on any request
  run_xings(1);
  reg_read(REG_CTRL, v, 0);  // against the model's reset value
  if (v != 0) fail($sformatf("%s: CTRL reads %08h, reset value 0", what, v));
  $display("FIGURE %s: i2c_sda_oe_o high %0d cycles, CTRL %08h", what, n_oe, v);
endtask

// line_reset_run in the read's paused slot, 100 cycles held after the release; then CTRL reads 0
// through the pins.
task automatic line_reset_case(input int fall, input bit held_low, input int offset,
                               input int n_low);
  /*verilator no_inline_task*/
  bit ack;
  string what;
  reg_op rd[$];
  what = $sformatf(
      "i2c_reset_foreign fall %0d (SCL %s) +%0d cycles, %0d low",
      fall,
      held_low ? "low" : "high",
      offset,
      n_low
  );
  line_reset_run(what, fall, held_low, offset, n_low, LINE_HELD_AFTER, 0, 0, ack);
  i2c_raw_begin();
  rd = {i2c_op(0, REG_CTRL, 0, 0)};
  i2c_read_words(REG_CTRL, rd);
  i2c_raw_end();
  if (!rd[0].req_seen || rd[0].rsp_rdata != 0)
    fail($sformatf(
         "%s: CTRL through the pins %08h (request %0d)", what, rd[0].rsp_rdata, rd[0].req_seen));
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

// A word of drawn data (TEST_PATTERN keeps [26:0]) written to ptr through the pins and read back
// through them, both against the model, the word read against the data. wr: the data.
task automatic line_word_through_pins(input int ptr, input string what, output int unsigned wr);
  /*verilator no_inline_task*/
  reg_op rd[$];
  wr = lcg_next(rng) & 32'h07FF_FFFF;
  i2c_raw_begin();
  i2c_write_words(ptr, {i2c_op(1, ptr, wr, 0)});
  rd = {i2c_op(0, ptr, 0, 0)};
  i2c_read_words(ptr, rd);
  i2c_raw_end();
  line_word_check(rd[0], wr, what);
endtask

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
  line_word_through_pins(ptr, "i2c_double_edge whole word", wr);
  $display("FIGURE i2c_double_edge: %08h written to %04h and read back through the pins", wr, ptr);
  $display("FIGURE i2c_double_edge: %0d close SDA edges, %0.3f..%0.3f ns after the one before",
           u_i2c_ctrl.n_close_edges - edges_before, u_i2c_ctrl.close_gap_min,
           u_i2c_ctrl.close_gap_max);
  if (u_i2c_ctrl.n_close_edges - edges_before != 4 * n_rounds)
    fail($sformatf("%0d close SDA edges, %0d expected", u_i2c_ctrl.n_close_edges - edges_before,
                   4 * n_rounds));
endtask

// ---------------------------------------------------------------- reset released close to an edge
// rst_ni may be released at any time (Ports); out of reset each filter takes its line's first
// level once it has 24 equal samples, with no edge (Slow control), so an edge near that point may
// be taken as the first level or as an edge. rst_ni low 4..12 cycles, released N cycles before
// (counted at the pins: line_scl_after, line_sda_after)
//   SCL fall     of the other device's read, SCL held high before it (its zero-hold SDA change
//                shares the cycle)
//   SCL rise     of the read, SCL held low before it, SDA steady from the fall
//   SDA change   of the read, the controller's change tSU;DAT before the rise, SCL low
//   START other  the SDA fall of the read's START, the bus idle before it
//   START own    the SDA fall of the START of [own address W] STOP: ACKed (the target joined) or
//                not (the START within the first level, not seen); both allowed, both counted
// N is 22..29 and two drawn from 20..40 for the first three, 24..27 and two drawn for the STARTs.
// The case's transfer runs without jitter, its edges a quarter cycle before a clock edge and,
// after the pause, a quarter cycle after one, so each N has one value. After each case, besides
// line_reset_run's checks, a drawn TEST_PATTERN word reads 0 by backdoor; then the word is written
// and read back through the pins after every own-address case and every fourth of the others.
typedef enum int {
  EDGE_SCL_FALL,
  EDGE_SCL_RISE,
  EDGE_SDA_DATA,
  EDGE_START_OTHER,
  EDGE_START_OWN
} line_edge_e;
localparam int LINE_EDGE_KINDS = 5;
localparam int LINE_LOW_CYCLES = 200;  // the controller's tLOW, 500 ns, from the pause's end
localparam int LINE_SU_DAT_CYCLES = 20;  // its tSU;DAT, 50 ns

function automatic string line_edge_name(input int kind);
  case (kind)
    EDGE_SCL_FALL: return "SCL fall";
    EDGE_SCL_RISE: return "SCL rise";
    EDGE_SDA_DATA: return "SDA change with SCL low";
    EDGE_START_OTHER: return "START of another device's read";
    default: return "START of [own address W] STOP";
  endcase
endfunction

// The controller's bit in the slot opened by fall number fall (9 and on, the data bytes) of the
// other device's read.
function automatic bit line_other_bit(input int fall);
  logic [7:0] data[$];
  int k;
  int i;
  line_other_data(data);
  k = (fall - 9) / 9;
  i = (fall - 9) % 9;
  if (i == 8) return k == data.size() - 1;  // the controller's ACK, NACK after the last byte
  return data[k][7-i];
endfunction

function automatic string line_n_list(input int q[$]);
  string s;
  int sorted[$];
  sorted = q;
  sorted.sort();
  s = "";
  foreach (sorted[i]) s = {s, $sformatf(" %0d", sorted[i])};
  return s;
endfunction

function automatic bit line_has_range(input int q[$], input int lo, input int hi);
  for (int n = lo; n <= hi; n++) begin
    int hits[$];
    hits = q.find_first with (item == n);
    if (hits.size() == 0) return 0;
  end
  return 1;
endfunction

// One case: the release n cycles before the edge of kind; pins: the TEST_PATTERN word through
// the pins after it. seen: N as measured; ack: the own address was ACKed.
task automatic line_edge_case(input line_edge_e kind, input int n, input bit pins,
                              output int seen, output bit ack);
  /*verilator no_inline_task*/
  int fall;
  bit held_low;
  int offset;
  int n_low;
  int held_after;
  int start_after;
  bit jitter;
  bit as_planned;
  int ptr;
  int unsigned v;
  int unsigned wr;
  string what;
  fall = -1;
  held_low = 0;
  offset = 0;
  held_after = 0;
  start_after = 0;
  n_low = lcg_range(rng, 4, 12);
  // The pause's first cycle is the one before the bench sees in_pause: the first edge after the
  // pause is sampled held_after - 1 cycles after the release.
  case (kind)
    EDGE_SCL_FALL: begin
      fall = lcg_range(rng, 0, LINE_OTHER_FALLS - 1);
      offset = lcg_range(rng, 20, 50);
      held_after = n + 1;
    end
    EDGE_SCL_RISE, EDGE_SDA_DATA: begin
      fall = lcg_range(rng, 9, LINE_OTHER_FALLS - 1);
      held_low = 1;
      held_after = n + 1 - LINE_LOW_CYCLES + ((kind == EDGE_SDA_DATA) ? LINE_SU_DAT_CYCLES : 0);
      offset = lcg_range(rng, 4, 40) - n_low - held_after;  // the pause ends before the reset
      // SDA moves at the setup change for the SDA case only
      u_i2c_ctrl.pause_sda = line_other_bit(fall) ^ (kind == EDGE_SDA_DATA);
    end
    default: start_after = n;
  endcase
  what = $sformatf("i2c_reset_edge %s %0d cycles after the release (%0d low, slot %0d)",
                   line_edge_name(kind), n, n_low, fall);
  jitter = u_i2c_ctrl.jitter_on;
  u_i2c_ctrl.jitter_on = 0;
  u_i2c_ctrl.start_after_reset = fall < 0;
  tick();  // on the cycle grid: a transfer through the pins before ends anywhere in a cycle
  line_reset_run(what, fall, held_low, offset, n_low, held_after, start_after,
                 kind == EDGE_START_OWN, ack);
  u_i2c_ctrl.jitter_on = jitter;
  u_i2c_ctrl.start_after_reset = 0;
  u_i2c_ctrl.pause_sda = -1;
  // the first change after the release is the planned one
  case (kind)
    EDGE_SCL_FALL: begin
      seen = line_scl_after;
      as_planned = line_scl_at_release && (line_sda_after < 0 || line_sda_after >= seen);
    end
    EDGE_SCL_RISE: begin
      seen = line_scl_after;
      as_planned = !line_scl_at_release && (line_sda_after < 0 || line_sda_after > seen);
    end
    EDGE_SDA_DATA: begin
      seen = line_sda_after;
      as_planned = !line_scl_at_release && line_scl_after > seen;
    end
    default: begin
      seen = line_sda_after;
      as_planned = line_scl_at_release && line_sda_at_release && line_scl_after > seen;
    end
  endcase
  if (!as_planned || seen != n)
    fail($sformatf(
         "%s: at the release SCL %b, SDA %b; first changes %0d, %0d cycles after it",
         what,
         line_scl_at_release,
         line_sda_at_release,
         line_scl_after,
         line_sda_after
         ));
  ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 1);
  reg_read(ptr, v, 0);
  if (v != 0) fail($sformatf("%s: TEST_PATTERN %04h reads %08h, reset value 0", what, ptr, v));
  if (pins) begin
    line_word_through_pins(ptr, what, wr);
    $display("FIGURE %s: %08h written to %04h and read back through the pins", what, wr, ptr);
  end
endtask

task automatic test_i2c_reset_edge();
  /*verilator no_inline_task*/
  int want[$];
  int seen[LINE_EDGE_KINDS][$];
  int acked[$];
  int not_acked[$];
  int n_seen;
  int n_case;
  bit ack;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.0;
  u_i2c_ctrl.pause_ofs = LINE_T_CLK / 4;
  u_i2c_ctrl.start_delay = LINE_T_CLK / 4;
  n_case = 0;
  for (int k = 0; k < LINE_EDGE_KINDS; k++) begin
    if (k <= EDGE_SDA_DATA) want = {22, 23, 24, 25, 26, 27, 28, 29};
    else want = {24, 25, 26, 27};
    repeat (2) want.push_back(lcg_range(rng, 20, 40));
    foreach (want[i]) begin
      line_edge_case(line_edge_e'(k), want[i], k == EDGE_START_OWN || n_case % 4 == 0, n_seen,
                     ack);
      n_case++;
      seen[k].push_back(n_seen);
      if (k == EDGE_START_OWN && ack) acked.push_back(n_seen);
      if (k == EDGE_START_OWN && !ack) not_acked.push_back(n_seen);
    end
  end
  u_i2c_ctrl.pause_ofs = 0.0;
  u_i2c_ctrl.start_delay = 0.0;
  for (int k = 0; k < LINE_EDGE_KINDS; k++)
    $display("FIGURE i2c_reset_edge %s: N measured%s", line_edge_name(k), line_n_list(seen[k]));
  $display("FIGURE i2c_reset_edge %s: ACKed %0d (N%s), not ACKed %0d (N%s)",
           line_edge_name(EDGE_START_OWN), acked.size(), line_n_list(acked), not_acked.size(),
           line_n_list(not_acked));
  // the window where a checker that takes one first level cannot decide
  if (!line_has_range(seen[EDGE_SCL_FALL], 24, 27) || !line_has_range(seen[EDGE_SCL_RISE], 24, 27)
      || !line_has_range(seen[EDGE_SDA_DATA], 26, 27))
    fail("the measured N miss 24..27 before an SCL edge or 26..27 before an SDA change");
endtask

function automatic bit i2c_line_test_known(input string name);
  return name == "i2c_reset_foreign" || name == "i2c_scl_ring" || name == "i2c_double_edge" ||
      name == "i2c_reset_edge";
endfunction

task automatic run_i2c_line_test(input string name);
  /*verilator no_inline_task*/
  void'($value$plusargs("I2C_ACCESSES=%d", line_accesses));
  void'($value$plusargs("I2C_ROUNDS=%d", line_rounds));
  start(LINE_PROFILE, LINE_MAX_THRESHOLD, FC_IDLE);
  case (name)
    "i2c_reset_foreign": test_i2c_reset_foreign();
    "i2c_reset_edge": test_i2c_reset_edge();
    "i2c_scl_ring": test_i2c_scl_ring(line_accesses);
    "i2c_double_edge": test_i2c_double_edge(line_rounds);
    default: ;
  endcase
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
