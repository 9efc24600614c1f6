// trl_i2c_target unit bench: the shared Fast-mode Plus controller (tb_i2c_ctrl) and a register-bus
// responder that refuses some addresses; expected values from the bench's own bookkeeping.
module tb_i2c;
  import trl_pkg::*;

  // the controller's figures the bench needs, ns
  localparam realtime T_HIGH = 260.0;
  localparam realtime T_BUF = 500.0;
  localparam realtime T_SU_STO = 260.0;  // and tSU;STA
  localparam realtime T_CLK = 2.5;
  // SCL lag at the target in a part of test_ring: the SDA filter's 4-sample delay, so the filtered
  // edge of a zero-hold SDA change and the SCL fall come in the same cycle
  localparam realtime SCL_SKEW = 10.0;

  localparam int unsigned WDOG_CYCLES = 1 << 20;
  // START/STOP candidate of the target's control state: cond_count, cond_start, cond in its low bits
  localparam int unsigned COND_HOLD = 48;
  localparam int unsigned COND_BITS = $clog2(COND_HOLD) + 2;
  localparam int unsigned FILTER_SLACK = 40;  // cycles: synchronizer, filter and registers

  // Register-file model: refused write regions, reserved read region.
  localparam int unsigned RO_BASE = 32'hF000;  // writes refused READ_ONLY, reads allowed
  localparam int unsigned RSV_BASE = 32'hE000;  // writes RESERVED_ADDR, reads READ_RESERVED
  localparam int unsigned REGION_SIZE = 32'h1000;

  // ---------------------------------------------------------------- clock, lines, DUT
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1.25 clk = ~clk;  // 400 MHz

  logic sda_oe;
  logic scl_ctrl;  // the controller's SCL
  logic scl_late = 1'b1;
  bit scl_skew_on = 0;
  logic scl_line;  // at the target
  logic sda_line;
  logic [6:0] own_addr;
  logic err_valid;
  logic [7:0] err_code;
  logic [REG_ADDR_BITS-1:0] err_addr;
  logic wdog_trip;
  logic mismatch;

  tb_i2c_ctrl u_ctrl (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .sda_oe_i (sda_oe),
      .hold_i   (1'b0),
      .scl_o    (scl_ctrl),
      .sda_o    (sda_line),
      .at_hold_o()
  );

  always @(scl_ctrl) scl_late <= #(SCL_SKEW) scl_ctrl;  // transport: rings and spikes kept
  assign scl_line = scl_skew_on ? scl_late : scl_ctrl;

  trl_reg_if bus ();

  trl_i2c_target dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_tmr_ni  ({TMR_COPIES{rst_n}}),
      .i2c_scl_i   (scl_line),
      .i2c_sda_i   (sda_line),
      .i2c_sda_oe_o(sda_oe),
      .i2c_addr_i  (own_addr),
      .bus         (bus),
      .err_valid_o (err_valid),
      .err_code_o  (err_code),
      .err_addr_o  (err_addr),
      .wdog_trip_o (wdog_trip),
      .mismatch_o  (mismatch)
  );

  // ---------------------------------------------------------------- random numbers (xorshift64*)
  longint unsigned rng_q;

  function automatic int unsigned rnd(input int unsigned range);
    rng_q ^= rng_q >> 12;
    rng_q ^= rng_q << 25;
    rng_q ^= rng_q >> 27;
    return int'(((rng_q * 64'h2545F4914F6CDD1D) >> 32) % longint'(range));
  endfunction

  // ---------------------------------------------------------------- run state
  int unsigned seed;
  string test_name;
  int unsigned spike_pct;
  int unsigned num_txns;
  int errors = 0;
  int n_words_written = 0;
  int n_words_refused = 0;
  int n_words_read = 0;
  int n_partial = 0;
  int n_cuts = 0;  // test_cut cases
  int n_ignored = 0;
  int n_upsets = 0;
  int n_mismatch = 0;
  int n_reqs = 0;
  int n_scl_edges_seen = 0;  // filtered SCL edges inside the target
  int n_scl_edges_lost = 0;  // controller edges still in the filter at a reset
  int n_resets = 0;  // test_reset_foreign and test_reset_start cases
  int n_same_cycle = 0;  // filtered SDA edges in the cycle of a filtered SCL fall
  int wdog_latency_min = 0;
  int wdog_latency_max = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20)
      $display("ERROR tb_i2c seed=%0d test=%s t=%0t: %s", seed, test_name, $time, msg);
  endfunction

  // ---------------------------------------------------------------- register-file model
  int unsigned rf_mem [int];  // responder's store, written by accepted bus writes
  int unsigned exp_mem[int];  // the BFM's expectation of it

  function automatic int unsigned init_word(input int addr);
    return (addr * 32'h9E3779B1) ^ 32'h5A5AA5A5;
  endfunction

  function automatic bit in_region(input int addr, input int unsigned base);
    return addr >= int'(base) && addr < int'(base + REGION_SIZE);
  endfunction

  // Refusal code of a write, 0 accepted.
  function automatic int write_code(input int addr);
    if (addr % 4 != 0 || in_region(addr, RSV_BASE)) return int'(ERR_RESERVED_ADDR);
    if (in_region(addr, RO_BASE)) return int'(ERR_READ_ONLY);
    return 0;
  endfunction

  function automatic bit read_refused(input int addr);
    return addr % 4 != 0 || in_region(addr, RSV_BASE);
  endfunction

  function automatic int unsigned exp_read(input int addr);
    if (read_refused(addr)) return 0;
    return exp_mem.exists(addr) ? exp_mem[addr] : init_word(addr);
  endfunction

  // ---------------------------------------------------------------- register-bus responder
  typedef struct {
    bit write;
    int addr;
    int unsigned data;
  } bus_req_t;

  bus_req_t exp_req_q[$];
  // A read the specification allows but does not require (an SDA edge it lets be taken either
  // way), accepted once when none is expected.
  bus_req_t maybe_req;
  bit maybe_req_on = 0;
  int n_maybe_reqs = 0;
  int rsp_due = 0;  // cycles to the response, 0 none outstanding
  bit rsp_ok_n;
  int unsigned rsp_rdata_n;
  int rsp_err_n;

  always @(posedge clk) begin
    bus.rsp_valid <= 1'b0;
    if (!rst_n) begin
      bus.rsp_ok    <= 1'b0;
      bus.rsp_err   <= '0;
      bus.rsp_rdata <= '0;
    end else begin
      if (rsp_due > 0) begin
        rsp_due--;
        if (rsp_due == 0) begin
          bus.rsp_valid <= 1'b1;
          bus.rsp_ok    <= rsp_ok_n;
          bus.rsp_err   <= 8'(rsp_err_n);
          bus.rsp_rdata <= rsp_rdata_n;
        end
      end
      if (bus.req_valid) begin
        bus_req_t got;
        bus_req_t exp;
        int lat;
        n_reqs++;
        got = '{bus.req_write, int'(bus.req_addr), bus.req_wdata};
        if (rsp_due > 0) fail("register-bus request while one is outstanding");
        if (exp_req_q.size() == 0 && maybe_req_on && got.write == maybe_req.write &&
            got.addr == maybe_req.addr) begin
          maybe_req_on = 0;
          n_maybe_reqs++;
        end else if (exp_req_q.size() == 0) begin
          fail($sformatf("unexpected bus %s at %04h", got.write ? "write" : "read", got.addr));
        end else begin
          exp = exp_req_q.pop_front();
          if (got.write != exp.write || got.addr != exp.addr || (exp.write && got.data != exp.data))
            fail($sformatf(
                 "bus request %0d %04h %08h, expected %0d %04h %08h",
                 got.write,
                 got.addr,
                 got.data,
                 exp.write,
                 exp.addr,
                 exp.data
                 ));
        end
        if (got.write) begin
          rsp_err_n   = write_code(got.addr);
          rsp_ok_n    = rsp_err_n == 0;
          rsp_rdata_n = 0;
          if (rsp_ok_n) rf_mem[got.addr] = got.data;
        end else begin
          rsp_ok_n = !read_refused(got.addr);
          rsp_err_n = rsp_ok_n ? 0 : int'(ERR_READ_RESERVED);
          rsp_rdata_n = !rsp_ok_n ? 0 :
              rf_mem.exists(got.addr) ? rf_mem[got.addr] : init_word(got.addr);
        end
        // latency 1..REG_RSP_MAX, the limit itself a quarter of the time
        lat = (rnd(4) == 0) ? REG_RSP_MAX : 1 + rnd(REG_RSP_MAX);
        if (lat == 1) begin
          bus.rsp_valid <= 1'b1;
          bus.rsp_ok    <= rsp_ok_n;
          bus.rsp_err   <= 8'(rsp_err_n);
          bus.rsp_rdata <= rsp_rdata_n;
        end else begin
          rsp_due = lat - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- error report monitor
  typedef struct {
    int code;
    int addr;
    bit trip;
  } err_rec_t;

  err_rec_t exp_err_q[$];
  int maybe_code = -1;  // a code the next expected report may carry instead, -1 none
  int last_err_code = -1;
  longint last_err_cycle = -1;
  longint cycle = 0;
  longint wdog_from_cycle = -1;  // cycle of the last SCL edge before a provoked time-out

  always @(posedge clk) begin
    cycle++;
    if (rst_n && mismatch) n_mismatch++;
    if (rst_n && dut.scl_edge) n_scl_edges_seen++;  // filter bookkeeping (white box)
    if (rst_n && dut.sda_edge && dut.scl_fall) n_same_cycle++;
    if (rst_n && err_valid) begin
      last_err_code  = int'(err_code);
      last_err_cycle = cycle;
      if (exp_err_q.size() == 0) begin
        fail($sformatf(
             "unexpected error report %02h at %04h trip %0d", err_code, err_addr, wdog_trip));
      end else begin
        err_rec_t e;
        e = exp_err_q.pop_front();
        if ((int'(err_code) != e.code && int'(err_code) != maybe_code) ||
            int'(err_addr) != e.addr || wdog_trip != e.trip)
          fail($sformatf(
               "error report %02h at %04h trip %0d, expected %02h at %04h trip %0d",
               err_code,
               err_addr,
               wdog_trip,
               e.code,
               e.addr,
               e.trip
               ));
        if (e.trip && wdog_from_cycle >= 0) begin
          int lat;
          lat = int'(cycle - wdog_from_cycle);
          if (wdog_latency_min == 0 || lat < wdog_latency_min) wdog_latency_min = lat;
          if (lat > wdog_latency_max) wdog_latency_max = lat;
          if (lat < int'(WDOG_CYCLES) || lat > int'(WDOG_CYCLES + FILTER_SLACK))
            fail($sformatf(
                 "watchdog tripped %0d cycles after the last SCL edge, bound %0d", lat, WDOG_CYCLES
                 ));
        end
      end
    end
  end

  // ---------------------------------------------------------------- upset backdoor
  // The tests' flips of DUT flops are applied here, not in the (non-inlined) tasks: a task
  // writing a flop the RTL assigns non-blocking is BLKANDNBLK.
  typedef enum int {
    FLIP_HELD,  // flip_idx: the held byte
    FLIP_CTL,  // flip_idx: the TMR copy, here and below
    FLIP_WDOG,
    FLIP_ERR,
    FLIP_SCL_FILT,
    FLIP_SDA_FILT
  } flip_e;

  flip_e flip_kind;
  int unsigned flip_idx;
  int unsigned flip_bit;
  int flip_id = 0;

  function automatic void flip_req(input flip_e kind, input int unsigned idx,
                                   input int unsigned bit_idx);
    flip_kind = kind;
    flip_idx  = idx;
    flip_bit  = bit_idx;
    flip_id++;
  endfunction

  always @(flip_id) begin
    case (flip_kind)
      FLIP_HELD: dut.held_q[flip_idx][flip_bit] = ~dut.held_q[flip_idx][flip_bit];
      FLIP_CTL: dut.u_ctl.copy_q[flip_idx][flip_bit] = ~dut.u_ctl.copy_q[flip_idx][flip_bit];
      FLIP_WDOG: dut.u_wdog.copy_q[flip_idx][flip_bit] = ~dut.u_wdog.copy_q[flip_idx][flip_bit];
      FLIP_ERR: dut.u_err.copy_q[flip_idx][flip_bit] = ~dut.u_err.copy_q[flip_idx][flip_bit];
      FLIP_SCL_FILT:
      dut.u_scl.u_filt.copy_q[flip_idx][flip_bit] = ~dut.u_scl.u_filt.copy_q[flip_idx][flip_bit];
      default:
      dut.u_sda.u_filt.copy_q[flip_idx][flip_bit] = ~dut.u_sda.u_filt.copy_q[flip_idx][flip_bit];
    endcase
  end

  // ---------------------------------------------------------------- transactions
  int bfm_ptr = 0;  // the BFM's model of the pointer: address of the word in progress

  // [addr W][ptr hi][ptr lo][data bytes]; ends with STOP, or with a repeated START when rstart
  // (the caller continues with the address byte). upset_word: flip a held byte of that word.
  // cut_bits >= 0: the last data byte is cut after that many bits (u_ctrl.cut_byte). n_edges > 0:
  // the end is that many SDA edges gap apart instead (u_ctrl.cond_edges, u_ctrl.cut_byte_edges),
  // the first a repeated START when rstart, else a STOP; a START is in force after them when
  // n_edges is odd with rstart or even without (the caller continues with the address byte).
  task automatic write_txn(input int ptr, input logic [7:0] data[$], input bit rstart = 0,
                           input int upset_word = -1, input int cut_bits = -1,
                           input int n_edges = 0, input realtime gap = 0.0,
                           input realtime setup = 0.0);
    /*verilator no_inline_task*/
    bit ack;
    logic [31:0] word;
    int code;
    int n_whole;
    n_whole = (cut_bits >= 0) ? data.size() - 1 : data.size();  // a cut byte has no ACK slot
    u_ctrl.address_ptr(ptr);
    bfm_ptr = ptr & 16'hFFFF;
    for (int i = 0; i < n_whole; i++) begin
      word[8*(i%4)+:8] = data[i];
      if (i % 4 != 3) begin
        u_ctrl.send_byte(data[i], ack);
        if (!ack) fail($sformatf("byte %0d of the word at %04h not ACKed", i % 4, bfm_ptr));
        // datapath upset test: flip a held byte after byte 1 of the chosen word
        if (i / 4 == upset_word && i % 4 == 1) begin
          int lane;
          int bit_idx;
          lane = rnd(2);
          bit_idx = rnd(8);
          flip_req(FLIP_HELD, lane, bit_idx);
          n_upsets++;
        end
      end else begin
        code = write_code(bfm_ptr);
        if (i / 4 != upset_word) exp_req_q.push_back('{1'b1, bfm_ptr, word});
        u_ctrl.send_byte(data[i], ack, 1);
        if (i / 4 == upset_word) begin
          if (ack) fail($sformatf("word at %04h with an upset held byte ACKed", bfm_ptr));
        end else if (ack != (code == 0)) begin
          fail($sformatf(
               "word at %04h: ACK %0d, expected %0d (code %02h)", bfm_ptr, ack, code == 0, code));
        end
        if (code == 0 && i / 4 != upset_word) begin
          exp_mem[bfm_ptr] = word;
          n_words_written++;
        end else begin
          n_words_refused++;
        end
        bfm_ptr = (bfm_ptr + 4) & 16'hFFFF;
      end
    end
    if (n_whole % 4 != 0) begin
      exp_err_q.push_back('{rstart ? int'(ERR_PARTIAL_RSTART) : int'(ERR_PARTIAL_STOP), bfm_ptr,
                          1'b0});
      n_partial++;
    end
    if (n_edges > 0 && cut_bits > 0)
      u_ctrl.cut_byte_edges(data[n_whole], cut_bits, !rstart, n_edges, gap);
    else if (n_edges > 0) u_ctrl.cond_edges(!rstart, n_edges, gap, setup);
    else if (cut_bits > 0) u_ctrl.cut_byte(data[n_whole], cut_bits, rstart);
    else if (rstart) u_ctrl.rstart_cond();
    else u_ctrl.stop_cond();
  endtask

  // [addr R] and n bytes from the pointer, the last one NACKed, then STOP. after_rstart: the
  // START was the caller's repeated START. n_edges > 0: the end is that many SDA edges gap apart
  // in the last byte's ACK slot instead (u_ctrl.sda_edges), the first a STOP when last_ack (the
  // last byte ACKed, SDA low), else a START; no SCL fall ends that slot, so no further word is
  // read.
  task automatic read_txn(input int n, input bit after_rstart = 0, input bit last_ack = 0,
                          input int n_edges = 0, input realtime gap = 0.0);
    /*verilator no_inline_task*/
    bit ack;
    logic [7:0] b;
    int unsigned word;
    if (!after_rstart) u_ctrl.start_cond();
    u_ctrl.send_byte({own_addr, 1'b1}, ack);
    if (!ack) fail("own address (read) not ACKed");
    word = 0;
    for (int i = 0; i < n; i++) begin
      if (i % 4 == 0) begin
        exp_req_q.push_back('{1'b0, bfm_ptr, 0});
        word = exp_read(bfm_ptr);
      end
      u_ctrl.recv_byte(b, i != n - 1 || last_ack, i % 4 == 0);
      if (b != 8'(word >> (8 * (i % 4))))
        fail($sformatf(
             "read byte %0d of the word at %04h: %02h, expected %02h",
             i % 4,
             bfm_ptr,
             b,
             8'(word >> (8 * (i % 4)))
             ));
      if (i % 4 == 3) begin
        bfm_ptr = (bfm_ptr + 4) & 16'hFFFF;
        n_words_read++;
      end
    end
    if (n_edges > 0) u_ctrl.sda_edges(n_edges, gap);
    else u_ctrl.stop_cond();
  endtask

  // [addr W][ptr hi][ptr lo] and a repeated START: the caller reads next.
  task automatic point_rstart(input int ptr);
    /*verilator no_inline_task*/
    logic [7:0] none[$];
    write_txn(ptr, none, 1);
  endtask

  task automatic ptr_hi_only_txn();
    /*verilator no_inline_task*/
    u_ctrl.ptr_hi_only_txn();
  endtask

  // A transfer to another address: the target stays silent (no ACK, no request).
  task automatic other_txn(input logic [6:0] addr, input bit rd, input int n);
    /*verilator no_inline_task*/
    u_ctrl.other_txn(addr, rd, n);
    n_ignored++;
  endtask

  function automatic logic [6:0] other_addr();
    logic [6:0] a;
    do a = 7'(rnd(128)); while (a == own_addr || a == '0);  // own_addr is never 0 here
    return a;
  endfunction

  task automatic random_data(output logic [7:0] data[$], input int n);
    /*verilator no_inline_task*/
    data = {};
    for (int i = 0; i < n; i++) data.push_back(8'(rnd(256)));
  endtask

  function automatic int pick_ptr();
    int r;
    r = rnd(100);
    if (r < 70) return 4 * rnd(64);  // ordinary registers
    if (r < 80) return RO_BASE + 4 * rnd(16);
    if (r < 88) return RSV_BASE + 4 * rnd(16);
    if (r < 94) return 4 * rnd(64) + 1 + rnd(3);  // unaligned
    return 16'hFFF8;  // the pointer wraps past 0xFFFF
  endfunction

  // Every expected request and error report happened.
  task automatic settle(input string what);
    /*verilator no_inline_task*/
    #(100 * T_CLK);
    if (exp_req_q.size() != 0) begin
      fail($sformatf(
           "%s: %0d expected bus requests missing, first %0d %04h",
           what,
           exp_req_q.size(),
           exp_req_q[0].write,
           exp_req_q[0].addr
           ));
      exp_req_q = {};
    end
    if (exp_err_q.size() != 0) begin
      fail($sformatf(
           "%s: %0d expected error reports missing, first %02h at %04h",
           what,
           exp_err_q.size(),
           exp_err_q[0].code,
           exp_err_q[0].addr
           ));
      exp_err_q = {};
    end
  endtask

  // ---------------------------------------------------------------- tests
  task automatic test_basic();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    int p;
    // one word, read back through a repeated START
    p = 4 * rnd(64);
    random_data(data, 4);
    write_txn(p, data);
    settle("basic write");
    point_rstart(p);
    read_txn(4, 1);
    settle("basic read");
    // three words; a read without a pointer continues after them (auto-increment)
    p = 4 * rnd(60);
    random_data(data, 12);
    write_txn(p, data);
    read_txn(4);
    // the words from a fresh pointer, and a further read continuing after them
    point_rstart(p);
    read_txn(8, 1);
    read_txn(6);
    read_txn(4);  // the last read stopped in a word: it starts again at that word
    settle("basic auto-increment");
    // the address byte alone, and the pointer's high byte alone, leave the pointer
    u_ctrl.start_cond();
    begin
      bit ack;
      u_ctrl.send_byte({own_addr, 1'b0}, ack);
      if (!ack) fail("own address (write) not ACKed");
    end
    u_ctrl.stop_cond();
    ptr_hi_only_txn();
    read_txn(4);
    settle("basic pointer kept");
  endtask

  task automatic test_refuse();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    random_data(data, 8);
    write_txn(RO_BASE + 4 * rnd(16), data);  // both words NACKed on byte 3
    write_txn(RSV_BASE + 4 * rnd(16), data);
    write_txn(4 * rnd(60) + 2, data);  // unaligned: reserved
    settle("refused writes");
    point_rstart(RO_BASE);
    read_txn(8, 1);  // read-only region reads
    point_rstart(RSV_BASE + 8);
    read_txn(8, 1);  // reserved reads return 0
    point_rstart(4 * rnd(60) + 3);
    read_txn(4, 1);
    settle("refused reads");
  endtask

  task automatic test_address();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    random_data(data, 4);
    other_txn(other_addr(), 0, 4);
    other_txn(other_addr(), 1, 3);
    other_txn(7'h00, 0, 4);  // general call
    other_txn(7'h00, 1, 2);
    settle("other addresses");
    // strap 0: the general call is still not answered (the strap is static; changed while idle)
    begin
      logic [6:0] strap;
      strap = own_addr;
      own_addr = '0;
      u_ctrl.addr = '0;
      other_txn(7'h00, 0, 2);
      other_txn(7'h00, 1, 1);
      own_addr = strap;
      u_ctrl.addr = strap;
    end
    settle("general call, strap 0");
    write_txn(4 * rnd(64), data);
    point_rstart(bfm_ptr - 4);
    read_txn(4, 1);
    settle("after other addresses");
  endtask

  task automatic test_partial();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    int p;
    for (int n = 1; n <= 3; n++) begin
      p = 4 * rnd(60);
      random_data(data, n);
      write_txn(p, data);  // PARTIAL_STOP at p, no request
      read_txn(4);  // the pointer stayed at the word: its old value
      random_data(data, 4 + n);
      write_txn(p, data, 1);  // one word, then PARTIAL_RSTART at p + 4
      read_txn(4, 1);  // the pointer stayed at p + 4
      settle($sformatf("partial %0d", n));
    end
  endtask

  task automatic test_upset();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    int p;
    int flips;
    // a held byte of the word being assembled: the word is refused, no request
    p = 4 * rnd(60);
    random_data(data, 8);
    write_txn(p, data, 0, 0);
    point_rstart(p);
    read_txn(8, 1);
    settle("held byte upset");
    // one copy of triplicated state, flipped every few microseconds during traffic
    flips = 0;
    fork
      begin
        for (int k = 0; k < 3; k++) begin
          p = 4 * rnd(60);
          random_data(data, 8);
          write_txn(p, data);
          point_rstart(p);
          read_txn(8, 1);
        end
      end
      begin
        repeat (60) begin
          int unsigned c;
          #(1000.0 + real'(rnd(4000)));
          @(negedge clk);
          c = rnd(TMR_COPIES);
          case (rnd(
              5
          ))
            0: flip_req(FLIP_CTL, c, rnd($bits(dut.u_ctl.copy_q[0])));
            1: flip_req(FLIP_WDOG, c, rnd($bits(dut.u_wdog.copy_q[0])));
            2: flip_req(FLIP_ERR, c, rnd($bits(dut.u_err.copy_q[0])));
            3: flip_req(FLIP_SCL_FILT, c, rnd($bits(dut.u_scl.u_filt.copy_q[0])));
            default: flip_req(FLIP_SDA_FILT, c, rnd($bits(dut.u_sda.u_filt.copy_q[0])));
          endcase
          flips++;
        end
      end
    join
    n_upsets += flips;
    settle("TMR upsets");
    // each bit of the START/STOP candidate in each copy, flipped as the START and then the STOP
    // of a write take effect: the voted candidate keeps both
    for (int c = 0; c < TMR_COPIES; c++) begin
      for (int b = 0; b < int'(COND_BITS); b++) begin
        p = 4 * rnd(64);
        random_data(data, 4);
        fork
          write_txn(p, data);
          repeat (2) flip_at_cond(c, b);
        join
        point_rstart(p);
        read_txn(4, 1);
        settle($sformatf("candidate bit %0d of copy %0d flipped as it takes effect", b, c));
      end
    end
    // has_level (the top bit) of each copy of each filter, flipped with both lines high: the
    // filtered levels stay high
    for (int c = 0; c < TMR_COPIES; c++) begin
      @(negedge clk);
      flip_req(FLIP_SCL_FILT, c, $bits(dut.u_scl.u_filt.copy_q[0]) - 1);
      repeat (4) @(negedge clk);
      flip_req(FLIP_SDA_FILT, c, $bits(dut.u_sda.u_filt.copy_q[0]) - 1);
      repeat (4) @(negedge clk);
      n_upsets += 2;
    end
    settle("has_level upsets");
  endtask

  // Bit b of copy c of the control state flipped in the next cycle a START or STOP takes effect
  // (white box: the candidate's last hold cycle).
  task automatic flip_at_cond(input int unsigned c, input int unsigned b);
    /*verilator no_inline_task*/
    int k = 0;
    do begin
      @(negedge clk);
      k++;
    end while (!(dut.ctl_q.cond && dut.ctl_q.cond_count == COND_HOLD - 1) && k < 100000);
    if (k == 100000) begin
      fail("no START or STOP to flip a candidate bit in");
    end else begin
      flip_req(FLIP_CTL, c, b);
      n_upsets++;
    end
  endtask

  task automatic test_watchdog();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    bit ack;
    int p;
    // SCL held low in the ACK slot of the pointer's high byte, SDA pulled by the target
    p = 4 * rnd(64);
    u_ctrl.start_cond();
    u_ctrl.send_byte({own_addr, 1'b0}, ack);
    u_ctrl.send_bits(8'(p >> 8), 8);
    exp_err_q.push_back('{int'(ERR_I2C_TIMEOUT), bfm_ptr, 1'b1});
    u_ctrl.hold_low_in_slot(1);
    wdog_from_cycle = cycle;
    #(100 * T_CLK);
    if (!sda_oe) fail("target does not ACK the pointer byte");
    #((WDOG_CYCLES + 2 * FILTER_SLACK) * T_CLK);
    if (sda_oe) fail("watchdog did not release SDA");
    if (exp_err_q.size() != 0) fail("no I2C_TIMEOUT report with SCL held low");
    exp_err_q = {};
    u_ctrl.scl_release();
    u_ctrl.stop_cond();
    settle("watchdog, SCL low");
    // SCL held high after two data bytes: time-out, no partial-word report at the STOP
    p = 4 * rnd(60);
    random_data(data, 2);
    u_ctrl.start_cond();
    u_ctrl.send_byte({own_addr, 1'b0}, ack);
    u_ctrl.send_byte(8'(p >> 8), ack);
    u_ctrl.send_byte(8'(p), ack);
    u_ctrl.send_byte(data[0], ack);
    u_ctrl.send_byte(data[1], ack);
    // the last SCL edge was the rise of the ACK slot; the target still pulls SDA
    wdog_from_cycle = cycle - longint'(T_HIGH / T_CLK);
    bfm_ptr = p;
    exp_err_q.push_back('{int'(ERR_I2C_TIMEOUT), p, 1'b1});
    u_ctrl.wdog_window = 1;
    #((WDOG_CYCLES + 2 * FILTER_SLACK) * T_CLK);
    u_ctrl.wdog_window = 0;
    if (sda_oe) fail("watchdog did not release SDA");
    if (exp_err_q.size() != 0) fail("no I2C_TIMEOUT report with SCL held high");
    exp_err_q = {};
    u_ctrl.stop_cond();
    settle("watchdog, SCL high");
    wdog_from_cycle = -1;
    // the target works afterwards; the pointer is still p (the lost word was not written)
    random_data(data, 4);
    write_txn(p, data);
    point_rstart(p);
    read_txn(4, 1);
    settle("after the watchdog");
  endtask

  // A data byte cut by STOP or repeated START after 1..6 of its bits (the condition's own clock
  // is one bit more, so the byte stays short), after 1..3 whole bytes of the word: a partial word
  // at the word's address, no request, the pointer left at the word (Slow control).
  task automatic test_broken();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    bit ack;
    int p;
    for (int n = 1; n <= 3; n++) begin
      p = 4 * rnd(60);
      random_data(data, n + 1);
      u_ctrl.address_ptr(p);
      for (int i = 0; i < n; i++) begin
        u_ctrl.send_byte(data[i], ack);
        if (!ack) fail($sformatf("byte %0d of the word at %04h not ACKed", i, p));
      end
      u_ctrl.send_bits(data[n], 1 + rnd(6));
      bfm_ptr = p;
      exp_err_q.push_back('{(n == 2) ? int'(ERR_PARTIAL_RSTART) : int'(ERR_PARTIAL_STOP), p, 1'b0});
      n_partial++;
      if (n == 2) begin
        u_ctrl.rstart_cond();
        read_txn(4, 1);
      end else begin
        u_ctrl.stop_cond();
        read_txn(4);
      end
      settle($sformatf("byte cut after %0d whole bytes", n));
    end
  endtask

  // Write words cut by STOP and by repeated START after k bits of byte i, k = 0, 1, 4, 7, 8
  // (Slow control: a byte counts once its ACK slot opens, a byte cut before it is dropped).
  // k = 8 cuts in bit 0 before the ACK slot, so byte 3 leaves a partial word; k = 0 is the
  // condition's own clock after byte i - 1. Half the cases have a whole word ahead. Then a read
  // from the pointer the cut left, and a whole word at the cut word, read back.
  task automatic test_cut();
    /*verilator no_inline_task*/
    int cut_bits[5] = '{0, 1, 4, 7, 8};
    logic [7:0] data[$];
    int cut_ptr;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 4; i++) begin
        foreach (cut_bits[j]) begin
          random_data(data, 4 * rnd(2) + i + 1);
          write_txn(4 * rnd(60), data, c == 1, -1, cut_bits[j]);
          cut_ptr = bfm_ptr;
          read_txn(4, c == 1);
          random_data(data, 4);
          write_txn(cut_ptr, data);
          point_rstart(cut_ptr);
          read_txn(4, 1);
          settle($sformatf("%s after %0d bits of byte %0d", (c == 1) ? "repeated START" : "STOP",
                           cut_bits[j], i));
          n_cuts++;
        end
      end
    end
  endtask

  // Zero-hold SDA changes on ringing SCL falls (Interface specification, Slow control: an SDA
  // change is data when SCL falls within the START/STOP window after it). Byte 0 = 0x25 of a word:
  // bit 2 rises on a ringing fall; a read of a word with byte 0 = 0x79: the controller's ACK of
  // byte 0 pulls SDA on a ringing fall; then the basic, partial, broken and random parts with every
  // fall ringing, and the basic, partial and random parts with SCL SCL_SKEW late at the target
  // (zero-hold SDA changes come that much before the SCL fall).
  task automatic test_ring();
    /*verilator no_inline_task*/
    int p;
    int rings_before;
    int same_before;
    p = 4 * rnd(64);
    // falls of the write: 0..26 address and pointer, 27 + 7 - i bit i of data byte 0
    u_ctrl.ring_fall = u_ctrl.n_falls + 27 + 7 - 2;
    write_txn(p, {8'h25, 8'h00, 8'h00, 8'h00});
    if (u_ctrl.ring_sda_edge != 1) fail("ring case: SDA did not rise on the ringing fall");
    point_rstart(p);
    read_txn(4, 1);
    settle("ring on a rising data bit");
    p = 4 * rnd(64);
    write_txn(p, {8'h79, 8'h56, 8'h34, 8'h12});
    // falls: 0..26 address and pointer, 27 repeated START, 28..36 address R, 37..44 byte 0, 45 its ACK
    u_ctrl.ring_fall = u_ctrl.n_falls + 45;
    point_rstart(p);
    read_txn(4, 1);
    if (u_ctrl.ring_sda_edge != -1) fail("ring case: SDA did not fall on the ringing fall");
    settle("ring on the ACK of read byte 0");
    u_ctrl.ring_fall = -1;
    rings_before = u_ctrl.n_rings;
    u_ctrl.ring_on = 1;
    test_basic();
    test_partial();
    test_broken();
    test_random();
    u_ctrl.ring_on = 0;
    if (u_ctrl.n_rings - rings_before < 1000)
      fail($sformatf("%0d ringing falls with every fall ringing", u_ctrl.n_rings - rings_before));
    same_before = n_same_cycle;
    scl_skew_on = 1;
    test_basic();
    test_partial();
    test_random();
    scl_skew_on = 0;
    $display("tb_i2c SCL %0.1f ns late: %0d SDA edges in the cycle of an SCL fall", SCL_SKEW,
             n_same_cycle - same_before);
    if (n_same_cycle - same_before < 1000)
      fail($sformatf("%0d SDA edges in the cycle of an SCL fall with SCL late",
                     n_same_cycle - same_before));
  endtask

  // ---------------------------------------------------------------- reset timing at the pins
  // Out of reset a filter takes its first level after 24 equal samples (Slow control). For a line
  // change first sampled N cycles after the release cycle (the first whose closing edge samples
  // rst_ni high): with N <= 21 the filter cannot have 24 samples of the old level (at most two of
  // them taken by the synchronizer before the release), so the new level is its first, with no
  // edge; with N >= 28 (24 samples, the two synchronizer stages, two cycles of slack) the old level
  // is, and the change is an edge; in between either.
  localparam int FIRST_NEW_MAX = 21;
  localparam int FIRST_OLD_MIN = 28;

  bit scl_watch = 0;  // record the time of the line's next change
  bit sda_watch = 0;
  realtime scl_watch_t;
  realtime sda_watch_t;

  always @(scl_line)
    if (scl_watch) begin
      scl_watch_t = $realtime;
      scl_watch   = 0;
    end
  always @(sda_line)
    if (sda_watch) begin
      sda_watch_t = $realtime;
      sda_watch   = 0;
    end

  // Index of the last rising clock edge at or before t (edge k at 1.25 + 2.5 (k - 1) ns).
  function automatic longint edge_index(input realtime t);
    longint ps;
    ps = longint'(t * 1000.0);
    return (ps < 1250) ? 0 : (ps - 1250) / 2500 + 1;
  endfunction

  // Cycles from the release cycle (edge rel) to the first edge sampling a change at t: lo..hi,
  // two values for a change on an edge (sampled there or at the next).
  function automatic void pin_cycles(input realtime t, input longint rel, output int lo,
                                     output int hi);
    longint ps;
    ps = longint'(t * 1000.0);
    hi = int'(edge_index(t) + 1 - rel);
    lo = (ps >= 1250 && (ps - 1250) % 2500 == 0) ? hi - 1 : hi;
  endfunction

  // "a..b,c" of the set bits.
  function automatic string set_text(input bit [63:0] set);
    string s;
    int i;
    int j;
    s = "";
    i = 0;
    while (i < 64) begin
      if (set[i]) begin
        j = i;
        while (j < 63 && set[j+1]) j++;
        s = {s, (s == "") ? "" : ",", (j == i) ? $sformatf("%0d", i) : $sformatf("%0d..%0d", i, j)};
        i = j + 1;
      end else begin
        i++;
      end
    end
    return (s == "") ? "none" : s;
  endfunction

  string lost_by_tail = "";  // SCL edges lost per case of test_reset_foreign's short held phases

  // rst_ni low for n_low cycles, offset cycles into the controller's held phase, which ends tail
  // cycles after the release.
  task automatic reset_in_pause(input int offset, input int n_low, input int tail);
    /*verilator no_inline_task*/
    int lost;
    int min_lost;
    int max_lost;
    longint rel;
    int n_lo;
    int n_hi;
    while (!u_ctrl.in_pause) @(posedge clk);
    repeat (offset) @(posedge clk);
    rst_n <= 1'b0;
    scl_watch = 1;  // SCL is held until the phase ends
    repeat (n_low) @(posedge clk);
    rst_n <= 1'b1;
    rel = edge_index($realtime) + 1;
    // the filters have taken the lines' levels (24 samples), before the held phase ends or, with a
    // short one, after the edge that ends it
    repeat ((tail < 60) ? tail + 60 : 60) @(posedge clk);
    // at most the edge still in the filter at the reset is lost; with a short held phase the edge
    // ending it too, when the filter may take its level as the first (FIRST_NEW_MAX and
    // FIRST_OLD_MIN, at the pins); out of reset there is no edge
    min_lost = 0;
    max_lost = 1;
    if (tail < 60) begin
      if (scl_watch) fail($sformatf("held phase %0d cycles after the release did not end", tail));
      pin_cycles(scl_watch_t, rel, n_lo, n_hi);
      if (n_hi <= FIRST_NEW_MAX) min_lost = 1;
      if (n_lo < FIRST_OLD_MIN) max_lost = 2;
    end
    scl_watch = 0;
    lost = u_ctrl.n_scl_edges - n_scl_edges_seen - n_scl_edges_lost;
    if (lost < min_lost || lost > max_lost)
      fail($sformatf(
           "%0d SCL edges lost over a reset, held %0d cycles after it%s, expected %0d..%0d",
           lost,
           tail,
           (tail < 60) ? $sformatf(" (SCL fell %0d..%0d cycles after the release at the pins)",
                                   n_lo, n_hi) : "",
           min_lost,
           max_lost
           ));
    if (tail < 60) lost_by_tail = {lost_by_tail, $sformatf("%0d", lost)};
    n_scl_edges_lost += lost;
  endtask

  // The data bytes of another device's read that spell [own address W] [pointer 0x0008] [word
  // 0x03A55A01]: a target that joined it would write CTRL.
  function automatic void foreign_data(output logic [7:0] data[$]);
    logic [7:0] own_w;  // a queue's concatenation takes its operands as elements
    own_w = {own_addr, 1'b0};
    data = {own_w, 8'h00, 8'h08, 8'h01, 8'h5A, 8'hA5, 8'h03};
  endfunction

  // Cycles with SDA pulled by the target, until done.
  task automatic count_oe(ref bit done, ref int n_oe);
    /*verilator no_inline_task*/
    while (!done) begin
      @(posedge clk);
      if (sda_oe !== 1'b0) n_oe++;
    end
  endtask

  // Controller SCL edges the target's filter has not passed.
  function automatic int scl_unseen();
    return u_ctrl.n_scl_edges - n_scl_edges_seen;
  endfunction

  function automatic void check_edges_kept(input string what, input int unseen_before);
    if (scl_unseen() != unseen_before)
      fail($sformatf("%s: %0d SCL edges lost over the reset on the idle bus", what,
                     scl_unseen() - unseen_before));
  endfunction

  // A read from another device (the bench playing it) whose data bytes spell [own address W]
  // [pointer 0x0008] [word 0x03A55A01], with a reset in the slot opened by fall number fall of that
  // transfer (other_read_txn), in its SCL-high phase or its low one: the target stays off SDA,
  // makes no request and no report (Interface specification, Slow control); then a read of the word
  // and a write to it work.
  task automatic reset_foreign_case(input int fall, input bit low, input int offset,
                                    input int n_low, input int tail = 100);
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    bit done;
    int n_oe;
    foreign_data(data);
    u_ctrl.pause_fall = u_ctrl.n_falls + fall;
    u_ctrl.pause_low = low;
    u_ctrl.pause_cycles = offset + n_low + tail;
    done = 0;
    n_oe = 0;
    fork
      begin
        u_ctrl.other_read_txn(other_addr(), data);
        done = 1;
      end
      reset_in_pause(offset, n_low, tail);
      count_oe(done, n_oe);
    join
    u_ctrl.pause_fall = -1;
    if (n_oe != 0)
      fail($sformatf(
           "reset at fall %0d (%s phase) +%0d cycles, %0d low, held %0d after: i2c_sda_oe_o 1 for %0d cycles in another device's transfer",
           fall,
           low ? "low" : "high",
           offset,
           n_low,
           tail,
           n_oe
           ));
    settle($sformatf("reset in another device's transfer, fall %0d", fall));
    point_rstart(16'h0008);
    read_txn(4, 1);
    write_txn(16'h0008, {8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256))});
    point_rstart(16'h0008);
    read_txn(4, 1);
    settle("after a reset in another device's transfer");
    n_resets++;
  endtask

  // In the device's ACK slot (SCL high, SDA low) at 20, 35, 50 cycles for 4, 8, 12 cycles; then
  // elsewhere in the transfer: address bit 7, data bit 7, a controller ACK and the final NACK (SCL
  // high), a data bit's SCL-low phase, and two drawn places. Last, the ACK slot ends 0..40 cycles
  // after the release: SCL falls and SDA may change before, while or after the filters take their
  // first levels.
  task automatic test_reset_foreign();
    /*verilator no_inline_task*/
    int offsets[3] = '{20, 35, 50};
    int lengths[3] = '{4, 8, 12};
    foreach (offsets[i]) foreach (lengths[j]) reset_foreign_case(8, 0, offsets[i], lengths[j]);
    reset_foreign_case(0, 0, 20 + rnd(31), 4 + rnd(9));
    reset_foreign_case(9, 0, 20 + rnd(31), 4 + rnd(9));
    reset_foreign_case(17 + 9 * 2, 0, 20 + rnd(31), 4 + rnd(9));
    reset_foreign_case(17 + 9 * 6, 0, 20 + rnd(31), 4 + rnd(9));
    reset_foreign_case(9 + 9 * 3 + 2, 1, 20 + rnd(31), 4 + rnd(9));
    for (int k = 0; k < 2; k++)
      reset_foreign_case(rnd(9 + 9 * 7), rnd(2), 20 + rnd(31), 4 + rnd(9));
    for (int tail = 0; tail <= 40; tail++) reset_foreign_case(8, 0, 20, 4, tail);
    $display(
        "tb_i2c reset_foreign SCL edges lost, the held phase ending 0..40 cycles after the release: %s",
        lost_by_tail);
  endtask

  // rst_ni low for n_low cycles on the idle bus, released so that an SDA change made on return is
  // first sampled n cycles after the release cycle (edge rel); the controller's wait of tBUF after
  // a release is cleared, so a START may come at once.
  task automatic reset_before(input int n, input int n_low, output longint rel);
    /*verilator no_inline_task*/
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (n_low) @(posedge clk);
    rst_n <= 1'b1;
    rel = edge_index($realtime) + 1;
    sda_watch = 1;
    repeat (n) @(posedge clk);  // edge rel + n - 1; u_ctrl set free_at at the release
    u_ctrl.free_at = 0.0;
    #(real'(1 + rnd(2499)) / 1000.0);  // off the edge
  endtask

  bit [63:0] start_n_acked = '0;  // test_reset_start: N at the pins of the START of each outcome
  bit [63:0] start_n_unseen = '0;
  bit [63:0] start_n_all = '0;
  int n_start_acked = 0;
  int n_start_unseen = 0;

  // n_pins: cycles from the release to the START's SDA fall at the pins, which must be the n the
  // bench timed.
  function automatic void start_pins(input longint rel, input int n, input string what,
                                     output int n_pins);
    int n_lo;
    if (sda_watch) begin
      fail($sformatf("%s: no SDA change after the release", what));
      sda_watch = 0;
      n_pins = -1;
      return;
    end
    pin_cycles(sda_watch_t, rel, n_lo, n_pins);
    if (n_lo != n || n_pins != n)
      fail($sformatf("%s: SDA fell %0d..%0d cycles after the release, %0d meant", what, n_lo,
                     n_pins, n));
    if (n_pins >= 0 && n_pins < 64) start_n_all[n_pins] = 1'b1;
  endfunction

  // A write [own W] [pointer] [4 data bytes] STOP whose START's SDA falls n cycles after the
  // release at the pins, rst_ni low 4..12 cycles, the bus idle before. Either the START is seen:
  // every byte ACKed and the word written; or not (Slow control: not seen within the filter's
  // first level): no byte ACKed, no request, SDA never pulled, and after tBUF the same write
  // works; up to FIRST_NEW_MAX only the second, from FIRST_OLD_MIN only the first. Then a read of
  // the word; no SCL edge is lost or made over the reset.
  task automatic reset_start_write(input int n);
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    logic [31:0] word;
    bit ack;
    bit ack_addr;
    bit done;
    int n_acks;
    int n_oe;
    int n_pins;
    int p;
    int scl_unseen_before;  // controller SCL edges not seen by the target
    longint rel;
    string what;
    what = $sformatf("START %0d cycles after a reset, own write", n);
    p = 4 * rnd(64);
    random_data(data, 4);
    word = {data[3], data[2], data[1], data[0]};
    scl_unseen_before = scl_unseen();
    reset_before(n, 4 + rnd(9), rel);
    done = 0;
    n_oe = 0;
    n_acks = 0;
    fork
      begin
        u_ctrl.start_cond();
        u_ctrl.send_byte({own_addr, 1'b0}, ack_addr);
        u_ctrl.send_byte(8'(p >> 8), ack);
        n_acks += int'(ack);
        u_ctrl.send_byte(8'(p), ack);
        n_acks += int'(ack);
        for (int i = 0; i < 4; i++) begin
          if (i == 3 && ack_addr) exp_req_q.push_back('{1'b1, p, word});
          u_ctrl.send_byte(data[i], ack, i == 3);
          n_acks += int'(ack);
        end
        u_ctrl.stop_cond();
        done = 1;
      end
      count_oe(done, n_oe);
    join
    start_pins(rel, n, what, n_pins);
    settle(what);
    if (ack_addr) begin
      if (n_acks != 6) fail($sformatf("%s: address ACKed, %0d of 6 bytes after it", what, n_acks));
      if (!rf_mem.exists(p) || rf_mem[p] != word)
        fail($sformatf("%s: address ACKed, register %04h holds %08h, written %08h", what, p,
                       rf_mem.exists(p) ? rf_mem[p] : 0, word));
      exp_mem[p] = word;
      n_words_written++;
      bfm_ptr = (p + 4) & 16'hFFFF;
      if (n_pins <= FIRST_NEW_MAX) fail($sformatf("%s: seen, within the first level", what));
      n_start_acked++;
      if (n_pins >= 0 && n_pins < 64) start_n_acked[n_pins] = 1'b1;
    end else begin
      if (n_oe != 0)
        fail($sformatf("%s: address not ACKed, i2c_sda_oe_o 1 for %0d cycles", what, n_oe));
      check_kept(p, what);
      if (n_pins >= FIRST_OLD_MIN) fail($sformatf("%s: not seen, after the first level", what));
      n_start_unseen++;
      if (n_pins >= 0 && n_pins < 64) start_n_unseen[n_pins] = 1'b1;
      write_txn(p, data);
    end
    point_rstart(p);
    read_txn(4, 1);
    settle($sformatf("%s, read back", what));
    check_edges_kept(what, scl_unseen_before);
    n_resets++;
  endtask

  // A read from another device (other_read_txn, its data bytes spelling [own address W] [pointer
  // 0x0008] [word 0x03A55A01]) whose START's SDA falls n cycles after the release at the pins:
  // seen or not, the target stays off SDA and makes no request or report; then a read, a write
  // and a read of an own word work.
  task automatic reset_start_foreign(input int n);
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    bit done;
    int n_oe;
    int n_pins;
    int p;
    int scl_unseen_before;
    longint rel;
    string what;
    what = $sformatf("START %0d cycles after a reset, another device's read", n);
    foreign_data(data);
    scl_unseen_before = scl_unseen();
    reset_before(n, 4 + rnd(9), rel);
    done = 0;
    n_oe = 0;
    fork
      begin
        u_ctrl.other_read_txn(other_addr(), data);
        done = 1;
      end
      count_oe(done, n_oe);
    join
    start_pins(rel, n, what, n_pins);
    if (n_oe != 0) fail($sformatf("%s: i2c_sda_oe_o 1 for %0d cycles", what, n_oe));
    settle(what);
    p = 4 * rnd(64);
    point_rstart(p);
    read_txn(4, 1);
    random_data(data, 4);
    write_txn(p, data);
    point_rstart(p);
    read_txn(4, 1);
    settle($sformatf("%s, own transfers after it", what));
    check_edges_kept(what, scl_unseen_before);
    n_resets++;
  endtask

  // The START of an own write and of another device's read n = 20..40 cycles after the release.
  task automatic test_reset_start();
    /*verilator no_inline_task*/
    for (int n = 20; n <= 40; n++) begin
      reset_start_write(n);
      reset_start_foreign(n);
    end
    $display(
        "tb_i2c reset_start START N at the pins %s; own write ACKed %0d (N %s), not ACKed %0d (N %s)",
        set_text(start_n_all), n_start_acked, set_text(start_n_acked), n_start_unseen,
        set_text(start_n_unseen));
  endtask

  task automatic test_random();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    int kind;
    bit rstart;
    for (int t = 0; t < int'(num_txns); t++) begin
      kind = rnd(10);
      if (kind < 4) begin
        // whole words, sometimes a partial word; a repeated START continues as a read
        random_data(data, 4 * rnd(4) + ((rnd(4) == 0) ? 1 + rnd(3) : 0));
        rstart = rnd(3) == 0;
        write_txn(pick_ptr(), data, rstart);
        if (rstart) read_txn(1 + rnd(8), 1);
      end else if (kind < 7) begin
        point_rstart(pick_ptr());
        read_txn(1 + rnd(12), 1);
      end else if (kind < 9) begin
        read_txn(1 + rnd(9));
      end else begin
        other_txn((rnd(3) == 0) ? 7'h00 : other_addr(), rnd(2) == 1, rnd(3));
      end
      settle("random");
    end
  endtask

  // The register at p holds what the bench wrote there: no lost repeated START wrote it.
  function automatic void check_kept(input int p, input string what);
    int unsigned want;
    want = exp_mem.exists(p) ? exp_mem[p] : init_word(p);
    if (rf_mem.exists(p) && rf_mem[p] != want)
      fail($sformatf("%s: register %04h written %08h, holds %08h", what, p, rf_mem[p], want));
  endfunction

  // Every START and repeated START at tHD;STA 260 ns with a 50 ns SDA spike 40..57 ns after its
  // SDA fall (Design review, I2C line-conditioning review, L3): the filtered fall comes up to about
  // 107 ns late and the 48-cycle window still ends before SCL falls. First the offset swept in
  // 1 ns steps over a START write of a word, [address W] [pointer] Sr [address R] of it, and
  // [address W] [pointer] STOP with a read after it; then the basic, partial and random parts
  // with the offset drawn per condition.
  task automatic test_start_spike();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    logic [7:0] none[$];
    int p;
    int spikes_before;
    spikes_before = u_ctrl.n_start_spikes;
    u_ctrl.start_spike_on = 1;
    for (int k = 0; k <= 17; k++) begin
      int errors_before;
      errors_before = errors + u_ctrl.errors;
      u_ctrl.start_spike_ofs = 40.0 + real'(k);
      p = 4 * rnd(64);
      random_data(data, 4);
      write_txn(p, data);
      point_rstart(p);
      read_txn(4, 1);
      check_kept(p, $sformatf("spike at %0d ns, read through a repeated START", 40 + k));
      write_txn(p, none);  // pointer only, then STOP
      read_txn(4);
      check_kept(p, $sformatf("spike at %0d ns, read after a STOP", 40 + k));
      settle($sformatf("START spike at %0d ns", 40 + k));
      // past the first 20 messages, which offsets fail
      if (errors + u_ctrl.errors != errors_before)
        $display(
            "tb_i2c START spike at %0d ns: %0d errors",
            40 + k,
            errors + u_ctrl.errors - errors_before
        );
    end
    u_ctrl.start_spike_ofs = -1.0;
    test_basic();
    test_partial();
    test_random();
    u_ctrl.start_spike_on = 0;
    foreach (exp_mem[a]) check_kept(a, "START spikes");
    // 18 sweep cases of 5 conditions; the later parts add more
    if (u_ctrl.n_start_spikes - spikes_before < 18 * 5)
      fail($sformatf("%0d START spikes", u_ctrl.n_start_spikes - spikes_before));
  endtask

  // Gap of close SDA edges: 26..45 cycles at the pins, plus up to one. The filter passes a level
  // held 24 samples, and the second filtered edge falls inside the first's 48-cycle window.
  function automatic realtime edge_gap();
    return real'(26 + rnd(20)) * T_CLK + real'(rnd(2500)) / 1000.0;
  endfunction

  // SCL high before the first edge: tSU;STO (tSU;STA) plus up to a cycle, or 0..50 ns (short).
  function automatic realtime edge_setup(input bit short);
    if (short) return real'(rnd(50001)) / 1000.0;
    return T_SU_STO + real'(rnd(2500)) / 1000.0;
  endfunction

  // Two to four SDA edges in one SCL-high time, the gap drawn per case (Slow control, Line
  // conditioning: a second edge within the 48 cycles makes the first take effect at once; it
  // waits its own 48). Each case is checked by what its conditions do (partial-word report and its
  // code, the pointer, no request for a cut word, the address byte after a START in force) and
  // followed by a transfer; then the basic and partial parts.
  task automatic test_double_edge();
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    bit rstart;
    int close_before;
    close_before = u_ctrl.n_close_edges;
    // idle bus: START, STOP (nothing happens); START, STOP, START (the address byte follows)
    for (int k = 0; k < 2; k++) begin
      u_ctrl.sda_edges(2, edge_gap());
      random_data(data, 4);
      write_txn(pick_ptr(), data);
      u_ctrl.sda_edges(3, edge_gap());
      read_txn(1 + rnd(8), 1);
      settle("idle bus, close SDA edges");
    end
    // end of a write, m bytes into a word after 0 or 1 whole words: STOP, START, the STOP's SDA
    // rise tSU;STO or 0..50 ns after SCL's (a repeated START whose SDA rises late): PARTIAL_STOP,
    // not PARTIAL_RSTART; the address byte follows, and the read is at the word
    for (int m = 0; m < 4; m++) begin
      for (int late = 0; late < 2; late++) begin
        random_data(data, 4 * rnd(2) + m);
        write_txn(pick_ptr(), data, 0, -1, -1, 2, edge_gap(), edge_setup(late == 1));
        read_txn(1 + rnd(8), 1);
        settle($sformatf("STOP then START after %0d bytes of a word", m));
      end
    end
    // START, STOP: PARTIAL_RSTART; a new transfer reads at the word
    for (int m = 0; m < 4; m++) begin
      random_data(data, 4 * rnd(2) + m);
      write_txn(pick_ptr(), data, 1, -1, -1, 2, edge_gap(), edge_setup(0));
      read_txn(1 + rnd(8));
      settle($sformatf("START then STOP after %0d bytes of a word", m));
    end
    // START, STOP, START (PARTIAL_RSTART) and STOP, START, STOP, START (PARTIAL_STOP)
    random_data(data, 4 * rnd(2) + 1 + rnd(3));
    write_txn(pick_ptr(), data, 1, -1, -1, 3, edge_gap(), edge_setup(0));
    read_txn(1 + rnd(8), 1);
    random_data(data, 4 * rnd(2) + 1 + rnd(3));
    write_txn(pick_ptr(), data, 0, -1, -1, 4, edge_gap(), edge_setup(rnd(2) == 1));
    read_txn(1 + rnd(8), 1);
    settle("three and four edges at the end of a write");
    // inside byte i of a word after 1..8 of its bits (8: in bit 0, before its ACK slot): the byte
    // is dropped, i bytes count
    for (int i = 0; i < 4; i++) begin
      rstart = rnd(2) == 1;
      random_data(data, 4 * rnd(2) + i + 1);
      write_txn(pick_ptr(), data, rstart, -1, 1 + rnd(8), 2, edge_gap());
      read_txn(1 + rnd(8), !rstart);
      settle($sformatf("%s inside byte %0d", rstart ? "START then STOP" : "STOP then START", i));
    end
    // a read ended in the controller's ACK slot of byte k by STOP, START (the pointer stays at the
    // word, read again after the START; after byte 3 it is at the next word, not read before),
    // and in its NACK slot by START, STOP
    for (int k = 0; k < 4; k++) begin
      point_rstart(pick_ptr());
      read_txn(4 * rnd(2) + k + 1, 1, 1, 2, edge_gap());
      read_txn(1 + rnd(8), 1);
      point_rstart(pick_ptr());
      read_txn(4 * rnd(2) + k + 1, 1, 0, 2, edge_gap());
      read_txn(1 + rnd(8));
      settle($sformatf("read ended in the ACK and NACK slots of byte %0d", k));
    end
    test_basic();
    test_partial();
    // 2 x 3 idle, 8 + 4 + 2 + 3 ends of a write, 4 cut bytes, 8 reads
    if (u_ctrl.n_close_edges - close_before != 35)
      fail($sformatf("%0d close SDA edges, 35 expected", u_ctrl.n_close_edges - close_before));
  endtask

  // An SDA edge with SCL high and the SCL fall K core cycles after it at the pins (Interface
  // specification, Slow control). SDA is seen 4 cycles behind SCL, so the filtered fall comes K - 4
  // cycles after the filtered edge, in the 48th cycle of the START/STOP window at K = 52. The
  // target's filters and the checker's may be a cycle apart: within COND_K_UNSURE of 52 either
  // outcome stands, below that the edge is a data change, above it a START or STOP. The sweep goes
  // 2 further each side.
  localparam int COND_SDA_LAG = 4;
  localparam int COND_K_END = COND_HOLD + COND_SDA_LAG;  // the fall in the window's 48th cycle
  localparam int COND_K_UNSURE = 2;
  localparam int COND_K_SWEEP = COND_K_UNSURE + 2;
  localparam int COND_K_LO = COND_K_END - COND_K_SWEEP;
  localparam int COND_K_HI = COND_K_END + COND_K_SWEEP;
  localparam int COND_CASES_PER_K = 22;  // 8 writes, 8 reads, 4 other-device, 2 idle

  int n_cond_taken[COND_K_HI-COND_K_LO+1];  // visible outcomes per K: START or STOP
  int n_cond_data[COND_K_HI-COND_K_LO+1];  // ... data change
  int n_cond_cases = 0;

  // One of two texts as a string (a ternary of literals of unequal length prints padded).
  function automatic string str_if(input bit c, input string if_set, input string if_clear);
    return c ? if_set : if_clear;
  endfunction

  // 1: the edge must be taken as START or STOP, 0: it must be a data change, -1: either.
  function automatic int cond_sure(input int k);
    if (k - COND_K_END > COND_K_UNSURE) return 1;
    if (COND_K_END - k > COND_K_UNSURE) return 0;
    return -1;
  endfunction

  function automatic void cond_outcome(input int k, input bit taken, input string what);
    int sure;
    sure = cond_sure(k);
    if (taken) n_cond_taken[k-COND_K_LO]++;
    else n_cond_data[k-COND_K_LO]++;
    if (sure >= 0 && taken != sure)
      fail($sformatf(
           "%s, K %0d: the edge was taken as %s, the specification gives %s",
           what,
           k,
           str_if(taken, "START/STOP", "data"),
           str_if(sure == 1, "START/STOP", "data")
           ));
  endfunction

  // After each case: a read at the pointer the outcome left, then a word written there and read
  // back.
  task automatic cond_edge_after(input string what);
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    int p;
    settle(what);
    p = bfm_ptr;
    read_txn(4);
    random_data(data, 4);
    write_txn(p, data);
    point_rstart(p);
    read_txn(4, 1);
    settle($sformatf("after %s", what));
    n_cond_cases++;
  endtask

  // Own write: 0 or 1 whole word, m bytes of the next, then bit 7 of byte m with SDA rising (STOP
  // candidate) or falling (START), 3 bits more and STOP. Taken, the write ends at the edge (a
  // START then gets 3 address bits); else byte m is cut by the STOP. For m > 0 the partial word is
  // reported at the edge (PARTIAL_STOP, PARTIAL_RSTART after a START) or at the STOP
  // (PARTIAL_STOP); nothing is written and the pointer stays at the word.
  task automatic cond_edge_write(input int k, input int m, input bit rise);
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    logic [31:0] word;
    bit ack;
    bit taken;
    int sure;
    int code_taken;
    longint stop_at;
    string what;
    what = $sformatf("K %0d, write, SDA %s in bit 7 of byte %0d", k,
                     str_if(rise, "rising", "falling"), m);
    sure = cond_sure(k);
    random_data(data, 4 * rnd(2) + m);
    bfm_ptr = 4 * rnd(60);  // ordinary registers: every word accepted
    u_ctrl.address_ptr(bfm_ptr);
    foreach (data[i]) begin
      word[8*(i%4)+:8] = data[i];
      if (i % 4 == 3) exp_req_q.push_back('{1'b1, bfm_ptr, word});
      u_ctrl.send_byte(data[i], ack, i % 4 == 3);
      if (!ack) fail($sformatf("%s: byte %0d of the word at %04h not ACKed", what, i % 4, bfm_ptr));
      if (i % 4 == 3) begin
        exp_mem[bfm_ptr] = word;
        n_words_written++;
        bfm_ptr += 4;
      end
    end
    code_taken = rise ? int'(ERR_PARTIAL_STOP) : int'(ERR_PARTIAL_RSTART);
    if (m > 0) begin
      exp_err_q.push_back('{(sure == 1) ? code_taken : int'(ERR_PARTIAL_STOP), bfm_ptr, 1'b0});
      maybe_code = (sure == -1) ? code_taken : -1;
      n_partial++;
    end
    last_err_cycle = -1;
    u_ctrl.edge_before_fall(!rise, k);
    u_ctrl.send_bits(8'(rnd(256)), 3);
    stop_at = cycle;
    u_ctrl.stop_cond();
    settle(what);
    maybe_code = -1;
    if (m > 0) begin
      // reported before the STOP's clock: the edge was taken
      taken = last_err_cycle >= 0 && last_err_cycle < stop_at;
      if (!rise && taken != (last_err_code == int'(ERR_PARTIAL_RSTART)))
        fail($sformatf(
             "%s: report %02h %0d cycles %s the STOP's clock",
             what,
             last_err_code,
             taken ? stop_at - last_err_cycle : last_err_cycle - stop_at,
             str_if(taken, "before", "after")
             ));
      cond_outcome(k, taken, what);
    end
    cond_edge_after(what);
  endtask

  // Own read of the word at p, bytes 0..j, the last one's slot the edge's: ACK with SDA then
  // rising (STOP candidate), or NACK with SDA falling (START). After the ACK the controller reads
  // 8 bits and NACKs them: taken, the target is off the bus (0xFF) and reads nothing; else it sends
  // byte j + 1 (after byte 3, byte 0 of p + 4, read then). After the NACK, 3 bits. Then STOP.
  task automatic cond_edge_read(input int k, input int j, input bit ack_rise);
    /*verilator no_inline_task*/
    logic [7:0] data[$];
    logic [7:0] b;
    logic [7:0] next_byte;
    int unsigned word;
    bit ack;
    bit seen;
    bit taken;
    int p;
    int sure;
    int maybe_before;
    string what;
    what = $sformatf("K %0d, read, %s in the slot of byte %0d", k,
                     str_if(ack_rise, "ACK then SDA rising", "NACK then SDA falling"), j);
    sure = cond_sure(k);
    p = 4 * rnd(60);
    // no 0xFF byte in the two words: a byte of them tells the target's send from SDA released
    random_data(data, 8);
    foreach (data[i]) if (data[i] == 8'hFF) data[i] = 8'hFE;
    write_txn(p, data);
    point_rstart(p);
    u_ctrl.send_byte({own_addr, 1'b1}, ack);
    if (!ack) fail($sformatf("%s: own address (read) not ACKed", what));
    exp_req_q.push_back('{1'b0, p, 0});
    word = exp_read(p);
    for (int i = 0; i <= j; i++) begin
      if (i < j) begin
        u_ctrl.recv_byte(b, 1, i == 0);
      end else begin
        for (int bit_idx = 7; bit_idx >= 0; bit_idx--) begin
          u_ctrl.bit_slot(1'b1, 1'b0,
                          (bit_idx == 7 && i == 0) ? u_ctrl.CAT_RD_FIRST : u_ctrl.CAT_RD, seen);
          b[bit_idx] = seen;
        end
      end
      if (b != 8'(word >> (8 * i)))
        fail($sformatf("%s: byte %0d %02h, expected %02h", what, i, b, 8'(word >> (8 * i))));
    end
    next_byte = (j == 3) ? 8'(exp_read(p + 4)) : 8'(word >> (8 * (j + 1)));
    if (ack_rise && j == 3 && sure == 0) exp_req_q.push_back('{1'b0, p + 4, 0});
    if (ack_rise && j == 3 && sure == -1) begin
      maybe_req = '{1'b0, p + 4, 0};
      maybe_req_on = 1;
    end
    maybe_before = n_maybe_reqs;
    u_ctrl.edge_before_fall(!ack_rise, k);
    if (ack_rise) begin
      u_ctrl.recv_byte(b, 0, j == 3);
      taken = b == 8'hFF;
      if (!taken && b != next_byte)
        fail($sformatf(
             "%s: next byte %02h, expected %02h (sent) or FF (the target off the bus)",
             what,
             b,
             next_byte
             ));
      if (j == 3 && sure == -1 && (n_maybe_reqs != maybe_before) == taken)
        fail($sformatf("%s: the read at %04h %s, yet the next byte was %02h", what, p + 4,
                       str_if(taken, "made", "not made"), b));
      maybe_req_on = 0;
      cond_outcome(k, taken, what);
      // the pointer moves on at the ACK slot of byte 3
      bfm_ptr = p + (((taken && j == 3) || (!taken && j >= 2)) ? 4 : 0);
    end else begin
      u_ctrl.send_bits(8'(rnd(256)), 3);
      bfm_ptr = p + ((j == 3) ? 4 : 0);
    end
    u_ctrl.stop_cond();
    cond_edge_after(what);
  endtask

  // Another device's transfer, every slot the controller's: its address (R or W), 0..2 bytes, then
  // bit 7 of the next with SDA rising or falling, 3 bits, STOP. Either outcome: the target stays
  // off SDA, makes no request and no report, and the pointer stays.
  task automatic cond_edge_other(input int k, input bit rise);
    /*verilator no_inline_task*/
    bit ack;
    int n_bytes;
    string what;
    n_bytes = rnd(3);
    what = $sformatf("K %0d, another device's transfer, SDA %s in bit 7 of byte %0d", k,
                     str_if(rise, "rising", "falling"), n_bytes);
    u_ctrl.start_cond();
    u_ctrl.send_byte({other_addr(), 1'(rnd(2))}, ack);
    if (ack) fail($sformatf("%s: another address ACKed", what));
    for (int i = 0; i < n_bytes; i++) begin
      u_ctrl.send_bits(8'(rnd(256)), 8);
      u_ctrl.send_bits(8'(rnd(256)), 1);  // the device's ACK slot, played by the controller
    end
    u_ctrl.edge_before_fall(!rise, k);
    u_ctrl.send_bits(8'(rnd(256)), 3);
    u_ctrl.stop_cond();
    n_ignored++;
    cond_edge_after(what);
  endtask

  // Idle bus: one clock with SDA falling (START candidate) or, set low while SCL is low, rising
  // (STOP); 3 bits, STOP. Either outcome: nothing at the ports.
  task automatic cond_edge_idle(input int k, input bit rise);
    /*verilator no_inline_task*/
    u_ctrl.edge_before_fall(!rise, k);
    u_ctrl.send_bits(8'(rnd(256)), 3);
    u_ctrl.stop_cond();
    cond_edge_after($sformatf("K %0d, idle bus, SDA %s", k, str_if(rise, "rising", "falling")));
  endtask

  // Every K of the sweep in every case; the outcomes the bench sees (partial-word reports of
  // writes, the byte after a read's ACK) counted per K.
  task automatic test_cond_edge();
    /*verilator no_inline_task*/
    string counts;
    for (int k = COND_K_LO; k <= COND_K_HI; k++) begin
      for (int m = 0; m < 4; m++) begin
        cond_edge_write(k, m, 1);
        cond_edge_write(k, m, 0);
      end
      for (int j = 0; j < 4; j++) begin
        cond_edge_read(k, j, 1);
        cond_edge_read(k, j, 0);
      end
      for (int i = 0; i < 2; i++) begin
        cond_edge_other(k, 1);
        cond_edge_other(k, 0);
      end
      cond_edge_idle(k, 1);
      cond_edge_idle(k, 0);
    end
    counts = "";
    for (int k = COND_K_LO; k <= COND_K_HI; k++)
      counts = {counts, $sformatf(" %0d:%0d/%0d", k, n_cond_taken[k-COND_K_LO],
                                  n_cond_data[k-COND_K_LO])};
    $display(
        "tb_i2c cond_edge K %0d..%0d cycles at the pins (either outcome %0d..%0d), START-STOP/data seen per K:%s; optional reads made %0d",
        COND_K_LO, COND_K_HI, COND_K_END - COND_K_UNSURE, COND_K_END + COND_K_UNSURE, counts,
        n_maybe_reqs);
    if (n_cond_cases != COND_CASES_PER_K * (COND_K_HI - COND_K_LO + 1))
      fail($sformatf("%0d cond_edge cases, %0d expected", n_cond_cases,
                     COND_CASES_PER_K * (COND_K_HI - COND_K_LO + 1)));
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // all: every part but cut, ring, reset_foreign, reset_start, start_spike, double_edge and
    // cond_edge
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("spike_pct=%d", spike_pct)) spike_pct = 30;
    if (!$value$plusargs("txns=%d", num_txns)) num_txns = 60;
    rng_q = 64'h9E3779B97F4A7C15 * (longint'(seed) + 1);
    do own_addr = 7'(rnd(128)); while (own_addr == '0);
    u_ctrl.addr = own_addr;
    u_ctrl.set_seed(seed);
    u_ctrl.spike_pct = spike_pct;
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    u_ctrl.checks_on = 1;
    #(T_BUF);

    if (test_name == "all" || test_name == "basic") test_basic();
    if (test_name == "all" || test_name == "refuse") test_refuse();
    if (test_name == "all" || test_name == "address") test_address();
    if (test_name == "all" || test_name == "partial") test_partial();
    if (test_name == "all" || test_name == "random") test_random();
    if (test_name == "all" || test_name == "spikes") begin
      u_ctrl.spike_pct = 100;
      test_basic();
      test_partial();
      test_random();
      u_ctrl.spike_pct = spike_pct;
    end
    if (test_name == "all" || test_name == "upset") test_upset();
    if (test_name == "all" || test_name == "watchdog") test_watchdog();
    if (test_name == "all" || test_name == "broken") test_broken();
    if (test_name == "cut") test_cut();  // a run of its own (dv/unit/i2c.mk)
    if (test_name == "ring") test_ring();
    if (test_name == "reset_foreign") test_reset_foreign();
    if (test_name == "reset_start") test_reset_start();
    if (test_name == "start_spike") test_start_spike();
    if (test_name == "double_edge") test_double_edge();
    if (test_name == "cond_edge") test_cond_edge();

    // the responder's store equals the BFM's expectation
    foreach (exp_mem[a]) begin
      if (!rf_mem.exists(a) || rf_mem[a] != exp_mem[a])
        fail($sformatf(
             "register %04h: %08h, expected %08h", a, rf_mem.exists(a) ? rf_mem[a] : 0, exp_mem[a]
             ));
    end
    foreach (rf_mem[a]) if (!exp_mem.exists(a)) fail($sformatf("register %04h written", a));
    if (n_upsets == 0 && n_mismatch != 0) fail($sformatf("%0d mismatch cycles", n_mismatch));
    if (n_upsets != 0 && n_mismatch < n_upsets)
      fail($sformatf("%0d mismatch cycles for %0d upsets", n_mismatch, n_upsets));
    if (n_scl_edges_seen + n_scl_edges_lost != u_ctrl.n_scl_edges)
      fail($sformatf(
           "filter passed %0d SCL edges (%0d lost at resets), the controller made %0d",
           n_scl_edges_seen,
           n_scl_edges_lost,
           u_ctrl.n_scl_edges
           ));
    errors += u_ctrl.errors;  // the controller's protocol and timing checks

    $display("tb_i2c timing (ns, min/max over n): %s; watchdog %0d..%0d cycles",
             u_ctrl.timing_report(), wdog_latency_min, wdog_latency_max);
    if (u_ctrl.n_start_spikes != 0)
      $display(
          "tb_i2c START spikes n=%0d, %0.3f..%0.3f ns after the SDA fall",
          u_ctrl.n_start_spikes,
          u_ctrl.start_spike_min,
          u_ctrl.start_spike_max
      );
    if (u_ctrl.n_close_edges != 0)
      $display(
          "tb_i2c close SDA edges n=%0d, %0.3f..%0.3f ns after the one before",
          u_ctrl.n_close_edges,
          u_ctrl.close_gap_min,
          u_ctrl.close_gap_max
      );
    $display(
        "tb_i2c seed=%0d test=%s address=%02h words written=%0d refused=%0d read=%0d partial=%0d cuts=%0d ignored=%0d requests=%0d spikes=%0d rings=%0d resets=%0d upsets=%0d mismatch_cycles=%0d scl_edges=%0d errors=%0d %s",
        seed, test_name, own_addr, n_words_written, n_words_refused, n_words_read, n_partial,
        n_cuts, n_ignored, n_reqs, u_ctrl.n_spikes, u_ctrl.n_rings, n_resets, n_upsets, n_mismatch,
        u_ctrl.n_scl_edges, errors, (errors == 0) ? "PASS" : "FAIL");
    if (errors != 0) $fatal(1, "tb_i2c: %0d errors", errors);
    $finish;
  end
endmodule
