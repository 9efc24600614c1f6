// Icarus bench on a netlist (a routed block, or the synthesized top) with the ASAP7 cell models, from
// unknown flop values: X-start (outputs and copy flops known after reset) and one-copy upsets (outputs
// against an unflipped twin, or with one instance, the top, against a recorded run without flips).
`timescale 1ns / 10ps
module tb_netlist;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned FLIP_GAP = 23;  // cycles between flips, prime to the 10-cycle crossing
  localparam int unsigned CYCLES_PER_XING = 10;
  localparam logic [7:0] FC_IDLE = 8'hA5;  // Interface specification, Fast commands
  localparam logic [7:0] FC_BCR = 8'hAA;
  localparam logic [7:0] FC_LINK_RESET = 8'h55;
  localparam int unsigned BCR_EVERY = 8;  // crossings; BCR on crossing 4 of every 8
  localparam int unsigned LINK_RESET_EVERY = 29;  // crossings; TRAIN_LEN 16 leaves 13 with headers
  // Top: ORBIT_LEN written through the I2C pins, so BC wraps every 6 crossings and BCR and the wrap
  // both show in the lane headers (BCR_VALUE 0, TRAIN_LEN 16 from reset).
  localparam logic [15:0] REG_ORBIT_LEN = 16'h000C;
  localparam logic [11:0] ORBIT_LEN = 12'd6;
  localparam int unsigned CONTROL_CYCLES = 400;  // after the two-copy flip: BCR, wraps, a training window
  // I2C at the target's cycle limits, not Fast-mode Plus: its filter needs 24 equal samples a level
  // (2 more to synchronize, SDA 4 behind SCL) and it answers a write's byte 3 within 32 cycles of the
  // SCL fall. Cycles of the core clock.
  localparam int unsigned SCL_LOW = 40;
  localparam int unsigned SCL_HIGH = 28;
  // START, repeated START and STOP: SCL high at the pin this long after the SDA edge, and the bus
  // idle this long after reset. An SDA edge is a START or STOP only if the filtered SCL stays high
  // for the next 48 cycles (Interface specification, Slow control): 52 at the pins, as the filtered
  // SDA edge comes 30 cycles after the pin's and the filtered SCL fall 26; 128 leaves 76 of margin.
  localparam int unsigned BUS_COND_HOLD = 128;
  localparam int unsigned WRITE_FALL_PHASE = 9;  // byte 3's request then on phase 4 or 5, clear of 0 and 9

  logic clk = 1'b0;
  logic rst_n;
  logic [2:0] rst_tmr_n;
  string test;
  int seed;
  int seed_state;  // $urandom updates its argument
  int traffic_state;
  int cycles;
  int errors = 0;
  int flips = 0;
  int mismatch_cycles = 0;
  int report_cycles = 0;  // the flipped twin's own upset report (REPORT_BITS) with the reference's clear
  int seen;
  logic flip_val;
  logic flip_val2;
  int output_changes = 0;  // cycles in which the reference outputs change: the stimulus reached them
  int phase = 0;
  int cur_phase = 0;  // bench phase of the cycle ending at the next rising edge (the DUT's once locked)
  int xing = -1;  // crossings since the lock
  logic fc_strobe = 1'b0;
  logic [7:0] fc_code = FC_IDLE;
  logic i2c_scl = 1'b1;
  logic i2c_sda_ctl = 1'b1;  // controller's open-drain SDA, 1 released
  wire i2c_sda;
  logic [6:0] i2c_addr = 7'h52;
  // I2C block: register-bus responder, a word memory at 0x0000..0x00FC (RSP_MEM_WORDS); other
  // addresses are refused (writes RESERVED_ADDR, reads READ_RESERVED with a word the target must not
  // send: it sends 0). Writes answered in 1..4 cycles, as Register bus bounds them; reads in 1..8, not
  // 16, so that SDA (the request 26 cycles after the SCL fall, SDA 2 after the answer) is set by the rise.
  localparam int unsigned RSP_MEM_WORDS = 64;
  localparam logic [15:0] OK_BASE = 16'h0040;
  localparam logic [15:0] REFUSED_BASE = 16'h8000;
  localparam logic [7:0] ERR_RESERVED_ADDR = 8'h01;  // Interface specification, Refusals
  localparam logic [7:0] ERR_PARTIAL_STOP = 8'h05;
  localparam logic [7:0] ERR_PARTIAL_RSTART = 8'h06;
  localparam logic [7:0] ERR_READ_RESERVED = 8'h0A;
  localparam logic [31:0] REFUSED_RDATA = 32'hDEAD_BEEF;
  logic bus_rsp_valid = 1'b0;
  logic bus_rsp_ok = 1'b0;
  logic [7:0] bus_rsp_err = '0;
  logic [31:0] bus_rsp_rdata = '0;
  logic [31:0] rsp_mem[RSP_MEM_WORDS];
  int rsp_wait = -1;  // cycles to the pending request's answer; -1 none pending
  logic rsp_write;
  logic [15:0] rsp_addr;
  logic [31:0] rsp_wdata;
  logic [48:0] exp_ops[$];  // expected requests {write, addr, wdata}, in order
  logic [31:0] read_words[$];  // answers of read requests, as the target must send them
  logic [23:0] exp_errs[$];  // expected error reports {code, addr}
  logic [48:0] exp_op;
  logic [23:0] exp_err;
  bit traffic_stop = 0;
  bit traffic_done = 0;
  int n_transfers = 0;
  int n_words_written = 0;
  int n_words_refused = 0;
  int n_words_read = 0;
  int n_partial = 0;
  int n_other_addr = 0;
  int n_requests = 0;
  int n_err_reports = 0;
  int n_sda_pulled = 0;  // cycles in which the target pulls SDA
  string ref_file;
  int ref_fd = 0;
  bit ref_write = 0;
  bit no_flips;
  bit in_control = 0;  // two-copy flip done: differences from the record are expected, not errors
  int control_diffs = 0;
  realtime control_first = 0;
  int run_cycles = 0;
  int headers = 0;
  int bc_max = 0;
  int bc_wraps = 0;
  int bc_last = -1;

  // NUM_DUTS, TOP_LEVEL, HAS_MISMATCH, IN_BITS, OUT_BITS, NUM_COPY_FLOPS, NUM_UPSET_FLOPS, CONTROL_FLIP,
  // SDA_OE_BIT, SOF_BIT, LANE_BIT, REPORT_BITS, stim, g_dut[0] (reference) and g_dut[1] (flipped) with their outs, outs_checked and mismatch
  // words, check_copies_known, show_upset, flip_copy, release_copy, has_other_copy.
  `include "tb_netlist_dut.svh"
  wire [OUT_BITS-1:0] twin_outs = g_dut[NUM_DUTS-1].outs;
  wire [MISMATCH_BITS-1:0] twin_mismatch = g_dut[NUM_DUTS-1].mismatch;
  logic [OUT_BITS-1:0] outs_last;
  logic [OUT_BITS-1:0] ref_outs;
  assign i2c_sda = i2c_sda_ctl & ~((TOP_LEVEL || I2C_BLOCK) && g_dut[0].outs[SDA_OE_BIT]);  // wired AND
  // I2C block: flips spread over several transfers (4,600 to 8,000 cycles each), not one
  localparam int unsigned BLOCK_FLIP_GAP = I2C_BLOCK ? 151 : FLIP_GAP;

  always #0.5 clk = ~clk;  // 1 ns period: zero-delay models, only the order of events matters

  always @(negedge clk) begin
    for (int i = 0; i < IN_BITS; i++) begin
      if ($urandom % 16 == 0) stim[i] = ~stim[i];
    end
    // the top locks on the first strobe out of reset; one strobe every crossing on phase 0
    fc_strobe = rst_n && phase == 0;
    if (fc_strobe) begin
      xing++;
      fc_code = xing % BCR_EVERY == 4 ? FC_BCR : xing % LINK_RESET_EVERY == 10 ? FC_LINK_RESET : FC_IDLE;
    end
    cur_phase = phase;
    phase = (phase + 1) % CYCLES_PER_XING;
  end

  // Waits end 0.1 ns after a falling edge, once cur_phase is updated.
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
    #0.1;
  endtask

  // One SCL clock from SCL high: fall, SDA at mid-low, rise. seen: SDA at the rise.
  task automatic i2c_bit(input bit value, output bit seen);
    i2c_scl = 1'b0;
    wait_cycles(SCL_LOW / 2);
    i2c_sda_ctl = value;
    wait_cycles(SCL_LOW - SCL_LOW / 2);
    i2c_scl = 1'b1;
    seen = i2c_sda;
    wait_cycles(SCL_HIGH);
  endtask

  // A byte and its ACK slot; last_of_word: the fall into the slot placed on WRITE_FALL_PHASE (top).
  task automatic i2c_write_byte(input logic [7:0] data, input bit last_of_word, output bit ack);
    bit seen;
    for (int i = 7; i >= 0; i--) i2c_bit(data[i], seen);
    while (TOP_LEVEL && last_of_word && xing >= 0 && cur_phase != WRITE_FALL_PHASE) wait_cycles(1);
    i2c_bit(1'b1, seen);
    ack = !seen;
  endtask

  // A byte from the target, then the controller's ACK (or NACK) slot.
  task automatic i2c_read_byte(input bit ack, output logic [7:0] data);
    bit seen;
    for (int i = 7; i >= 0; i--) begin
      i2c_bit(1'b1, seen);
      data[i] = seen;
    end
    i2c_bit(!ack, seen);
  endtask

  // From the idle bus (both lines high).
  task automatic i2c_start();
    i2c_sda_ctl = 1'b0;
    wait_cycles(BUS_COND_HOLD);
  endtask

  // From SCL high after an ACK slot; SDA released through the low phase, then tSU;STA.
  task automatic i2c_rstart();
    i2c_scl = 1'b0;
    i2c_sda_ctl = 1'b1;
    wait_cycles(SCL_LOW);
    i2c_scl = 1'b1;
    wait_cycles(SCL_HIGH);
    i2c_sda_ctl = 1'b0;
    wait_cycles(BUS_COND_HOLD);
  endtask

  // From SCL high after an ACK slot; the bus left idle for BUS_COND_HOLD.
  task automatic i2c_stop();
    i2c_scl = 1'b0;
    wait_cycles(SCL_LOW / 2);
    i2c_sda_ctl = 1'b0;
    wait_cycles(SCL_LOW - SCL_LOW / 2);
    i2c_scl = 1'b1;
    wait_cycles(SCL_HIGH);
    i2c_sda_ctl = 1'b1;
    wait_cycles(BUS_COND_HOLD);
  endtask

  // START, address, pointer, one 32-bit word (little-endian), STOP; a NACK fails the run.
  task automatic i2c_write_word(input logic [15:0] addr, input logic [31:0] data);
    logic [7:0] bytes[7];
    bit ack;
    bytes = '{{i2c_addr, 1'b0}, addr[15:8], addr[7:0], data[7:0], data[15:8], data[23:16], data[31:24]};
    i2c_start();
    foreach (bytes[i]) begin
      i2c_write_byte(bytes[i], i == 6, ack);
      if (!ack) begin
        $display("ERROR %t I2C write of 0x%h to 0x%h: byte %0d not acknowledged", $time, data, addr, i);
        $fflush();
        errors++;
      end
    end
    i2c_stop();
    $display("NOTE %t I2C wrote 0x%h to 0x%h", $time, data, addr);
    $fflush();
  endtask

  // ---------------------------------------------------------------- I2C block traffic
  // 0..n-1 from the traffic's own state, apart from the per-cycle pin draws, so that the transfers
  // do not follow the cycle count; the upper bits, the LCG's lower ones being the weaker
  function automatic int draw(input int n);
    return int'((32'($urandom(traffic_state)) >> 8) % 32'(n));
  endfunction

  function automatic bit rsp_accepts(input logic [15:0] addr);
    return addr < 16'(4 * RSP_MEM_WORDS);
  endfunction

  // A byte whose ACK is expected (or its NACK); what: for the message.
  task automatic i2c_send(input logic [7:0] data, input bit ack_expected, input string what);
    bit ack;
    i2c_write_byte(data, 1'b0, ack);
    if (ack != ack_expected) begin
      $display("ERROR %t I2C %s (0x%h): %s", $time, what, data, ack ? "ACK, NACK expected" : "NACK, ACK expected");
      errors++;
    end
  endtask

  // Words of a write at ptr: 'words' whole ones, then cut_bytes (0..3) bytes of one more; byte 3 of
  // each whole word queues its register-bus write, refused outside the responder's memory (NACK).
  task automatic i2c_send_words(input logic [15:0] ptr, input int words, input int cut_bytes);
    logic [31:0] data;
    logic [15:0] addr;
    for (int w = 0; w <= words; w++) begin
      addr = ptr + 16'(4 * w);
      data = {16'(draw(1 << 16)), 16'(draw(1 << 16))};
      for (int b = 0; b < (w < words ? 4 : cut_bytes); b++) begin
        if (b == 3) exp_ops.push_back({1'b1, addr, data});
        i2c_send(data[8*b+:8], b < 3 || rsp_accepts(addr), $sformatf("write of 0x%h byte %0d", addr, b));
      end
      if (w < words && rsp_accepts(addr)) n_words_written++;
      if (w < words && !rsp_accepts(addr)) n_words_refused++;
    end
  endtask

  // After a repeated START: address R, then 'words' words read from ptr, the last byte NACKed.
  task automatic i2c_read_words(input logic [15:0] ptr, input int words);
    logic [ 7:0] data;
    logic [31:0] word;
    for (int w = 0; w < words; w++) exp_ops.push_back({1'b0, ptr + 16'(4 * w), 32'h0});
    i2c_send({i2c_addr, 1'b1}, 1'b1, "address R");
    for (int w = 0; w < words; w++) begin
      for (int b = 0; b < 4; b++) begin
        i2c_read_byte(w < words - 1 || b < 3, data);
        word[8*b+:8] = data;
      end
      if (read_words.size() == 0) begin
        $display("ERROR %t I2C read of 0x%h: no register-bus read answered", $time, ptr + 16'(4 * w));
        errors++;
      end else if (read_words[0] !== word) begin
        $display("ERROR %t I2C read of 0x%h: 0x%h, expected 0x%h", $time, ptr + 16'(4 * w), word, read_words[0]);
        errors++;
      end
      if (read_words.size() != 0) void'(read_words.pop_front());
      n_words_read++;
    end
  endtask

  // One transfer, the kinds in turn so that a few transfers hold each: whole-word writes, a read after
  // a pointer write, a word cut by STOP, a word cut by a repeated START and a read, another target's
  // address (NACK, nothing on the bus); sizes, pointers (a fifth refused) and data at random.
  localparam int unsigned KIND_WRITE = 0, KIND_READ = 1, KIND_CUT_STOP = 2, KIND_CUT_RSTART = 3;
  localparam int unsigned KIND_OTHER = 4, NUM_KINDS = 6;  // 5: a second write
  task automatic i2c_transfer();
    int kind;
    int words;
    int cut_bytes;
    logic [15:0] ptr;
    kind = n_transfers % NUM_KINDS == 5 ? KIND_WRITE : n_transfers % NUM_KINDS;
    words = 1 + draw(3);
    cut_bytes = 1 + draw(3);
    ptr = (draw(5) == 0 ? REFUSED_BASE : OK_BASE) + 16'(4 * draw(8));
    i2c_start();
    if (kind == KIND_OTHER) begin
      i2c_send({draw(2) ? 7'h00 : i2c_addr ^ 7'(1 << draw(7)), 1'b0}, 1'b0, "other address");  // 0: general call
      n_other_addr++;
    end else begin
      i2c_send({i2c_addr, 1'b0}, 1'b1, "address W");
      i2c_send(ptr[15:8], 1'b1, "pointer hi");
      i2c_send(ptr[7:0], 1'b1, "pointer lo");
      if (kind == KIND_WRITE) begin
        i2c_send_words(ptr, words, 0);
      end else if (kind == KIND_READ) begin
        i2c_rstart();
        i2c_read_words(ptr, words);
      end else begin
        // a cut word leaves the pointer at it, and the read after the repeated START starts there
        words = draw(2);
        i2c_send_words(ptr, words, cut_bytes);
        exp_errs.push_back({kind == KIND_CUT_STOP ? ERR_PARTIAL_STOP : ERR_PARTIAL_RSTART, ptr + 16'(4 * words)});
        n_partial++;
        if (kind == KIND_CUT_RSTART) begin
          i2c_rstart();
          i2c_read_words(ptr + 16'(4 * words), 1);
        end
      end
    end
    i2c_stop();
    if (exp_ops.size() != 0 || exp_errs.size() != 0 || read_words.size() != 0) begin
      $display("ERROR %t I2C transfer %0d (kind %0d): %0d requests, %0d error reports not seen, %0d reads not sent",
               $time, n_transfers, kind, exp_ops.size(), exp_errs.size(), read_words.size());
      errors++;
      exp_ops.delete();
      exp_errs.delete();
      read_words.delete();
    end
    n_transfers++;
  endtask

  task automatic i2c_traffic();
    wait_cycles(BUS_COND_HOLD);  // out of reset the filters take the idle lines first
    while (!traffic_stop) i2c_transfer();
    traffic_done = 1;
  endtask

  // The responder and the checks of the reference's requests and error reports; an answer is driven
  // from a falling edge for one cycle.
  always @(negedge clk) begin
    bus_rsp_valid = 1'b0;
    if (I2C_BLOCK && rst_n) begin
      if (ref_sda_oe === 1'b1) n_sda_pulled++;
      if (rsp_wait > 0) rsp_wait--;
      if (rsp_wait == 0) begin
        bus_rsp_valid = 1'b1;
        bus_rsp_ok = rsp_accepts(rsp_addr);
        bus_rsp_err = rsp_accepts(rsp_addr) ? 8'h00 : rsp_write ? ERR_RESERVED_ADDR : ERR_READ_RESERVED;
        bus_rsp_rdata = !rsp_accepts(rsp_addr) ? REFUSED_RDATA : rsp_write ? 32'h0 : rsp_mem[rsp_addr[7:2]];
        if (rsp_write && rsp_accepts(rsp_addr)) rsp_mem[rsp_addr[7:2]] = rsp_wdata;
        if (!rsp_write) read_words.push_back(rsp_accepts(rsp_addr) ? rsp_mem[rsp_addr[7:2]] : 32'h0);
        rsp_wait = -1;
      end
      if (ref_req_valid === 1'b1) begin
        n_requests++;
        if (rsp_wait >= 0) begin
          $display("ERROR %t register-bus request before the answer to the one before", $time);
          errors++;
        end
        exp_op = exp_ops.size() != 0 ? exp_ops.pop_front() : 'x;
        if ($isunknown(exp_op)) begin
          $display("ERROR %t unexpected register-bus %s of 0x%h", $time, ref_req_write ? "write" : "read",
                   ref_req_addr);
          errors++;
        end else if (exp_op[48] !== ref_req_write || exp_op[47:32] !== ref_req_addr ||
                     (ref_req_write && exp_op[31:0] !== ref_req_wdata)) begin
          $display("ERROR %t register-bus request write %b addr 0x%h wdata 0x%h, expected %b 0x%h 0x%h", $time,
                   ref_req_write, ref_req_addr, ref_req_wdata, exp_op[48], exp_op[47:32], exp_op[31:0]);
          errors++;
        end
        rsp_write = ref_req_write;
        rsp_addr  = ref_req_addr;
        rsp_wdata = ref_req_wdata;
        rsp_wait  = 1 + draw(ref_req_write ? 4 : 8);
      end
      if (ref_err_valid === 1'b1) begin
        n_err_reports++;
        exp_err = exp_errs.size() != 0 ? exp_errs.pop_front() : 'x;
        if (exp_err !== {ref_err_code, ref_err_addr}) begin
          $display("ERROR %t error report code 0x%h addr 0x%h, expected 0x%h 0x%h (x: none)", $time, ref_err_code,
                   ref_err_addr, exp_err[23:16], exp_err[15:0]);
          errors++;
        end
      end
    end
  end

  // An upset: the copy's own D net forced to its inverse across one rising edge, so the cell holds
  // the wrong value for a cycle, then reloads from the voter. (A force on Q leaves the cell's state
  // alone: its UDP reloads at the next edge and the release shows that, not an upset state.)
  task automatic upset(input int i, input bit two);
    if (TOP_LEVEL) show_upset(i, two);
    #0.9 flip_copy(i, two);  // from a rising edge: 0.1 ns before the next
    @(posedge clk);
    #0.1 release_copy(i);
    flips++;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "xstart";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = BLOCK_FLIP_GAP * (NUM_COPY_FLOPS + 2) + 2000;
    no_flips = $test$plusargs("NO_FLIPS");
    if ($value$plusargs("REF_OUT=%s", ref_file)) begin
      ref_fd = $fopen(ref_file, "w");
      ref_write = 1;
    end else if ($value$plusargs("REF_IN=%s", ref_file)) begin
      ref_fd = $fopen(ref_file, "r");
    end else if (test == "upset" && NUM_DUTS == 1) begin
      $fatal(1, "one instance: the upset run needs +REF_IN (a run without flips, +REF_OUT)");
    end
    if (ref_file != "" && ref_fd == 0) $fatal(1, "cannot open %s", ref_file);
    seed_state = seed;
    void'($urandom(seed_state));
    traffic_state = seed ^ 32'h4932_4300;
    for (int i = 0; i < IN_BITS; i++) stim[i] = 1'($urandom);
    for (int i = 0; i < RSP_MEM_WORDS; i++) rsp_mem[i] = 32'h5A00_0000 | 32'(i * 32'h0001_0203);
    rst_n = 1'b0;
    rst_tmr_n = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.25;  // clear of the falling edge, where the output checks start
    rst_n = 1'b1;
    rst_tmr_n = '1;
    @(posedge clk);
    #0.1 check_copies_known();
    if (I2C_BLOCK) begin
      fork
        i2c_traffic();
      join_none
    end
    if (test == "upset" && NUM_UPSET_FLOPS == 0) begin
      $display("ERROR no copy flop to flip: the block has no triplicated state");
      errors++;
    end
    if (TOP_LEVEL) begin
      // ORBIT_LEN through the pins, the flips while it, BCR_VALUE and TRAIN_LEN are in use, then two
      // copies of one register (CONTROL_FLIP): that must change an output, or the stimulus is too weak.
      wait_cycles(BUS_COND_HOLD);  // out of reset the filters take the idle lines first
      i2c_write_word(REG_ORBIT_LEN, 32'(ORBIT_LEN));
      @(posedge clk);
      for (int i = 0; i < NUM_UPSET_FLOPS; i++) begin
        if (test == "upset" && !no_flips) upset(i, 0);
        else @(posedge clk);
        repeat (FLIP_GAP - 1) @(posedge clk);
      end
      if (test == "upset" && !has_other_copy(CONTROL_FLIP)) begin
        $display("ERROR control: flip %0d has no other copy found", CONTROL_FLIP);
        errors++;
      end
      if (test == "upset" && !no_flips) begin
        upset(CONTROL_FLIP, 1);
        in_control = 1;
      end else begin
        @(posedge clk);
      end
      repeat (CONTROL_CYCLES) @(posedge clk);
      if (test == "upset" && !no_flips) begin
        $display("CONTROL two copies of flip %0d: outputs differ from the run without flips in %0d of %0d cycles, first at %t",
                 CONTROL_FLIP, control_diffs, CONTROL_CYCLES, control_first);
        if (control_diffs == 0) begin
          $display("ERROR control: a majority flip changed no output, so the stimulus does not use that register");
          errors++;
        end
      end
      $display("NOTE lane headers of module 0: %0d seen, BC up to %0d, %0d returns to BC 0 (ORBIT_LEN %0d from the write)",
               headers, bc_max, bc_wraps, ORBIT_LEN);
    end else if (test == "upset") begin
      repeat (BLOCK_FLIP_GAP) @(posedge clk);
      for (int i = 0; i < NUM_UPSET_FLOPS; i++) begin
        seen = mismatch_cycles;
        if (!no_flips) upset(i, 0);
        else @(posedge clk);
        repeat (BLOCK_FLIP_GAP - 1) @(posedge clk);
        if (HAS_MISMATCH && !no_flips && mismatch_cycles == seen) begin  // each flip reported
          $display("ERROR flip %0d: no mismatch", i);
          errors++;
        end
      end
    end else begin
      repeat (cycles) @(posedge clk);
    end
    if (I2C_BLOCK) begin
      traffic_stop = 1;  // the transfer under way ends first
      wait (traffic_done);
      $display("NOTE I2C: %0d transfers: %0d words written, %0d refused, %0d read, %0d cut words, %0d to other addresses; %0d register-bus requests, %0d error reports, SDA pulled in %0d cycles",
               n_transfers, n_words_written, n_words_refused, n_words_read, n_partial, n_other_addr, n_requests,
               n_err_reports, n_sda_pulled);
      if (n_transfers == 0) begin
        $display("ERROR no I2C transfer completed");
        errors++;
      end
    end
    if (!HAS_MISMATCH && test == "upset")
      $display("NOTE no mismatch output: flips judged on the outputs only, not on their report");
    if (REPORT_BITS != 0 && test == "upset")
      $display("NOTE the flipped instance's own upset report (ERR_STATUS.VOTER, alarm_o) in %0d cycles", report_cycles);
    $display("FIGURE %s seed %0d: %0d copy flops, %0d flips, %0d mismatch cycles, %0d cycles, outputs changed in %0d",
             test, seed, NUM_COPY_FLOPS, flips, mismatch_cycles, run_cycles, output_changes);
    $display("RESULT %s", errors == 0 ? "PASS" : "FAIL");
    if (ref_fd != 0) $fclose(ref_fd);
    $finish;
  end

  // After reset: outputs known in every cycle (a payload while its valid is low excepted), the twins'
  // outputs equal, mismatch only when flipped.
  always @(negedge clk) begin
    if (rst_n) begin
      run_cycles++;
      if ($isunknown(g_dut[0].outs_checked) || $isunknown(g_dut[NUM_DUTS-1].outs_checked) ||
          $isunknown(g_dut[0].mismatch)) begin
        if (errors < 10) $display("ERROR %t unknown output %b", $time, g_dut[0].outs);
        errors++;
      end
      if (((g_dut[0].outs ^ twin_outs) & ~(REPORT_BITS & twin_outs & ~g_dut[0].outs)) !== '0) begin
        if (errors < 10) $display("ERROR %t outputs differ after flip %0d", $time, flips);
        errors++;
      end
      if ((REPORT_BITS & twin_outs & ~g_dut[0].outs) != '0) report_cycles++;
      if ((NUM_DUTS == 2 || no_flips) && g_dut[0].mismatch !== '0) begin  // g_dut[0] unflipped
        if (errors < 10) $display("ERROR %t mismatch without a flip", $time);
        errors++;
      end
      if (twin_mismatch !== '0) mismatch_cycles++;
      if (ref_fd != 0 && ref_write) $fdisplay(ref_fd, "%h", g_dut[0].outs);
      if (ref_fd != 0 && !ref_write) begin
        if ($fscanf(ref_fd, "%h\n", ref_outs) != 1) begin
          if (errors < 10) $display("ERROR %t the run without flips is shorter", $time);
          errors++;
        end else if (ref_outs !== g_dut[0].outs && in_control) begin
          if (control_diffs == 0) control_first = $realtime;
          control_diffs++;
        end else if (ref_outs !== g_dut[0].outs) begin
          if (errors < 10) $display("ERROR %t outputs differ from the run without flips after flip %0d", $time, flips);
          errors++;
        end
      end
      if (g_dut[0].outs !== outs_last) output_changes++;
      outs_last = g_dut[0].outs;
      // module 0's header is lane 0's word on phase 0 (Lane frame), [11:3] BC[8:0]; 0xC35A: training
      if (TOP_LEVEL && g_dut[0].outs[SOF_BIT] === 1'b1 && g_dut[0].outs[LANE_BIT+:16] !== 16'hC35A) begin
        headers++;
        if (int'(g_dut[0].outs[LANE_BIT+3+:9]) > bc_max) bc_max = int'(g_dut[0].outs[LANE_BIT+3+:9]);
        if (g_dut[0].outs[LANE_BIT+3+:9] == 0 && bc_last > 0) bc_wraps++;
        bc_last = int'(g_dut[0].outs[LANE_BIT+3+:9]);
      end
    end
  end
endmodule
