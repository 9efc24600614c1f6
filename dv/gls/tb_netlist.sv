// Icarus bench on a netlist (a routed block, or the synthesized top) with the ASAP7 cell models, from
// unknown flop values. +TEST=xstart: after reset every output in every cycle and every copy flop of
// the triplicated registers known. +TEST=upset: copy flops forced one by one to their inverse for a
// cycle; outputs equal an unflipped twin's, or with one instance (the top) those of a run without
// flips (+REF_OUT=file records it, +REF_IN=file compares). Blocks: random inputs; the top:
// fast-command lock, idle I2C.
`timescale 1ns / 10ps
module tb_netlist;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned FLIP_GAP = 23;  // cycles between flips, prime to the 10-cycle crossing
  localparam int unsigned CYCLES_PER_XING = 10;
  localparam logic [7:0] FC_IDLE = 8'hA5;  // Interface specification, Fast commands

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
  int seen;
  logic flip_val;
  int output_changes = 0;  // cycles in which the reference outputs change: the stimulus reached them
  int phase = 0;
  logic fc_strobe = 1'b0;
  logic [7:0] fc_code = FC_IDLE;
  logic i2c_scl = 1'b1;
  logic i2c_sda = 1'b1;
  logic [6:0] i2c_addr = 7'h52;
  string ref_file;
  int ref_fd = 0;
  bit ref_write = 0;
  bit no_flips;

  // NUM_DUTS, TOP_LEVEL, HAS_MISMATCH, IN_BITS, OUT_BITS, NUM_COPY_FLOPS, NUM_UPSET_FLOPS, stim, g_dut[0]
  // (reference) and g_dut[1] (flipped) with their outs and mismatch words, check_copies_known,
  // show_upset, flip_copy, release_copy.
  `include "tb_netlist_dut.svh"
  wire [OUT_BITS-1:0] twin_outs = g_dut[NUM_DUTS-1].outs;
  wire [MISMATCH_BITS-1:0] twin_mismatch = g_dut[NUM_DUTS-1].mismatch;
  logic [OUT_BITS-1:0] outs_last;
  logic [OUT_BITS-1:0] ref_outs;

  always #0.5 clk = ~clk;  // 1 ns period: zero-delay models, only the order of events matters

  always @(negedge clk) begin
    for (int i = 0; i < IN_BITS; i++) begin
      if ($urandom % 16 == 0) stim[i] = ~stim[i];
    end
    // the top locks on an IDLE strobe every crossing once out of reset
    fc_strobe = rst_n && phase == 0;
    phase = (phase + 1) % CYCLES_PER_XING;
  end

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
    @(negedge clk);
    rst_n = 1'b1;
    rst_tmr_n = '1;
    @(posedge clk);
    #0.1 check_copies_known();
    if (test == "upset" && NUM_UPSET_FLOPS == 0) begin
      $display("ERROR no copy flop to flip: the block has no triplicated state");
      errors++;
    end
    if (test == "upset") begin
      repeat (FLIP_GAP) @(posedge clk);
      for (int i = 0; i < NUM_UPSET_FLOPS; i++) begin
        seen = mismatch_cycles;
        if (!no_flips) begin
          if (TOP_LEVEL) show_upset(i);
          #0.1 flip_copy(i);
          flips++;
        end
        @(posedge clk);
        if (!no_flips) #0.1 release_copy(i);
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
    $display("FIGURE %s seed %0d: %0d copy flops, %0d flips, %0d mismatch cycles, %0d cycles, outputs changed in %0d",
             test, seed, NUM_COPY_FLOPS, flips, mismatch_cycles, test == "upset" ? FLIP_GAP * (NUM_UPSET_FLOPS + 1) : cycles,
             output_changes);
    $display("RESULT %s", errors == 0 ? "PASS" : "FAIL");
    if (ref_fd != 0) $fclose(ref_fd);
    $finish;
  end

  // After reset: outputs known in every cycle, the twins' outputs equal, mismatch only when flipped.
  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(g_dut[0].outs) || $isunknown(twin_outs) || $isunknown(g_dut[0].mismatch)) begin
        if (errors < 10) $display("ERROR %t unknown output %b", $time, g_dut[0].outs);
        errors++;
      end
      if (g_dut[0].outs !== twin_outs) begin
        if (errors < 10) $display("ERROR %t outputs differ after flip %0d", $time, flips);
        errors++;
      end
      if ((NUM_DUTS == 2 || no_flips) && g_dut[0].mismatch !== '0) begin  // g_dut[0] unflipped
        if (errors < 10) $display("ERROR %t mismatch without a flip", $time);
        errors++;
      end
      if (twin_mismatch !== '0) mismatch_cycles++;
      if (ref_fd != 0 && ref_write) $fdisplay(ref_fd, "%h", g_dut[0].outs);
      if (ref_fd != 0 && !ref_write) begin
        if ($fscanf(ref_fd, "%h\n", ref_outs) != 1 || ref_outs !== g_dut[0].outs) begin
          if (errors < 10) $display("ERROR %t outputs differ from the run without flips after flip %0d", $time, flips);
          errors++;
        end
      end
      if (g_dut[0].outs !== outs_last) output_changes++;
      outs_last = g_dut[0].outs;
    end
  end
endmodule
