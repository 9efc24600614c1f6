// I2C target checker, bound to trl_i2c_target: decodes the transfer from the pins by the Slow
// control rules and checks register-bus requests, ACK/NACK, read data, partial-word and time-out
// reports against it. Written from the specification (Slow control, Register bus, Refusals).
module trl_i2c_checker
  import trl_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     i2c_scl_i,
    input logic                     i2c_sda_i,
    input logic                     i2c_sda_oe_o,
    input logic [              6:0] i2c_addr_i,
    // register bus, master side
    input logic                     req_valid_i,
    input logic                     req_write_i,
    input logic [REG_ADDR_BITS-1:0] req_addr_i,
    input logic [    DATA_BITS-1:0] req_wdata_i,
    input logic                     rsp_valid_i,
    input logic                     rsp_ok_i,
    input logic [              7:0] rsp_err_i,
    input logic [    DATA_BITS-1:0] rsp_rdata_i,
    // error report
    input logic                     err_valid_i,
    input logic [              7:0] err_code_i,
    input logic [REG_ADDR_BITS-1:0] err_addr_i,
    input logic                     wdog_trip_i,
    input logic                     mismatch_i
);
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned FILTER_SAMPLES = 24;  // 60 ns at 400 MHz
  localparam int unsigned SDA_LAG = 4;  // SDA seen this many cycles behind SCL
  // The DUT's outputs are compared this many cycles late, so a reaction to an edge never shows
  // before the model's own view of the edge (the two filters may differ by a cycle).
  localparam int unsigned DUT_LAG = 2;
  // A line is unsure until it has held FILTER_SAMPLES + UNSURE_HOLD samples (below).
  localparam int unsigned UNSURE_HOLD = DUT_LAG + 2;
  localparam int unsigned UNSURE_BITS = 6;
  localparam int unsigned WDOG_CYCLES = 1 << 20;
  localparam int unsigned WDOG_SLACK = 8;  // trip window around 2^20, either side
  // cycles from a STOP or repeated START taking effect (COND_HOLD after its SDA edge) to its report
  localparam int unsigned ERR_WAIT = 64;
  localparam int unsigned COND_HOLD = 48;  // SCL high cycles after an SDA edge for START or STOP
  localparam int unsigned HOLD_BITS = $clog2(COND_HOLD);
  localparam int unsigned TRIP_RELEASE = 2;  // cycles from the time-out report to SDA released
  localparam int unsigned IDLE_BITS = 22;
  localparam int unsigned RUN_BITS = 5;
  localparam int unsigned ACK_BIT = 8;  // bit count of the ninth clock
  localparam int unsigned WORD_BYTES = 4;

  localparam int unsigned CAL_CELLS = NUM_CELLS;
  localparam int unsigned WIN_WORDS = CTX_IMAGE_WORDS;
  localparam logic [REG_ADDR_BITS-1:0] MOD_STRIDE = 16'h0004;
  localparam logic [REG_ADDR_BITS-1:0] CAL_STRIDE = 16'h0100;
  localparam logic [REG_ADDR_BITS-1:0] WIN_STRIDE = 16'h0400;
  localparam logic [REG_ADDR_BITS-1:0] REG_LAST_SINGLE = REG_MOD_STATE;

  typedef enum logic [2:0] {
    ST_IDLE,     // no transfer
    ST_ADDR,     // address byte after a START
    ST_OTHER,    // transfer to another address (or the general call)
    ST_WR,       // our write
    ST_RD,       // our read, target sending
    ST_RD_END,   // our read after the controller's NACK
    ST_TIMEOUT,  // watchdog tripped: idle until the next START
    ST_LOST      // the DUT may have taken a condition this decoder did not (or the reverse) in a
                 // transfer that may be ours: SDA drive, requests and reports unchecked until the
                 // next START or STOP both take
  } state_e;

  // states in which the DUT may drive SDA or make requests
  function automatic logic own_state(input state_e s);
    return s inside {ST_ADDR, ST_WR, ST_RD, ST_RD_END, ST_LOST};
  endfunction

  typedef enum logic [1:0] {
    WS_PTR_HI,
    WS_PTR_LO,
    WS_DATA
  } wstage_e;

  // What the ninth clock of the present byte is.
  typedef enum logic [2:0] {
    AK_NONE,   // nobody of ours: no drive
    AK_FIXED,  // target ACK: own address, pointer bytes, data bytes 0..2
    AK_WORD,   // target ACK/NACK of byte 3: the write's answer
    AK_CTL     // controller ACK/NACK of a read byte
  } ack_e;

  typedef enum logic [1:0] {
    WIN_NONE,
    WIN_WRITE,
    WIN_READ
  } win_e;

  // Inside trl_top (Test access u_i2c) the testbench's register-bus backdoor shares the request
  // side and the register file answers by the register map; the unit bench has its own responder.
  function automatic bit path_has(input string path, input string part);
    for (int i = 0; i + part.len() <= path.len(); i++) begin
      if (path.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  bit in_top;
  initial begin
    in_top = path_has($sformatf("%m"), ".u_i2c.");
    $display("trl_i2c_checker %m: register-map codes %s", in_top ? "checked" : "not checked");
  end

  // ---------------------------------------------------------------- register map (Registers)
  function automatic logic in_range(input logic [REG_ADDR_BITS-1:0] a,
                                    input logic [REG_ADDR_BITS-1:0] base, input int unsigned n,
                                    input logic [REG_ADDR_BITS-1:0] stride);
    return a >= base && 32'(a - base) < n * 32'(stride);
  endfunction

  function automatic logic addr_defined(input logic [REG_ADDR_BITS-1:0] a);
    if (a[1:0] != 2'b00) return 1'b0;
    if (a <= REG_LAST_SINGLE) return 1'b1;
    if (in_range(a, REG_TEST_PATTERN, TEST_PATTERN_REGS, MOD_STRIDE)) return 1'b1;
    if (a == REG_CTX_CMD || a == REG_CTX_STATUS || a == REG_STAGE_CRC) return 1'b1;
    if (in_range(a, REG_ALIGN_DELAY, NUM_MODULES, MOD_STRIDE)) return 1'b1;
    if (in_range(a, REG_SHIFT_IN, NUM_MODULES, MOD_STRIDE)) return 1'b1;
    if (in_range(a, REG_FRAME_ERR_CNT, NUM_MODULES, MOD_STRIDE)) return 1'b1;
    if (in_range(a, REG_CORR_CNT, NUM_BANKS, MOD_STRIDE)) return 1'b1;
    if (in_range(a, REG_UNCORR_CNT, NUM_BANKS, MOD_STRIDE)) return 1'b1;
    if (a >= REG_FC_CODE_ERR_CNT && a <= REG_WDOG_LAST) return 1'b1;
    if (in_range(a, REG_CAL, NUM_MODULES, CAL_STRIDE) && 32'(a[7:0]) < 4 * CAL_CELLS) return 1'b1;
    if (in_range(a, REG_CTX_WIN, NUM_MODULES, WIN_STRIDE) && 32'(a[9:0]) < 4 * WIN_WORDS)
      return 1'b1;
    if (in_range(a, REG_STAGE_WIN, WIN_WORDS, MOD_STRIDE)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic addr_read_only(input logic [REG_ADDR_BITS-1:0] a);
    return a == REG_ID || a == REG_BUILD || a == REG_FC_STATUS || a == REG_MOD_STATE ||
        a == REG_CTX_STATUS || a == REG_WDOG_LAST;
  endfunction

  function automatic logic addr_ctx_win(input logic [REG_ADDR_BITS-1:0] a);
    return a >= REG_CTX_WIN && a < REG_STAGE_WIN;
  endfunction

  // Answer allowed by the address alone; the lowest code wins, so WRITE_BUSY (state) can stand
  // for every code above it. State-dependent choices are the model's job.
  function automatic logic map_answer_ok(input logic write, input logic [REG_ADDR_BITS-1:0] a,
                                         input logic ok, input logic [7:0] err,
                                         input logic [DATA_BITS-1:0] rdata);
    if (!write) begin
      if (!addr_defined(a)) return !ok && err == ERR_READ_RESERVED && rdata == '0;
      return ok;
    end
    if (!addr_defined(a)) return !ok && err == ERR_RESERVED_ADDR;
    if (addr_read_only(a)) return !ok && err == ERR_READ_ONLY;
    if (addr_ctx_win(a)) return !ok && err inside {ERR_WRITE_BUSY, ERR_BANK_ACTIVE};
    if (ok) return 1'b1;
    if (in_range(a, REG_ALIGN_DELAY, NUM_MODULES, MOD_STRIDE))
      return err inside {ERR_ALIGN_ACTIVE, ERR_WRITE_BUSY};
    if (a == REG_STAGE_CRC || a >= REG_STAGE_WIN)
      return err inside {ERR_WRITE_BUSY, ERR_STAGE_CLOSED};
    if (a == REG_CTX_CMD) return err inside {ERR_WRITE_BUSY, ERR_CMD_REFUSED};
    return err == ERR_WRITE_BUSY;
  endfunction

  // ---------------------------------------------------------------- pins: synchronizer, filter
  // A filter holds its level and the count of equal samples: of a new level once it has one, of
  // the same value before that (out of reset the first level is taken with no edge).
  typedef struct packed {
    logic                valid;
    logic                level;
    logic [RUN_BITS-1:0] run;
    logic [2:0]          age;    // samples since the first level, saturating
  } filt_t;

  function automatic filt_t filter_step(input filt_t f, input logic sample);
    filt_t n;
    n = f;
    if (!f.valid) begin
      if (f.run == '0 || sample != f.level) begin
        n.level = sample;
        n.run   = RUN_BITS'(1);
      end else if (f.run == RUN_BITS'(FILTER_SAMPLES - 1)) begin
        n.valid = 1'b1;
        n.run   = '0;
        n.age   = '0;
      end else begin
        n.run = f.run + 1'b1;
      end
    end else begin
      if (f.age != '1) n.age = f.age + 1'b1;
      if (sample == f.level) begin
        n.run = '0;
      end else if (f.run == RUN_BITS'(FILTER_SAMPLES - 1)) begin
        n.level = sample;
        n.run   = '0;
      end else begin
        n.run = f.run + 1'b1;
      end
    end
    return n;
  endfunction

  // A change within DUT_LAG samples of the first level either side: the DUT's filter, a cycle
  // off this one's, may take the other level first, with no edge, and the specification allows
  // either. Both filters then reach the new level within a cycle of each other.
  function automatic logic first_close(input filt_t f, input logic sample);
    if (sample == f.level) return 1'b0;
    if (!f.valid) return f.run >= RUN_BITS'(FILTER_SAMPLES - DUT_LAG);
    return f.age < 3'(DUT_LAG);
  endfunction

  // Cycles left of a line's unsure time, in which the DUT may see one edge more or less: from a
  // close change until the line has held `hold` samples, a filter's 24 and a margin, so that both
  // filters have the same level (a pulse this filter rejects may have restarted the DUT's count).
  function automatic logic [UNSURE_BITS-1:0] unsure_step(
      input logic [UNSURE_BITS-1:0] left, input logic close, input logic valid, input logic sample,
      input logic prev, input logic [UNSURE_BITS-1:0] hold);
    if (close || (left != '0 && (!valid || sample != prev))) return hold;
    if (left != '0) return left - 1'b1;
    return '0;
  endfunction

  logic  [SYNC_STAGES-1:0] scl_sync_q;
  logic  [SYNC_STAGES-1:0] sda_sync_q;
  logic  [SYNC_STAGES-1:0] sync_fill_q;  // synchronizer stages holding samples taken out of reset
  logic                    scl_prev_q;  // the filters' samples one cycle back
  logic                    sda_prev_q;
  filt_t                   scl_filt_q;
  filt_t                   sda_filt_q;
  logic  [UNSURE_BITS-1:0] scl_unsure_q;
  logic  [UNSURE_BITS-1:0] sda_unsure_q;  // SDA_LAG longer: the decoder sees SDA that much later
  logic  [            2:0] scl_age_q;  // cycles since the decoder's SCL changed, saturating
  logic  [            2:0] scl_age;
  logic                    scl_first_close;
  logic                    sda_first_close;
  logic  [    SDA_LAG-1:0] sda_dly_q;
  logic  [    SDA_LAG-1:0] sda_ok_dly_q;
  logic                    scl_q;  // the decoder's view, one cycle back
  logic                    sda_q;
  logic                    scl_ok_q;
  logic                    sda_ok_q;
  logic                    scl;  // the decoder's view
  logic                    sda;
  logic                    scl_ok;  // the filter has its first level
  logic                    sda_ok;

  always_ff @(posedge clk_i) begin
    scl_sync_q <= {scl_sync_q[SYNC_STAGES-2:0], i2c_scl_i};
    sda_sync_q <= {sda_sync_q[SYNC_STAGES-2:0], i2c_sda_i};
    scl_prev_q <= scl_sync_q[SYNC_STAGES-1];
    sda_prev_q <= sda_sync_q[SYNC_STAGES-1];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sync_fill_q  <= '0;
      scl_filt_q   <= '0;
      sda_filt_q   <= '0;
      scl_unsure_q <= '0;
      sda_unsure_q <= '0;
      scl_age_q    <= '0;
      sda_dly_q    <= '0;
      sda_ok_dly_q <= '0;
      scl_q        <= 1'b0;
      sda_q        <= 1'b0;
      scl_ok_q     <= 1'b0;
      sda_ok_q     <= 1'b0;
    end else begin
      sync_fill_q <= {sync_fill_q[SYNC_STAGES-2:0], 1'b1};
      if (sync_fill_q[SYNC_STAGES-1]) begin
        scl_filt_q <= filter_step(scl_filt_q, scl_sync_q[SYNC_STAGES-1]);
        sda_filt_q <= filter_step(sda_filt_q, sda_sync_q[SYNC_STAGES-1]);
        scl_unsure_q <= unsure_step(
            scl_unsure_q,
            scl_first_close,
            scl_filt_q.valid,
            scl_sync_q[SYNC_STAGES-1],
            scl_prev_q,
            UNSURE_BITS'(FILTER_SAMPLES + UNSURE_HOLD)
        );
        sda_unsure_q <= unsure_step(
            sda_unsure_q,
            sda_first_close,
            sda_filt_q.valid,
            sda_sync_q[SYNC_STAGES-1],
            sda_prev_q,
            UNSURE_BITS'(FILTER_SAMPLES + UNSURE_HOLD + SDA_LAG)
        );
      end
      scl_age_q    <= (scl_age == '1) ? scl_age : scl_age + 1'b1;
      sda_dly_q    <= {sda_dly_q[SDA_LAG-2:0], sda_filt_q.level};
      sda_ok_dly_q <= {sda_ok_dly_q[SDA_LAG-2:0], sda_filt_q.valid};
      scl_q        <= scl;
      sda_q        <= sda;
      scl_ok_q     <= scl_ok;
      sda_ok_q     <= sda_ok;
    end
  end

  assign scl_first_close = sync_fill_q[SYNC_STAGES-1] && first_close(
      scl_filt_q, scl_sync_q[SYNC_STAGES-1]
  );
  assign sda_first_close = sync_fill_q[SYNC_STAGES-1] && first_close(
      sda_filt_q, sda_sync_q[SYNC_STAGES-1]
  );

  assign scl = scl_filt_q.level;
  assign scl_ok = scl_filt_q.valid;
  assign sda = sda_dly_q[SDA_LAG-1];
  assign sda_ok = sda_ok_dly_q[SDA_LAG-1];

  // Edges between two cycles with the level taken; the first level is no edge.
  logic rise;
  logic fall;
  logic sda_edge_scl_high;
  assign rise = scl_ok_q && scl && !scl_q;
  assign fall = scl_ok_q && !scl && scl_q;
  assign sda_edge_scl_high = sda_ok_q && sda != sda_q && scl_ok_q && scl && scl_q;

  // While a line is unsure the DUT may see SCL high where this decoder does not (no level yet,
  // or within DUT_LAG cycles of a change), and may see an SDA edge where this one takes SDA's
  // first level, or no edge where this one sees one.
  logic scl_unsure;
  logic sda_unsure;
  logic scl_high_maybe;
  logic cond_maybe;  // an SDA edge that may open a START/STOP window in one decoder only
  assign scl_age = (scl_ok != scl_ok_q || scl != scl_q) ? '0 : scl_age_q;
  assign scl_unsure = scl_unsure_q != '0;
  assign sda_unsure = sda_unsure_q != '0;
  assign scl_high_maybe = (scl_ok && scl) || (scl_unsure && (!scl_ok || scl_age <= 3'(DUT_LAG)));
  assign cond_maybe = (scl_unsure || sda_unsure) && scl_high_maybe &&
      ((sda_ok && sda_ok_q && sda != sda_q) || (sda_unsure && sda_ok && !sda_ok_q));

  // START / STOP: the SDA edge waits COND_HOLD cycles of SCL high and takes effect on the last;
  // an SCL fall in them makes it a data change; a second SDA edge in them makes the first take
  // effect at once and waits its own COND_HOLD.
  // The outcome is unsure where the DUT's decoder may have decided otherwise: a window that
  // cond_maybe opened or a second edge that it made (take_unsure), and an SCL fall within DUT_LAG
  // cycles of the window's last SCL-high cycle, before it (cut_unsure) or after it (due_unsure).
  logic                 cond_pend_q;
  logic                 cond_start_q;  // SDA fell: a START
  logic                 cond_unsure_q;  // the window was opened by cond_maybe
  logic [HOLD_BITS-1:0] cond_cnt_q;  // SCL-high cycles after the edge, less one, saturating
  logic [          2:0] since_due_q;  // cycles since a condition was confirmed, saturating
  logic                 due_start_q;  // that condition was a START
  logic                 cond_edge;
  logic                 cond_due;
  logic                 cond_cut;
  logic                 cond_take;
  logic                 take_unsure;
  logic                 cut_unsure;
  logic                 due_unsure;
  logic                 start_c;  // START or STOP taken alike by both decoders
  logic                 stop_c;
  assign cond_edge   = sda_edge_scl_high || cond_maybe;
  assign cond_due    = cond_pend_q && scl_ok && scl && cond_cnt_q == HOLD_BITS'(COND_HOLD - 1);
  // SCL low ends the window: in this decoder's view the first low cycle after the edge is a fall,
  // unless SCL had no level yet
  assign cond_cut    = cond_pend_q && scl_ok && !scl;
  assign cond_take   = cond_pend_q && (cond_due || cond_edge);
  assign take_unsure = cond_take && (cond_unsure_q || cond_maybe);
  assign cut_unsure  = cond_cut && !cond_edge && cond_cnt_q >= HOLD_BITS'(COND_HOLD - 1 - DUT_LAG);
  assign due_unsure  = fall && since_due_q <= 3'(DUT_LAG);
  assign start_c     = cond_take && cond_start_q && !take_unsure;
  assign stop_c      = cond_take && !cond_start_q && !take_unsure;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cond_pend_q   <= 1'b0;
      cond_start_q  <= 1'b0;
      cond_unsure_q <= 1'b0;
      cond_cnt_q    <= '0;
      since_due_q   <= '1;
      due_start_q   <= 1'b0;
    end else begin
      if (cond_edge) begin
        cond_pend_q   <= 1'b1;
        cond_start_q  <= !sda;
        cond_unsure_q <= cond_maybe;
        cond_cnt_q    <= '0;
      end else if (cond_due || cond_cut) begin
        cond_pend_q <= 1'b0;
      end else if (cond_pend_q && cond_cnt_q != HOLD_BITS'(COND_HOLD - 1)) begin
        cond_cnt_q <= cond_cnt_q + 1'b1;
      end
      if (cond_due) begin
        since_due_q <= 3'd1;
        due_start_q <= cond_start_q;
      end else if (since_due_q != '1) begin
        since_due_q <= since_due_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- DUT outputs, DUT_LAG late
  typedef struct packed {
    logic                     oe;
    logic                     req_valid;
    logic                     req_write;
    logic [REG_ADDR_BITS-1:0] req_addr;
    logic [DATA_BITS-1:0]     req_wdata;
    logic                     rsp_valid;
    logic                     rsp_ok;
    logic [7:0]               rsp_err;
    logic [DATA_BITS-1:0]     rsp_rdata;
    logic                     err_valid;
    logic [7:0]               err_code;
    logic [REG_ADDR_BITS-1:0] err_addr;
    logic                     wdog_trip;
    logic                     mismatch;
  } view_t;

  view_t pins_now;
  view_t lag_q[DUT_LAG];
  view_t v;  // compared this cycle
  logic oe_q;  // v.oe one cycle back

  assign pins_now = '{
          oe: i2c_sda_oe_o,
          req_valid: req_valid_i,
          req_write: req_write_i,
          req_addr: req_addr_i,
          req_wdata: req_wdata_i,
          rsp_valid: rsp_valid_i,
          rsp_ok: rsp_ok_i,
          rsp_err: rsp_err_i,
          rsp_rdata: rsp_rdata_i,
          err_valid: err_valid_i,
          err_code: err_code_i,
          err_addr: err_addr_i,
          wdog_trip: wdog_trip_i,
          mismatch: mismatch_i
      };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < DUT_LAG; i++) lag_q[i] <= '0;
      oe_q <= 1'b0;
    end else begin
      lag_q[0] <= pins_now;
      for (int i = 1; i < DUT_LAG; i++) lag_q[i] <= lag_q[i-1];
      oe_q <= v.oe;
    end
  end
  assign v = lag_q[DUT_LAG-1];

  // ---------------------------------------------------------------- transfer decode
  state_e                      st_q;
  wstage_e                     ws_q;
  ack_e                        ack_q;
  logic    [              3:0] bit_q;  // clock rises in the present byte, 0..8
  logic    [              7:0] shift_q;
  logic    [              1:0] pos_q;  // write: data bytes held; read: byte of the word sent
  logic    [    DATA_BITS-1:0] word_q;  // write bytes held, d0 at [7:0]
  logic    [REG_ADDR_BITS-1:0] ptr_q;
  logic                        ptr_known_q;  // unknown after reset and after a broken transfer
  logic    [              7:0] ptr_hi_q;
  logic    [              7:0] words_q;  // words of this transfer so far, saturating
  logic                        last_refused_q;  // the transfer's last word was NACKed
  logic                        slot_drv_q;  // the target may drive the present SCL period
  logic                        prev_drv_q;  // ... and the one before (release while SCL low)
  logic    [    IDLE_BITS-1:0] idle_q;  // cycles since the last SCL edge inside a transfer
  logic    [              1:0] release_q;  // cycles left of the time-out release
  logic                        addr_unsure_q;  // ST_ADDR after a START the DUT may not have taken
  logic                        due_own_q;  // the last confirmed condition came in a transfer
  logic    [              7:0] lost_tail_q;  // cycles left after ST_LOST that a report may end

  // write window: byte 3 received, the ACK slot not yet sampled
  logic                        wwin_q;
  logic    [              1:0] wwin_n_q;  // requests seen
  logic                        wwin_rsp_q;
  logic                        wwin_ok_q;
  logic    [REG_ADDR_BITS-1:0] wwin_addr_q;
  logic    [    DATA_BITS-1:0] wwin_data_q;
  logic                        wwin_upset_q;  // the target reported a word upset
  logic                        word_upset_q;
  // read window: from the word's turn to the sample of its bit 7
  logic                        rwin_q;
  logic    [              1:0] rwin_n_q;
  logic                        rwin_rsp_q;
  logic                        rwin_ok_q;
  logic    [    DATA_BITS-1:0] rwin_rdata_q;
  logic    [REG_ADDR_BITS-1:0] rwin_req_addr_q;
  logic    [    DATA_BITS-1:0] rd_word_q;  // bytes on SDA of the word being read
  logic                        rd_known_q;
  // the outstanding register-bus request
  logic                        pend_q;
  win_e                        pend_win_q;
  logic                        pend_write_q;
  logic    [REG_ADDR_BITS-1:0] pend_addr_q;
  // expected report
  logic                        experr_q;
  logic    [              7:0] experr_code_q;
  logic    [REG_ADDR_BITS-1:0] experr_addr_q;
  logic    [              7:0] experr_age_q;

  logic                        data_rise;
  logic                        ack_rise;
  logic                        byte_done;
  logic    [              7:0] byte_v;
  logic                        ours_addr;
  logic                        in_ours;
  logic                        xfer_end;
  logic                        trip_seen;
  logic                        wdog_due;
  logic                        trip_ok;
  logic                        wr_close;
  logic                        rd_close;
  logic    [    DATA_BITS-1:0] rd_word_now;
  logic                        rd_known_now;
  logic                        rd_bit;
  logic                        rd_bit_rise;
  logic                        req_in_wwin;
  logic                        req_in_rwin;
  logic                        req_stray;
  logic                        rsp_here;
  logic                        byte_open;
  logic    [              2:0] held_bytes;
  logic                        partial_now;
  logic    [              7:0] partial_code;
  logic                        unsure_now;
  logic                        unsure_own;
  logic                        unsure_start;
  logic                        unsure_turn;
  logic                        lost_enter;

  assign data_rise = rise && bit_q < 4'(ACK_BIT);
  assign ack_rise = rise && bit_q == 4'(ACK_BIT);
  assign byte_done = rise && bit_q == 4'(ACK_BIT - 1);
  assign byte_v = {shift_q[6:0], sda};
  assign ours_addr = byte_v[7:1] == i2c_addr_i && byte_v[7:1] != 7'd0;  // no general call
  assign in_ours = st_q inside {ST_WR, ST_RD, ST_RD_END};
  // An unsure outcome in or after a transfer that may be ours loses it; a START out of one not
  // ours is decoded, as both decoders decode the same address bits if the DUT took it.
  assign unsure_now = take_unsure || cut_unsure || due_unsure;
  assign unsure_own = ((take_unsure || cut_unsure) && own_state(st_q)) || (due_unsure && due_own_q);
  assign unsure_start = ((take_unsure || cut_unsure) && cond_start_q) || (due_unsure && due_start_q);
  // (an unsure STOP out of a transfer not ours leaves the DUT off SDA either way)
  assign unsure_turn = unsure_now && (unsure_own || unsure_start);
  assign lost_enter = (unsure_now && unsure_own && st_q != ST_LOST) ||
      (byte_done && st_q == ST_ADDR && addr_unsure_q && ours_addr);
  assign xfer_end = (start_c || stop_c) && st_q != ST_IDLE;
  assign trip_seen = v.err_valid && v.wdog_trip;
  assign trip_ok = st_q inside {ST_ADDR, ST_WR, ST_RD, ST_RD_END, ST_LOST} &&
      idle_q >= IDLE_BITS'(WDOG_CYCLES - WDOG_SLACK);
  assign wdog_due = in_ours && idle_q == IDLE_BITS'(WDOG_CYCLES + WDOG_SLACK);
  assign wr_close = ack_rise && ack_q == AK_WORD;
  assign rd_close = data_rise && st_q == ST_RD && bit_q == 4'd0 && pos_q == 2'd0;
  assign rd_known_now = rd_close ? (rwin_n_q == 2'd1 && rwin_rsp_q) : rd_known_q;
  assign rd_word_now = rd_close ? (rwin_ok_q ? rwin_rdata_q : '0) : rd_word_q;
  assign rd_bit = rd_word_now[{pos_q, 3'd7-bit_q[2:0]}];
  assign rd_bit_rise = data_rise && st_q == ST_RD && rd_known_now;
  assign req_in_wwin = v.req_valid && wwin_q;
  assign req_in_rwin = v.req_valid && !wwin_q && rwin_q;
  assign req_stray = v.req_valid && !wwin_q && !rwin_q;
  assign rsp_here = v.rsp_valid && pend_q;
  // Slow control: a byte counts once its ACK slot opens. pos_q takes a byte (byte 3 opens wwin_q)
  // at its 8th SCL rise, so a condition with bit_q at ACK_BIT (SCL still high, no fall) cuts the
  // byte in bit 0 and drops it; byte 3 so cut leaves a partial word of 3 bytes. pos_q 0 there is
  // the pointer's low byte.
  assign byte_open = bit_q == 4'(ACK_BIT);
  assign held_bytes = wwin_q ? 3'd3 : (byte_open && pos_q != 2'd0) ? 3'(pos_q) - 3'd1 : 3'(pos_q);
  assign partial_now = xfer_end && st_q == ST_WR && ws_q == WS_DATA && held_bytes != 3'd0;
  assign partial_code = start_c ? ERR_PARTIAL_RSTART : ERR_PARTIAL_STOP;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_q <= ST_IDLE;
      ws_q <= WS_PTR_HI;
      ack_q <= AK_NONE;
      bit_q <= '0;
      shift_q <= '0;
      pos_q <= '0;
      word_q <= '0;
      ptr_q <= '0;
      ptr_known_q <= 1'b0;
      ptr_hi_q <= '0;
      words_q <= '0;
      last_refused_q <= 1'b0;
      slot_drv_q <= 1'b0;
      prev_drv_q <= 1'b0;
      idle_q <= '0;
      release_q <= '0;
      addr_unsure_q <= 1'b0;
      due_own_q <= 1'b0;
      lost_tail_q <= '0;
      wwin_q <= 1'b0;
      wwin_n_q <= '0;
      wwin_rsp_q <= 1'b0;
      wwin_ok_q <= 1'b0;
      wwin_addr_q <= '0;
      wwin_data_q <= '0;
      wwin_upset_q <= 1'b0;
      word_upset_q <= 1'b0;
      rwin_q <= 1'b0;
      rwin_n_q <= '0;
      rwin_rsp_q <= 1'b0;
      rwin_ok_q <= 1'b0;
      rwin_rdata_q <= '0;
      rwin_req_addr_q <= '0;
      rd_word_q <= '0;
      rd_known_q <= 1'b0;
      pend_q <= 1'b0;
      pend_win_q <= WIN_NONE;
      pend_write_q <= 1'b0;
      pend_addr_q <= '0;
      experr_q <= 1'b0;
      experr_code_q <= '0;
      experr_addr_q <= '0;
      experr_age_q <= '0;
    end else begin
      // ---- register bus: the response of the outstanding request, then a new request
      if (rsp_here) begin
        pend_q <= 1'b0;
        if (pend_win_q == WIN_WRITE) begin
          wwin_rsp_q <= 1'b1;
          wwin_ok_q  <= v.rsp_ok;
        end
        if (pend_win_q == WIN_READ) begin
          rwin_rsp_q   <= 1'b1;
          rwin_ok_q    <= v.rsp_ok;
          rwin_rdata_q <= v.rsp_rdata;
        end
      end
      if (v.req_valid) begin
        pend_q       <= 1'b1;
        pend_write_q <= v.req_write;
        pend_addr_q  <= v.req_addr;
        pend_win_q   <= req_in_wwin ? WIN_WRITE : req_in_rwin ? WIN_READ : WIN_NONE;
        if (req_in_wwin && wwin_n_q != 2'd3) wwin_n_q <= wwin_n_q + 1'b1;
        if (req_in_rwin && rwin_n_q != 2'd3) rwin_n_q <= rwin_n_q + 1'b1;
        if (req_in_rwin) rwin_req_addr_q <= v.req_addr;
      end
      if (v.mismatch) begin
        word_upset_q <= 1'b1;
        if (wwin_q) wwin_upset_q <= 1'b1;
      end

      // ---- expected reports age out (their assertion fires at the limit)
      if (experr_q) experr_age_q <= experr_age_q + 1'b1;
      if (experr_q && (experr_age_q == 8'(ERR_WAIT) || (v.err_valid && !v.wdog_trip)))
        experr_q <= 1'b0;
      if (release_q != '0) release_q <= release_q - 1'b1;
      if (cond_due) due_own_q <= own_state(st_q);
      if (st_q == ST_LOST && (start_c || stop_c)) lost_tail_q <= 8'(ERR_WAIT + DUT_LAG + 1);
      else if (lost_tail_q != '0) lost_tail_q <= lost_tail_q - 1'b1;

      // ---- watchdog model
      if (rise || fall || start_c || stop_c || unsure_now) idle_q <= '0;
      else if (st_q inside {ST_ADDR, ST_WR, ST_RD, ST_RD_END, ST_LOST} && idle_q != '1)
        idle_q <= idle_q + 1'b1;

      // ---- decoder
      if (trip_seen || wdog_due) begin
        st_q <= ST_TIMEOUT;
        ack_q <= AK_NONE;
        slot_drv_q <= 1'b0;
        prev_drv_q <= 1'b0;
        wwin_q <= 1'b0;
        rwin_q <= 1'b0;
        rd_known_q <= 1'b0;
        release_q <= 2'(TRIP_RELEASE);
        addr_unsure_q <= 1'b0;
      end else if (start_c || stop_c || unsure_turn) begin
        if (partial_now) begin
          experr_q <= 1'b1;
          experr_code_q <= partial_code;
          experr_addr_q <= ptr_q;
          experr_age_q <= '0;
        end
        if (xfer_end && st_q == ST_RD && bit_q == 4'(ACK_BIT) && pos_q == 2'd3) ptr_known_q <= 1'b0;
        if (unsure_turn) begin
          // the DUT is in the transfer or out of it: lost if it may be ours, else the address
          // is decoded
          st_q <= unsure_own ? ST_LOST : ST_ADDR;
          addr_unsure_q <= !unsure_own;
          if (unsure_own) begin
            ptr_known_q <= 1'b0;
            experr_q <= 1'b0;
          end
        end else begin
          st_q <= start_c ? ST_ADDR : ST_IDLE;
          addr_unsure_q <= 1'b0;
        end
        ack_q <= AK_NONE;
        bit_q <= '0;
        words_q <= '0;
        slot_drv_q <= 1'b0;
        prev_drv_q <= 1'b0;
        wwin_q <= 1'b0;
        rwin_q <= 1'b0;
        rd_known_q <= 1'b0;
        word_upset_q <= 1'b0;
      end else if (rise) begin
        if (data_rise) begin
          shift_q <= byte_v;
          bit_q   <= bit_q + 1'b1;
        end
        if (rd_close) begin
          rwin_q <= 1'b0;
          rd_word_q <= rd_word_now;
          rd_known_q <= rd_known_now;
          if (!ptr_known_q && rwin_n_q == 2'd1) begin
            ptr_q <= rwin_req_addr_q;  // a read before any pointer: take the target's
            ptr_known_q <= 1'b1;
          end
        end
        if (byte_done) begin
          ack_q <= AK_NONE;
          case (st_q)
            ST_ADDR: begin
              if (!ours_addr) begin
                st_q <= ST_OTHER;
              end else if (addr_unsure_q) begin
                st_q <= ST_LOST;
                ptr_known_q <= 1'b0;
              end else begin
                ack_q <= AK_FIXED;
                pos_q <= '0;
                if (byte_v[0]) begin
                  st_q <= ST_RD;
                  rwin_q <= 1'b1;
                  rwin_n_q <= '0;
                  rwin_rsp_q <= 1'b0;
                end else begin
                  st_q <= ST_WR;
                  ws_q <= WS_PTR_HI;
                end
              end
            end
            ST_WR: begin
              ack_q <= AK_FIXED;
              case (ws_q)
                WS_PTR_HI: begin
                  ptr_hi_q <= byte_v;
                  ws_q <= WS_PTR_LO;
                end
                WS_PTR_LO: begin
                  ptr_q <= {ptr_hi_q, byte_v};
                  ptr_known_q <= 1'b1;
                  ws_q <= WS_DATA;
                  pos_q <= '0;
                  word_upset_q <= v.mismatch;
                end
                default: begin
                  word_q[8*pos_q+:8] <= byte_v;
                  if (pos_q == 2'd3) begin
                    ack_q <= AK_WORD;
                    wwin_q <= 1'b1;
                    wwin_n_q <= '0;
                    wwin_rsp_q <= 1'b0;
                    wwin_ok_q <= 1'b0;
                    wwin_addr_q <= ptr_q;
                    wwin_data_q <= {byte_v, word_q[23:0]};
                    wwin_upset_q <= word_upset_q || v.mismatch;
                  end else begin
                    pos_q <= pos_q + 1'b1;
                  end
                end
              endcase
            end
            ST_RD:   ack_q <= AK_CTL;
            default: ;
          endcase
        end
        if (ack_rise) begin
          bit_q <= '0;
          ack_q <= AK_NONE;
          if (ack_q == AK_WORD) begin
            wwin_q <= 1'b0;
            ptr_q <= ptr_q + REG_ADDR_BITS'(WORD_BYTES);
            pos_q <= '0;
            word_upset_q <= v.mismatch;
            last_refused_q <= !v.oe;
            if (words_q != '1) words_q <= words_q + 1'b1;
          end
          if (ack_q == AK_CTL) begin
            if (sda) st_q <= ST_RD_END;  // NACK: the controller ends the read
            if (pos_q == 2'd3) begin
              ptr_q <= ptr_q + REG_ADDR_BITS'(WORD_BYTES);
              pos_q <= '0;
              if (words_q != '1) words_q <= words_q + 1'b1;
              if (!sda) begin
                rwin_q <= 1'b1;
                rwin_n_q <= '0;
                rwin_rsp_q <= 1'b0;
              end
            end else begin
              pos_q <= pos_q + 1'b1;
            end
          end
        end
      end else if (fall) begin
        prev_drv_q <= slot_drv_q;
        slot_drv_q <= (bit_q == 4'(ACK_BIT)) ? (ack_q inside {AK_FIXED, AK_WORD}) : (st_q == ST_RD);
      end
    end
  end

  function automatic string cond_name(input logic start);
    if (start) return "repeated START";
    return "STOP";
  endfunction

  function automatic string cond_note();
    string kind;
    if (!cond_pend_q) return "";
    kind = "STOP";
    if (cond_start_q) kind = "START";
    return $sformatf(
        " (a %s waits its SCL-high cycles, %0d of %0d so far)", kind, cond_cnt_q, COND_HOLD
    );
  endfunction

  // Out of reset the target waits for a START (Interface specification, Slow control).
  logic joined_q;  // a START taken by both decoders since reset
  logic due_joined_q;  // joined_q before the last confirmed condition

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      joined_q <= 1'b0;
      due_joined_q <= 1'b0;
    end else begin
      if (cond_due) due_joined_q <= joined_q;
      if (due_unsure) joined_q <= due_joined_q;
      else if (start_c) joined_q <= 1'b1;
    end
  end

  // ================================================================ register-bus requests
  // Every byte 3 of our write: exactly one write request at the pointer with {d3, d2, d1, d0},
  // answered before the ACK slot is sampled. A word the target reported upset may be dropped
  // (no request, NACK).
  a_wr_req_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_in_wwin |-> v.req_write && v.req_addr == wwin_addr_q && v.req_wdata == wwin_data_q &&
          wwin_n_q == 2'd0)
  else
    $error(
        "byte 3 of the word at %04h data %08h: request %s %04h %08h (request %0d of the byte)",
        wwin_addr_q,
        wwin_data_q,
        v.req_write ? "write" : "read",
        v.req_addr,
        v.req_wdata,
        wwin_n_q + 1
    );

  a_wr_req_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_close |-> (wwin_n_q == 2'd1 && wwin_rsp_q) || (wwin_n_q == 2'd0 && wwin_upset_q))
  else
    $error(
        "ACK slot of byte 3, word at %04h data %08h: %0d write requests, answered %0d",
        wwin_addr_q,
        wwin_data_q,
        wwin_n_q,
        wwin_rsp_q
    );

  a_req_stray :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_stray && st_q != ST_LOST |-> in_top && !in_ours)
  else
    $error(
        "register-bus %s %04h %08h without a byte 3 or a read word (decoder state %s, bit %0d)",
        v.req_write ? "write" : "read",
        v.req_addr,
        v.req_wdata,
        st_q.name(),
        bit_q
    );

  c_wr_req :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_in_wwin && v.req_write);
  c_wr_word_once :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_close && wwin_n_q == 2'd1);
  c_wr_word_upset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_close && wwin_n_q == 2'd0);
  c_req_backdoor :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_stray && in_top);

  // ================================================================ ACK/NACK and codes
  a_wr_ack_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_close |-> v.oe == (wwin_n_q == 2'd1 && wwin_rsp_q && wwin_ok_q))
  else
    $error(
        "byte 3 of the word at %04h: SDA %s, the write was %s",
        wwin_addr_q,
        v.oe ? "ACK" : "NACK",
        (wwin_n_q != 2'd1 || !wwin_rsp_q) ? "not answered" : wwin_ok_q ? "accepted" : "refused"
    );

  // no ACK of byte 3 before the answer is in
  a_wr_ack_after_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bit_q == 4'(ACK_BIT) && ack_q == AK_WORD && !scl && v.oe |-> wwin_rsp_q)
  else $error("byte 3 of the word at %04h ACKed before the register-bus answer", wwin_addr_q);

  a_refusal_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_here && !v.rsp_ok |-> v.rsp_err != 0)
  else $error("%s %04h refused with code 00", pend_write_q ? "write" : "read", pend_addr_q);

  a_map_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_here && in_top |-> map_answer_ok(
      pend_write_q, pend_addr_q, v.rsp_ok, v.rsp_err, v.rsp_rdata
  ))
  else
    $error(
        "%s %04h answered ok %0d code %02h data %08h: not what the register map gives",
        pend_write_q ? "write" : "read",
        pend_addr_q,
        v.rsp_ok,
        v.rsp_err,
        v.rsp_rdata
    );

  c_wr_acked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      wr_close && wwin_n_q == 2'd1 && wwin_rsp_q && wwin_ok_q && v.oe);
  c_wr_nacked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      wr_close && wwin_n_q == 2'd1 && wwin_rsp_q && !wwin_ok_q && !v.oe);
  c_wr_ack_after_rsp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      bit_q == 4'(ACK_BIT) && ack_q == AK_WORD && !scl && v.oe && !oe_q);
  c_refusal_code :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_here && !v.rsp_ok);
  c_map_reserved :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_here && in_top && pend_write_q && !addr_defined(
      pend_addr_q
  ));
  c_map_read_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_here && in_top && pend_write_q && addr_read_only(
      pend_addr_q
  ));
  c_map_bank_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_here && in_top && pend_write_q && addr_ctx_win(
      pend_addr_q
  ) && addr_defined(
      pend_addr_q
  ));
  c_map_read_reserved :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_here && in_top && !pend_write_q && !addr_defined(
      pend_addr_q
  ));

  // ================================================================ partial words, reports
  a_partial_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      experr_q && v.err_valid && !v.wdog_trip |-> v.err_code == experr_code_q &&
          v.err_addr == experr_addr_q)
  else
    $error(
        "partial-word report %02h at %04h, expected %02h at %04h",
        v.err_code,
        v.err_addr,
        experr_code_q,
        experr_addr_q
    );

  a_partial_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      experr_q && experr_age_q == 8'(ERR_WAIT) |-> v.err_valid)
  else
    $error(
        "no %02h report at %04h within %0d cycles of the %s taking effect",
        experr_code_q,
        experr_addr_q,
        ERR_WAIT,
        cond_name(
            experr_code_q == ERR_PARTIAL_RSTART
        )
    );

  // a cut inside byte 0 (or after a whole word) records nothing
  a_err_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v.err_valid && !v.wdog_trip && st_q != ST_LOST && lost_tail_q == '0 |-> experr_q)
  else
    $error("error report %02h at %04h with no partial word%s", v.err_code, v.err_addr, cond_note());

  // byte 3 cut before its ACK slot: the word is not sent (its request follows the ACK slot's
  // SCL fall), and one after the cut is stray (a_req_stray)
  a_cut_word_unsent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xfer_end && st_q == ST_WR && wwin_q |-> wwin_n_q == 2'd0 && !v.req_valid)
  else
    $error(
        "byte 3 of the word at %04h data %08h cut before its ACK slot: %0d write requests",
        wwin_addr_q,
        wwin_data_q,
        wwin_n_q + 2'(v.req_valid)
    );

  c_partial_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      experr_q && v.err_valid && v.err_code == ERR_PARTIAL_STOP);
  c_partial_rstart :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      experr_q && v.err_valid && v.err_code == ERR_PARTIAL_RSTART);
  c_cut_bits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) partial_now && bit_q > 4'd1);
  c_cut_byte0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      xfer_end && st_q == ST_WR && ws_q == WS_DATA && held_bytes == 3'd0 && bit_q > 4'd1 &&
          !(byte_open && pos_q == 2'd0));  // not the pointer's low byte
  c_cut_byte3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) xfer_end && st_q == ST_WR && wwin_q);

  // ================================================================ reads
  a_rd_req_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_in_rwin |-> !v.req_write && (!ptr_known_q || v.req_addr == ptr_q) && rwin_n_q == 2'd0)
  else
    $error(
        "read word at %04h (pointer known %0d): request %s %04h (request %0d of the word)",
        ptr_q,
        ptr_known_q,
        v.req_write ? "write" : "read",
        v.req_addr,
        rwin_n_q + 1
    );

  a_rd_req_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_close |-> rwin_n_q == 2'd1 && rwin_rsp_q)
  else
    $error(
        "bit 7 of byte 0 of the read word at %04h: %0d read requests, answered %0d",
        ptr_q,
        rwin_n_q,
        rwin_rsp_q
    );

  a_rd_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_bit_rise |-> v.oe == !rd_bit)
  else
    $error(
        "read word at %04h byte %0d bit %0d: SDA %0d, the word is %08h",
        ptr_q,
        pos_q,
        7 - bit_q,
        !v.oe,
        rd_word_now
    );

  c_rd_word_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_close && rd_known_now && rwin_ok_q);
  c_rd_word_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_close && rd_known_now && !rwin_ok_q);
  c_rd_bit_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_bit_rise && !rd_bit && v.oe);

  // ================================================================ pointer
  // The next word's request is at the pointer plus 4 (a_wr_req_match, a_rd_req_match).
  c_ptr_next_wr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_in_wwin && words_q != '0);
  c_ptr_next_rd :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_in_rwin && words_q != '0);
  c_ptr_after_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_in_wwin && words_q != '0 && last_refused_q);
  c_ptr_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (req_in_wwin || req_in_rwin) && v.req_addr == '0 && words_q != '0);

  // ================================================================ SDA drive
  // Own address, pointer bytes and data bytes 0..2 are ACKed.
  a_ack_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_rise && ack_q == AK_FIXED |-> v.oe)
  else $error("ACK slot of our %s not ACKed", st_q == ST_RD ? "read address" : "write byte");

  // At every sample of a slot that is not ours to drive, SDA is released.
  a_no_drive_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_q != ST_LOST &&
          ((ack_rise && ack_q inside {AK_NONE, AK_CTL}) || (data_rise && st_q != ST_RD)) |-> !v.oe)
  else
    $error(
        "SDA pulled at the SCL rise of a %s slot (decoder state %s)",
        ack_rise ? "ACK" : "data",
        st_q.name()
    );

  // While SCL is low, SDA only in a slot of ours or while leaving the one before.
  a_no_drive_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_q != ST_LOST && !scl && v.oe && release_q == '0 |-> slot_drv_q || prev_drv_q)
  else
    $error("SDA pulled while SCL is low outside an ACK slot or read bit (state %s)", st_q.name());

  // SDA does not change while SCL is high: the target never makes a START or STOP.
  a_scl_high_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scl && v.oe != oe_q |-> release_q != '0 || trip_seen)
  else $error("SDA %s by the target while SCL is high", v.oe ? "pulled" : "released");

  c_ack_own :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ack_rise && ack_q == AK_FIXED && v.oe);
  c_no_drive_other :
  cover property (@(posedge clk_i) disable iff (!rst_ni) xfer_end && st_q == ST_OTHER);
  c_release_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !scl && prev_drv_q && !slot_drv_q && oe_q && !v.oe);
  c_hold_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fall && oe_q);

  // ================================================================ line conditioning
  // A transfer under way when reset ends is not joined: no SDA drive before the first START that
  // both decoders take (a request or report there fails a_req_stray or a_err_expected), except
  // in ST_LOST.
  a_no_drive_unjoined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !joined_q && st_q != ST_LOST |-> !v.oe)
  else $error("SDA pulled before the first START after reset (a transfer not joined)");

  // Where the DUT may have decided otherwise (a line's first level, the window's end)
  c_first_level_unsure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scl_first_close || sda_first_close);
  c_cond_unsure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unsure_now);
  c_unsure_start_other :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      byte_done && st_q == ST_ADDR && addr_unsure_q && !ours_addr);
  c_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lost_enter);
  c_first_level_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (scl_ok && !scl_ok_q && !scl) || (sda_ok && !sda_ok_q && !sda));
  c_unjoined_clock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !joined_q && fall);
  c_start_confirmed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cond_due && cond_start_q);
  c_stop_confirmed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cond_due && !cond_start_q);
  c_cond_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cond_cut);
  // a second SDA edge within the window makes the first take effect at once
  c_start_at_second_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_c && !cond_due);
  c_stop_at_second_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stop_c && !cond_due);

  // ================================================================ watchdog
  a_wdog_trip_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wdog_due)
  else
    $error(
        "%0d cycles without an SCL edge in our transfer (pointer %04h) and no time-out",
        idle_q,
        ptr_q
    );

  a_wdog_trip_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trip_seen |-> trip_ok && v.err_code == ERR_I2C_TIMEOUT &&
          (!ptr_known_q || v.err_addr == ptr_q))
  else
    $error(
        "time-out report %02h at %04h after %0d idle cycles (state %s, pointer %04h)",
        v.err_code,
        v.err_addr,
        idle_q,
        st_q.name(),
        ptr_q
    );

  a_wdog_with_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v.wdog_trip |-> v.err_valid)
  else $error("wdog_trip_o without err_valid_o");

  a_wdog_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_q == ST_TIMEOUT && release_q == '0 |-> !v.oe)
  else $error("SDA still pulled after the time-out");

  c_wdog_trip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_seen && trip_ok);
  c_wdog_trip_scl_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_seen && scl && v.oe);
  c_wdog_released :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      st_q == ST_TIMEOUT && release_q == 2'd1 && !v.oe);

endmodule
