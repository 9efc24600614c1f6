`timescale 1ns / 1ps
// I2C controller BFM at the Fast-mode Plus limits (zero data hold, minimum setup, tLOW and tHIGH
// at their minima, optional 50 ns spikes on both lines, a ringing SCL fall, an SDA spike after a
// START, SDA edges close together with SCL high), shared by the unit and top-level benches; it can
// also play another target on the bus.
/* verilator lint_off ZERODLY */  // run-time delays; a spike offset may be 0, so #0 scheduling is wanted
// Tasks not inlined: inlined, every transfer in a bench test carried its own copy of every bit
// slot (tens of MB of C++). They use the module's variables, hence IMPURE.
/* verilator lint_off IMPURE */
module tb_i2c_ctrl (
    input  logic clk_i,     // core clock: only for the SCL hold before the last bit of a word
    input  logic rst_ni,    // the target's reset: a START waits tBUF after its release
    input  logic sda_oe_i,  // target pulls SDA
    input  logic hold_i,    // keep SCL low at the hold point
    output logic scl_o,     // SCL line
    output logic sda_o,     // SDA line: wired AND of controller and target, spikes on top
    output logic at_hold_o  // waiting at the hold point
);
  // ---------------------------------------------------------------- Fast-mode Plus limits, ns
  localparam realtime T_LOW = 500.0;
  localparam realtime T_HIGH = 260.0;
  localparam realtime T_SU_DAT = 50.0;
  localparam realtime T_SU_STA = 260.0;
  localparam realtime T_HD_STA = 260.0;
  localparam realtime T_SU_STO = 260.0;
  localparam realtime T_BUF = 500.0;
  localparam realtime T_VD_MAX = 450.0;  // tVD;DAT and tVD;ACK
  localparam realtime T_SPIKE = 50.0;
  localparam realtime T_CLK = 2.5;
  localparam realtime T_EDGE_OFS = 0.5;  // a held SCL rises this long after a core clock edge
  // spike windows inside a bit: low phase (after the zero-hold change, before the setup change)
  // and high phase, each at least 100 ns from an edge
  localparam realtime LOW_SPIKE_SCL = 150.0;
  localparam realtime LOW_SPIKE_SDA = 250.0;
  localparam realtime HIGH_SPIKE = 100.0;
  // ring of an SCL fall: back high for RING_WIDTH_MIN..MAX, starting RING_DELAY_MIN..MAX after it
  localparam realtime RING_DELAY_MIN = 5.0;
  localparam realtime RING_DELAY_MAX = 15.0;
  localparam realtime RING_WIDTH_MIN = 8.0;
  localparam realtime RING_WIDTH_MAX = 40.0;
  // SDA spike (high) after a START's or repeated START's SDA fall, starting this long after it
  localparam realtime START_SPIKE_MIN = 40.0;
  localparam realtime START_SPIKE_MAX = 57.0;

  // timing categories of the target's SDA changes (argument cat of bit_slot)
  localparam int CAT_ACK = 0;  // ACK of an address, pointer or data byte 0..2
  localparam int CAT_ACK_WORD = 1;  // ACK of byte 3: after the register-bus write
  localparam int CAT_RD_FIRST = 2;  // bit 7 of byte 0 of a read word: after the register-bus read
  localparam int CAT_RD = 3;  // other read bits
  localparam int CAT_RELEASE = 4;  // release of SDA after a target slot
  localparam int CAT_COUNT = 5;

  // ---------------------------------------------------------------- settings (set by the bench)
  logic [6:0] addr = 7'h52;  // target address of the transfers
  int unsigned spike_pct = 0;  // chance of a spike in each spike window
  bit jitter_on = 1;  // up to one core clock on top of each limit
  bit hold_en = 0;  // hold point on the last bit of every written word
  bit checks_on = 0;  // protocol checks on the target's SDA (off during reset)
  bit wdog_window = 0;  // the target may release SDA while SCL is high (watchdog)
  // A ringing fall (every fall with ring_on, or the fall numbered ring_fall) rings once, and the
  // controller's SDA takes the slot's value on the fall itself (zero hold on the ring).
  bit ring_on = 0;
  int ring_fall = -1;
  // The slot opened by fall pause_fall keeps SCL high (low with pause_low) for pause_cycles core
  // cycles, in_pause set meanwhile: the bench places a reset there.
  int pause_fall = -1;
  bit pause_low = 0;
  int pause_cycles = 0;
  // pause_ofs: the edge after a pause comes this long after the core clock edge that ends it, not
  // on it. pause_sda >= 0: the controller's SDA in a paused SCL-low phase until its setup change
  // (else the drawn zero-hold value), so the bench knows whether that change moves SDA.
  realtime pause_ofs = 0.0;
  int pause_sda = -1;
  // start_delay: a START's SDA falls this long after start_cond is called (its phase against the
  // core clock); with start_after_reset it does not wait tBUF after the reset's release.
  realtime start_delay = 0.0;
  bit start_after_reset = 0;
  // Every START and repeated START (cut_byte's too) with start_spike_on: tHD;STA exactly T_HD_STA,
  // a T_SPIKE spike on SDA from start_spike_ofs after the SDA fall (drawn from START_SPIKE_MIN..MAX
  // when negative). Off, no numbers are drawn for it.
  bit start_spike_on = 0;
  realtime start_spike_ofs = -1.0;

  // ---------------------------------------------------------------- results
  int errors = 0;
  int n_spikes = 0;
  int n_scl_edges = 0;  // SCL transitions of the controller, spikes excluded
  int n_bytes = 0;
  int n_hold_cycles = 0;  // core cycles SCL was held at the hold point
  int cur_word_ptr = 0;  // pointer of the word being written
  bit busy = 0;  // inside a transfer (START to STOP)
  int n_conds = 0;  // STOP and repeated START conditions driven (SDA edge with SCL high)
  int n_falls = 0;  // SCL falls of the controller
  int n_rings = 0;
  int n_start_spikes = 0;  // not in n_spikes
  realtime start_spike_min = 0;  // offsets used, ns
  realtime start_spike_max = 0;
  int n_close_edges = 0;  // SDA edges of sda_edges after the first, each gap after the one before
  realtime close_gap_min = 0;  // their gaps, ns
  realtime close_gap_max = 0;
  int ring_sda_edge = 0;  // SDA at the last ringing fall of a bit slot: 1 rose, -1 fell, 0 kept
  bit in_pause = 0;
  realtime tvd_max[CAT_COUNT];
  realtime tvd_min[CAT_COUNT];
  int tvd_n[CAT_COUNT];

  logic scl_ctl = 1'b1;  // controller's open-drain outputs, 1 released
  logic sda_ctl = 1'b1;
  logic scl_spike = 1'b0;
  logic scl_ring = 1'b0;  // the ring is on the line only: scl_ctl stays low, so the checks hold
  logic sda_spike = 1'b0;
  bit drive_allowed = 0;  // the target may pull SDA in the present slot
  realtime free_at = 0;  // no START before (Slow control: one just after reset is not seen)
  realtime oe_changed_at = 0;

  assign scl_o = (scl_ctl | scl_ring) ^ scl_spike;
  assign sda_o = (sda_ctl && !sda_oe_i) ^ sda_spike;

  initial begin
    at_hold_o = 1'b0;
    for (int c = 0; c < CAT_COUNT; c++) tvd_n[c] = 0;
  end

  // ---------------------------------------------------------------- random numbers (xorshift64*)
  longint unsigned rng_q = 64'h9E3779B97F4A7C15;

  function automatic void set_seed(input int unsigned seed);
    rng_q = 64'h9E3779B97F4A7C15 * (longint'(seed) + 1);
  endfunction

  function automatic int unsigned rnd(input int unsigned range);
    rng_q ^= rng_q >> 12;
    rng_q ^= rng_q << 25;
    rng_q ^= rng_q >> 27;
    return int'(((rng_q * 64'h2545F4914F6CDD1D) >> 32) % longint'(range));
  endfunction

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR i2c controller t=%0t: %s", $time, msg);
  endfunction

  // ---------------------------------------------------------------- SDA monitor
  always @(sda_oe_i) begin
    oe_changed_at = $realtime;
    if (checks_on && sda_oe_i && !drive_allowed) fail("target pulls SDA outside its slots");
    if (checks_on && scl_ctl && !wdog_window) fail("target changes SDA while SCL is high");
  end

  always @(scl_ctl) if (checks_on) n_scl_edges++;

  always @(posedge rst_ni) free_at = $realtime + T_BUF;

  function automatic string timing_report();
    return $sformatf(
        "ACK %0.1f/%0.1f n=%0d, ACK byte 3 %0.1f/%0.1f n=%0d, read bit 7 of byte 0 %0.1f/%0.1f n=%0d, read bit %0.1f/%0.1f n=%0d, release %0.1f/%0.1f n=%0d",
        tvd_min[CAT_ACK], tvd_max[CAT_ACK], tvd_n[CAT_ACK], tvd_min[CAT_ACK_WORD],
        tvd_max[CAT_ACK_WORD], tvd_n[CAT_ACK_WORD], tvd_min[CAT_RD_FIRST], tvd_max[CAT_RD_FIRST],
        tvd_n[CAT_RD_FIRST], tvd_min[CAT_RD], tvd_max[CAT_RD], tvd_n[CAT_RD], tvd_min[CAT_RELEASE],
        tvd_max[CAT_RELEASE], tvd_n[CAT_RELEASE]);
  endfunction

  function automatic void note_tvd(input int cat, input realtime t);
    if (tvd_n[cat] == 0 || t > tvd_max[cat]) tvd_max[cat] = t;
    if (tvd_n[cat] == 0 || t < tvd_min[cat]) tvd_min[cat] = t;
    tvd_n[cat]++;
  endfunction

  // ---------------------------------------------------------------- line primitives
  task automatic spike(input bit on_sda);
    /*verilator no_inline_task*/
    realtime phase_ofs;
    phase_ofs = real'(rnd(2500)) / 1000.0;  // start phase against the core clock
    #(phase_ofs);
    if (on_sda) sda_spike = 1'b1;
    else scl_spike = 1'b1;
    #(T_SPIKE);
    sda_spike = 1'b0;
    scl_spike = 1'b0;
    n_spikes++;
    #(T_CLK - phase_ofs);
  endtask

  // A time in lo..hi, in 1 ps steps.
  function automatic realtime rnd_ns(input realtime lo, input realtime hi);
    return lo + real'(rnd(int'((hi - lo) * 1000.0) + 1)) / 1000.0;
  endfunction

  // Up to one core clock on top of a limit, so the edges walk over the sampling phase.
  function automatic realtime jitter();
    return jitter_on ? real'(rnd(2500)) / 1000.0 : 0.0;
  endfunction

  // tHD;STA after a START's or repeated START's SDA fall (sda_ctl just set low, SCL high).
  task automatic start_hold();
    /*verilator no_inline_task*/
    realtime ofs;
    if (!start_spike_on) begin
      #(T_HD_STA + jitter());
      return;
    end
    ofs = (start_spike_ofs >= 0.0) ? start_spike_ofs : rnd_ns(START_SPIKE_MIN, START_SPIKE_MAX);
    if (n_start_spikes == 0 || ofs < start_spike_min) start_spike_min = ofs;
    if (n_start_spikes == 0 || ofs > start_spike_max) start_spike_max = ofs;
    #(ofs);
    sda_spike = 1'b1;
    #(T_SPIKE);
    sda_spike = 1'b0;
    n_start_spikes++;
    #(T_HD_STA - ofs - T_SPIKE);
  endtask

  // After the last SDA edge of a condition, SCL high: tHD;STA if it left SDA low (START or repeated
  // START: the caller sends the address byte), else the bus-free time.
  task automatic cond_done();
    /*verilator no_inline_task*/
    if (!sda_ctl) begin
      busy = 1;
      start_hold();
    end else begin
      busy = 0;
      #(T_BUF + jitter());
    end
  endtask

  function automatic bit spike_now();
    return rnd(100) < spike_pct;
  endfunction

  // Numbers the SCL fall being made; 1 if it rings.
  function automatic bit fall_rings();
    bit rings;
    rings = ring_on || n_falls == ring_fall;
    n_falls++;
    return rings;
  endfunction

  // The ring after an SCL fall just made; spent: its time from the fall, part of the low phase.
  task automatic ring(output realtime spent);
    /*verilator no_inline_task*/
    realtime delay;
    realtime width;
    delay = rnd_ns(RING_DELAY_MIN, RING_DELAY_MAX);
    width = rnd_ns(RING_WIDTH_MIN, RING_WIDTH_MAX);
    #(delay);
    scl_ring = 1'b1;
    #(width);
    scl_ring = 1'b0;
    n_rings++;
    spent = delay + width;
  endtask

  // SCL held in the present phase for pause_cycles core cycles.
  task automatic pause();
    /*verilator no_inline_task*/
    in_pause = 1;
    if (pause_low && pause_sda >= 0) sda_ctl = 1'(pause_sda);
    repeat (pause_cycles) @(posedge clk_i);
    in_pause = 0;
    if (pause_ofs > 0.0) #(pause_ofs);
  endtask

  // Stretch of the controller's own low time: SCL rises T_EDGE_OFS after the first core clock
  // edge with hold_i low (the bench decides on its negedge, from at_hold_o).
  task automatic hold_point();
    /*verilator no_inline_task*/
    at_hold_o = 1'b1;
    @(posedge clk_i);
    @(posedge clk_i);
    while (hold_i) begin
      n_hold_cycles++;
      @(posedge clk_i);
    end
    #(T_EDGE_OFS);
    at_hold_o = 1'b0;
  endtask

  // One SCL clock, entered and left with SCL high. The controller changes SDA at the fall (zero
  // hold, to a random value, or to the bit on a ringing fall) and sets the bit tSU;DAT before the
  // rise. seen: SDA at the rise. hold_low: return with SCL low (watchdog); at_hold: the hold point
  // before the rise.
  task automatic bit_slot(input bit value, input bit ctl_drives, input int cat, output bit seen,
                          input bit hold_low = 0, input bit at_hold = 0);
    /*verilator no_inline_task*/
    realtime t_fall;
    realtime ring_ns;
    bit oe_at_fall;
    bit sda_before;
    bit rings;
    bit paused;
    oe_at_fall = sda_oe_i;
    sda_before = sda_ctl && !sda_oe_i;
    paused = n_falls == pause_fall;
    rings = fall_rings();
    scl_ctl = 1'b0;
    t_fall = $realtime;
    drive_allowed = !ctl_drives;
    sda_ctl = !ctl_drives ? 1'b1 : rings ? value : 1'(rnd(2));
    ring_ns = 0.0;
    if (rings) begin
      // the target still pulls until it sees the fall
      ring_sda_edge = (sda_ctl && !sda_oe_i) == sda_before ? 0 : sda_before ? -1 : 1;
      ring(ring_ns);
    end
    if (hold_low) return;
    if (paused && pause_low) pause();
    #(LOW_SPIKE_SCL - ring_ns);
    if (spike_now()) spike(1'b0);
    else #(T_SPIKE + T_CLK);
    #(LOW_SPIKE_SDA - LOW_SPIKE_SCL - T_SPIKE - T_CLK);
    if (spike_now()) spike(1'b1);
    else #(T_SPIKE + T_CLK);
    #(T_LOW - T_SU_DAT - LOW_SPIKE_SDA - T_SPIKE - T_CLK + jitter());
    sda_ctl = ctl_drives ? value : 1'b1;
    #(T_SU_DAT);
    if (at_hold && hold_en) hold_point();
    scl_ctl = 1'b1;
    seen = sda_o;
    if (checks_on) begin
      if (ctl_drives) begin
        if (sda_oe_i) fail("target pulls SDA in a controller bit");
        if (oe_at_fall && oe_changed_at > t_fall) note_tvd(CAT_RELEASE, oe_changed_at - t_fall);
      end else if (oe_changed_at > t_fall) begin
        note_tvd(cat, oe_changed_at - t_fall);
        if (oe_changed_at - t_fall > T_VD_MAX)
          fail($sformatf("target data valid %0.1f ns after the SCL fall", oe_changed_at - t_fall));
      end
    end
    if (paused && !pause_low) begin
      pause();
    end else begin
      #(HIGH_SPIKE);
      if (spike_now()) spike(rnd(2) == 1);
      else #(T_SPIKE + T_CLK);
      #(T_HIGH - HIGH_SPIKE - T_SPIKE - T_CLK + jitter());
    end
    if (checks_on && sda_o != seen) fail("SDA changed while SCL was high");
  endtask

  task automatic start_cond();
    /*verilator no_inline_task*/
    if (!start_after_reset && $realtime < free_at) #(free_at - $realtime);
    if (start_delay > 0.0) #(start_delay);
    busy = 1;
    sda_ctl = 1'b0;
    start_hold();
  endtask

  // From SCL high after an ACK slot.
  task automatic rstart_cond();
    /*verilator no_inline_task*/
    realtime ring_ns;
    bit rings;
    rings = fall_rings();
    scl_ctl = 1'b0;
    drive_allowed = 0;
    sda_ctl = 1'b1;
    ring_ns = 0.0;
    if (rings) ring(ring_ns);
    #(T_LOW - ring_ns + jitter());
    scl_ctl = 1'b1;
    #(T_SU_STA + jitter());
    sda_ctl = 1'b0;
    n_conds++;
    start_hold();
  endtask

  // STOP, then the bus-free time, with a spike on each line while idle.
  task automatic stop_cond();
    /*verilator no_inline_task*/
    realtime ring_ns;
    bit rings;
    rings = fall_rings();
    scl_ctl = 1'b0;
    drive_allowed = 0;
    sda_ctl = 1'b0;
    ring_ns = 0.0;
    if (rings) ring(ring_ns);
    #(T_LOW - ring_ns + jitter());
    scl_ctl = 1'b1;
    #(T_SU_STO + jitter());
    sda_ctl = 1'b1;
    n_conds++;
    busy = 0;
    #(T_BUF / 4);
    if (spike_now()) spike(1'b1);
    else #(T_SPIKE + T_CLK);
    if (spike_now()) spike(1'b0);
    else #(T_SPIKE + T_CLK);
    #(T_BUF * 3 / 4 - 2 * (T_SPIKE + T_CLK));
  endtask

  // Byte to the target; ack: the target pulled SDA in the ACK slot. word_end: byte 3 of a
  // written word (its ACK follows the register-bus write; hold point before its last bit).
  task automatic send_byte(input logic [7:0] b, output bit ack, input bit word_end = 0);
    /*verilator no_inline_task*/
    bit seen;
    for (int i = 7; i >= 0; i--) bit_slot(b[i], 1'b1, CAT_ACK, seen, 0, word_end && i == 0);
    bit_slot(1'b1, 1'b0, word_end ? CAT_ACK_WORD : CAT_ACK, seen);
    ack = !seen;
    n_bytes++;
  endtask

  // The n most significant bits of a byte, no ACK slot.
  task automatic send_bits(input logic [7:0] b, input int n);
    /*verilator no_inline_task*/
    bit seen;
    for (int i = 7; i > 7 - n; i--) bit_slot(b[i], 1'b1, CAT_ACK, seen);
  endtask

  // A byte cut by STOP (rstart 0) or repeated START after its n most significant bits: the
  // condition is an SDA edge in the SCL-high time of bit 8 - n (sent as 0 for STOP, 1 for
  // START), with no clock of its own; n = 8 cuts in bit 0, before the ACK slot. n = 0: the
  // condition right after an ACK slot, with its own clock (the target pulls SDA in the slot).
  task automatic cut_byte(input logic [7:0] b, input int n, input bit rstart);
    /*verilator no_inline_task*/
    bit seen;
    if (n == 0) begin
      if (rstart) rstart_cond();
      else stop_cond();
      return;
    end
    for (int i = 7; i > 8 - n; i--) bit_slot(b[i], 1'b1, CAT_ACK, seen);
    bit_slot(rstart, 1'b1, CAT_ACK, seen);  // SCL high since tHIGH >= tSU;STA, tSU;STO
    sda_ctl = !rstart;
    n_conds++;
    cond_done();
  endtask

  // n_edges SDA edges in the present SCL-high time, gap apart, from the controller's SDA level
  // (low: the first rises, a STOP). Within the 48-cycle window a second edge makes the first take
  // effect at once (Interface specification, Slow control). Then tHD;STA if the last edge left SDA
  // low (a START: the caller sends the address byte), else the bus-free time.
  task automatic sda_edges(input int n_edges, input realtime gap);
    /*verilator no_inline_task*/
    for (int i = 0; i < n_edges; i++) begin
      if (i > 0) begin
        #(gap);
        if (n_close_edges == 0 || gap < close_gap_min) close_gap_min = gap;
        if (n_close_edges == 0 || gap > close_gap_max) close_gap_max = gap;
        n_close_edges++;
      end
      sda_ctl = !sda_ctl;
      n_conds++;
    end
    cond_done();
  endtask

  // sda_edges after an SCL-high slot, with a clock of their own: SCL low with SDA low (first_stop)
  // or released, then SCL high for setup before the first edge (tSU;STO or tSU;STA, or less: an SDA
  // rise soon after SCL's is a STOP all the same).
  task automatic cond_edges(input bit first_stop, input int n_edges, input realtime gap,
                            input realtime setup);
    /*verilator no_inline_task*/
    realtime ring_ns;
    bit rings;
    rings = fall_rings();
    scl_ctl = 1'b0;
    drive_allowed = 0;
    sda_ctl = !first_stop;
    ring_ns = 0.0;
    if (rings) ring(ring_ns);
    #(T_LOW - ring_ns + jitter());
    scl_ctl = 1'b1;
    #(setup);
    sda_edges(n_edges, gap);
  endtask

  // A byte cut after its n most significant bits (1..8) by sda_edges in the SCL-high time of bit
  // 8 - n, sent as 0 when first_stop, else 1 (as cut_byte).
  task automatic cut_byte_edges(input logic [7:0] b, input int n, input bit first_stop,
                                input int n_edges, input realtime gap);
    /*verilator no_inline_task*/
    bit seen;
    for (int i = 7; i > 8 - n; i--) bit_slot(b[i], 1'b1, CAT_ACK, seen);
    bit_slot(!first_stop, 1'b1, CAT_ACK, seen);
    sda_edges(n_edges, gap);
  endtask

  // Byte from the target, then the controller's ACK (1) or NACK (0).
  task automatic recv_byte(output logic [7:0] b, input bit ack, input bit first_of_word);
    /*verilator no_inline_task*/
    bit seen;
    for (int i = 7; i >= 0; i--) begin
      bit_slot(1'b1, 1'b0, (i == 7 && first_of_word) ? CAT_RD_FIRST : CAT_RD, seen);
      b[i] = seen;
    end
    bit_slot(!ack, 1'b1, CAT_ACK, seen);
    n_bytes++;
  endtask

  // SCL falls into the next slot and stays low (watchdog); target_slot: the target's slot.
  task automatic hold_low_in_slot(input bit target_slot);
    /*verilator no_inline_task*/
    bit seen;
    bit_slot(1'b1, !target_slot, CAT_ACK, seen, 1);
  endtask

  // Back from hold_low_in_slot: SCL high again for tHIGH.
  task automatic scl_release();
    /*verilator no_inline_task*/
    scl_ctl = 1'b1;
    #(T_HIGH);
  endtask

  // ---------------------------------------------------------------- transfers
  // [addr W][ptr hi][ptr lo]; every byte must be ACKed.
  task automatic address_ptr(input int ptr);
    /*verilator no_inline_task*/
    bit ack;
    start_cond();
    send_byte({addr, 1'b0}, ack);
    if (!ack) fail($sformatf("own address %02h (write) not ACKed", addr));
    send_byte(8'(ptr >> 8), ack);
    if (!ack) fail("pointer high byte not ACKed");
    send_byte(8'(ptr), ack);
    if (!ack) fail("pointer low byte not ACKed");
  endtask

  // [addr W][ptr hi][ptr lo][data bytes], then STOP, or a repeated START when rstart (the caller
  // continues with read_txn(n, 1)). acks: ACK of each data byte. cut_bits >= 0: the last byte is
  // cut after that many bits (cut_byte), no ACK of it.
  task automatic write_txn(input int ptr, input logic [7:0] data[$], input bit rstart,
                           output bit acks[$], input int cut_bits = -1);
    /*verilator no_inline_task*/
    bit ack;
    int n_whole;
    acks = {};
    n_whole = (cut_bits >= 0) ? data.size() - 1 : data.size();
    address_ptr(ptr);
    for (int i = 0; i < n_whole; i++) begin
      cur_word_ptr = (ptr + 4 * (i / 4)) & 32'hFFFF;
      send_byte(data[i], ack, i % 4 == 3);
      acks.push_back(ack);
    end
    if (cut_bits >= 0) cut_byte(data[n_whole], cut_bits, rstart);
    else if (rstart) rstart_cond();
    else stop_cond();
  endtask

  // [addr R] and n bytes, the last one NACKed, then STOP. after_rstart: the START was the
  // caller's repeated START.
  task automatic read_txn(input int n, input bit after_rstart, output logic [7:0] data[$]);
    /*verilator no_inline_task*/
    bit ack;
    logic [7:0] b;
    data = {};
    if (!after_rstart) start_cond();
    send_byte({addr, 1'b1}, ack);
    if (!ack) fail($sformatf("own address %02h (read) not ACKed", addr));
    for (int i = 0; i < n; i++) begin
      recv_byte(b, i != n - 1, i % 4 == 0);
      data.push_back(b);
    end
    stop_cond();
  endtask

  // [addr W][ptr hi][ptr lo] and a repeated START: the caller reads next.
  task automatic point_rstart(input int ptr);
    /*verilator no_inline_task*/
    address_ptr(ptr);
    rstart_cond();
  endtask

  // [addr W][ptr hi] STOP: the pointer is loaded only with its low byte, so it stays.
  task automatic ptr_hi_only_txn();
    /*verilator no_inline_task*/
    bit ack;
    start_cond();
    send_byte({addr, 1'b0}, ack);
    if (!ack) fail($sformatf("own address %02h (write) not ACKed", addr));
    send_byte(8'(rnd(256)), ack);
    if (!ack) fail("pointer high byte not ACKed");
    stop_cond();
  endtask

  // A transfer to another address: no ACK expected; n random bytes follow.
  task automatic other_txn(input logic [6:0] other, input bit rd, input int n);
    /*verilator no_inline_task*/
    bit ack;
    bit seen;
    start_cond();
    send_byte({other, rd}, ack);
    if (ack) fail($sformatf("address %02h ACKed (own %02h)", other, addr));
    drive_allowed = 0;
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < 9; j++) bit_slot(1'(rnd(2)), 1'b1, CAT_ACK, seen);
    end
    stop_cond();
  endtask

  // One SCL clock of the controller's with SDA at first, then an SDA edge tSU;STO (plus up to a
  // cycle) after the SCL rise, half a cycle after a core clock edge; returns k_cycles core cycles
  // later with SCL high, so the caller's next clock makes the SCL fall exactly k_cycles after the
  // edge at the pins (a START or STOP candidate near the end of its 48-cycle window).
  task automatic edge_before_fall(input bit first, input int k_cycles);
    /*verilator no_inline_task*/
    realtime ring_ns;
    bit rings;
    rings = fall_rings();
    scl_ctl = 1'b0;
    drive_allowed = 0;
    sda_ctl = first;
    ring_ns = 0.0;
    if (rings) ring(ring_ns);
    #(T_LOW - ring_ns + jitter());
    scl_ctl = 1'b1;
    #(T_SU_STO);
    @(negedge clk_i);
    sda_ctl = !first;
    repeat (k_cycles) @(negedge clk_i);
  endtask

  // A read from another device, the bench playing that device: START, its address with R, its ACK
  // (SDA low in the ninth clock), its data bytes, each ACKed by the controller but the last
  // (NACK), STOP. Every slot is the controller's side, so the checks flag any pull by the target.
  // Falls from the first: 0..7 address bits, 8 the device's ACK, 9 + 9 k .. 16 + 9 k the bits of
  // byte k (most significant first), 17 + 9 k its ACK, 9 + 9 n the STOP's.
  task automatic other_read_txn(input logic [6:0] other, input logic [7:0] data[$]);
    /*verilator no_inline_task*/
    bit seen;
    logic [7:0] a;
    a = {other, 1'b1};
    start_cond();
    for (int i = 7; i >= 0; i--) bit_slot(a[i], 1'b1, CAT_ACK, seen);
    bit_slot(1'b0, 1'b1, CAT_ACK, seen);
    foreach (data[k]) begin
      for (int i = 7; i >= 0; i--) bit_slot(data[k][i], 1'b1, CAT_ACK, seen);
      bit_slot(k == data.size() - 1, 1'b1, CAT_ACK, seen);
    end
    stop_cond();
  endtask
endmodule
/* verilator lint_on IMPURE */
/* verilator lint_on ZERODLY */
