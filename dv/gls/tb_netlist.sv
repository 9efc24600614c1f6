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
  localparam int unsigned WRITE_FALL_PHASE = 9;  // byte 3's request then on phase 4 or 5, clear of 0 and 9

  logic clk = 1'b0;
  logic rst_n;
  logic [2:0] rst_tmr_n;
  string test;
  int seed;
  int seed_state;  // $urandom updates its argument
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
  assign i2c_sda = i2c_sda_ctl & ~(TOP_LEVEL && g_dut[0].outs[SDA_OE_BIT]);  // wired AND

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

  // A byte and its ACK slot; last_of_word: the fall into the slot placed on WRITE_FALL_PHASE.
  task automatic i2c_write_byte(input logic [7:0] data, input bit last_of_word, output bit ack);
    bit seen;
    for (int i = 7; i >= 0; i--) i2c_bit(data[i], seen);
    while (last_of_word && xing >= 0 && cur_phase != WRITE_FALL_PHASE) wait_cycles(1);
    i2c_bit(1'b1, seen);
    ack = !seen;
  endtask

  // START, address, pointer, one 32-bit word (little-endian), STOP; a NACK fails the run.
  task automatic i2c_write_word(input logic [15:0] addr, input logic [31:0] data);
    logic [7:0] bytes[7];
    bit ack;
    bytes = '{{i2c_addr, 1'b0}, addr[15:8], addr[7:0], data[7:0], data[15:8], data[23:16], data[31:24]};
    i2c_sda_ctl = 1'b0;  // START
    wait_cycles(SCL_HIGH);
    foreach (bytes[i]) begin
      i2c_write_byte(bytes[i], i == 6, ack);
      if (!ack) begin
        $display("ERROR %t I2C write of 0x%h to 0x%h: byte %0d not acknowledged", $time, data, addr, i);
        $fflush();
        errors++;
      end
    end
    i2c_scl = 1'b0;  // STOP
    wait_cycles(SCL_LOW / 2);
    i2c_sda_ctl = 1'b0;
    wait_cycles(SCL_LOW - SCL_LOW / 2);
    i2c_scl = 1'b1;
    wait_cycles(SCL_HIGH);
    i2c_sda_ctl = 1'b1;
    wait_cycles(2 * SCL_HIGH);
    $display("NOTE %t I2C wrote 0x%h to 0x%h", $time, data, addr);
    $fflush();
  endtask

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
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = FLIP_GAP * (NUM_COPY_FLOPS + 2) + 2000;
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
    for (int i = 0; i < IN_BITS; i++) stim[i] = 1'($urandom);
    rst_n = 1'b0;
    rst_tmr_n = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.25;  // clear of the falling edge, where the output checks start
    rst_n = 1'b1;
    rst_tmr_n = '1;
    @(posedge clk);
    #0.1 check_copies_known();
    if (test == "upset" && NUM_UPSET_FLOPS == 0) begin
      $display("ERROR no copy flop to flip: the block has no triplicated state");
      errors++;
    end
    if (TOP_LEVEL) begin
      // ORBIT_LEN through the pins, the flips while it, BCR_VALUE and TRAIN_LEN are in use, then two
      // copies of one register (CONTROL_FLIP): that must change an output, or the stimulus is too weak.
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
      repeat (FLIP_GAP) @(posedge clk);
      for (int i = 0; i < NUM_UPSET_FLOPS; i++) begin
        seen = mismatch_cycles;
        if (!no_flips) upset(i, 0);
        else @(posedge clk);
        repeat (FLIP_GAP - 1) @(posedge clk);
        if (HAS_MISMATCH && !no_flips && mismatch_cycles == seen) begin  // each flip reported
          $display("ERROR flip %0d: no mismatch", i);
          errors++;
        end
      end
    end else begin
      repeat (cycles) @(posedge clk);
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
