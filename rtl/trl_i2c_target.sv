// I2C target of the slow-control port (Fast-mode Plus, oversampled at the core clock): START,
// repeated START and STOP, a 16-bit byte pointer, 32-bit words written and read whole over the
// register bus, partial-word refusals and the bus watchdog. SCL is never stretched.
module trl_i2c_target
  import trl_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  tmr_rst_t                             rst_tmr_ni,    // one per TMR copy
    input  logic                                 i2c_scl_i,
    input  logic                                 i2c_sda_i,
    output logic                                 i2c_sda_oe_o,  // 1 pulls SDA low
    input  logic             [              6:0] i2c_addr_i,    // static strap
           trl_reg_if.master                     bus,
    output logic                                 err_valid_o,   // error report, one cycle
    output logic             [              7:0] err_code_o,    // PARTIAL_*, I2C_TIMEOUT
    output logic             [REG_ADDR_BITS-1:0] err_addr_o,    // word in progress
    output logic                                 wdog_trip_o,   // with err_valid_o: WDOG_I2C
    output logic                                 mismatch_o     // voter mismatch, word upset
);
  localparam int unsigned SPIKE_SAMPLES = 24;  // 60 ns; a 50 ns spike is at most 21 samples
  localparam int unsigned SDA_DELAY = 4;  // SDA 10 ns behind SCL: part of the internal SDA hold
  // An SDA edge with SCL high is START or STOP once SCL has stayed high this long after it: a
  // zero-hold SDA change on a ringing SCL fall is data (the internal SDA hold, about 130 ns at
  // the pins), and a 50 ns spike just after a START at tHD;STA 260 ns leaves the START.
  localparam int unsigned COND_HOLD = 48;
  localparam int unsigned COND_CNT_BITS = $clog2(COND_HOLD);
  localparam logic [COND_CNT_BITS-1:0] COND_LAST = COND_CNT_BITS'(COND_HOLD - 1);
  localparam int unsigned BYTE_BITS = 8;
  localparam int unsigned BIT_CNT_BITS = $clog2(BYTE_BITS + 1);
  localparam logic [BIT_CNT_BITS-1:0] LAST_BIT = BIT_CNT_BITS'(BYTE_BITS);
  localparam int unsigned WORD_BYTES = DATA_BITS / BYTE_BITS;
  localparam int unsigned LANE_IDX_BITS = $clog2(WORD_BYTES);
  localparam logic [LANE_IDX_BITS-1:0] LAST_LANE = LANE_IDX_BITS'(WORD_BYTES - 1);
  localparam int unsigned HELD_BYTES = WORD_BYTES - 1;  // bytes 0..2, held until byte 3
  localparam logic [REG_ADDR_BITS-1:0] WORD_STEP = REG_ADDR_BITS'(WORD_BYTES);
  localparam logic [6:0] GENERAL_CALL = '0;
  // Watchdog: 2^20 cycles (2.62 ms) without an SCL edge inside a transfer.
  localparam int unsigned WDOG_BITS = 20;
  localparam logic [WDOG_BITS-1:0] WDOG_LIMIT = '1;
  // A request is issued on an SCL fall, where the watchdog count restarts; no response by this
  // count (REG_RSP_MAX cycles after the request) is taken as a refusal. The filter keeps the next
  // SCL edge SPIKE_SAMPLES cycles away, so the wait always ends first.
  localparam logic [WDOG_BITS-1:0] RSP_LIMIT = WDOG_BITS'(REG_RSP_MAX + 1);

  typedef enum logic [2:0] {
    ST_IDLE,    // no transfer: wait for START
    ST_RX,      // receiving a byte
    ST_RX_ACK,  // ACK slot of a received byte
    ST_TX,      // sending a byte of a read
    ST_TX_ACK,  // the controller's ACK slot of a read byte
    ST_HOLD,    // own transfer ended by a NACK: wait for STOP or START
    ST_IGNORE   // another target is addressed
  } state_e;

  typedef enum logic [1:0] {
    BK_ADDR,
    BK_PTR_HI,
    BK_PTR_LO,
    BK_DATA
  } byte_kind_e;

  // Control state, triplicated. ptr is the byte address of the word in progress; lane its byte.
  typedef struct packed {
    state_e                   state;
    byte_kind_e               kind;        // the byte being received
    logic                     read;        // R/W bit of the last address byte
    logic [BIT_CNT_BITS-1:0]  bits;        // SCL rises in this byte
    logic [LANE_IDX_BITS-1:0] lane;
    logic [REG_ADDR_BITS-1:0] ptr;
    logic                     acked;       // the controller ACKed the read byte
    logic                     req;         // register-bus request in this cycle
    logic                     wait_rsp;    // request outstanding
    logic                     drive;       // pull SDA low (i2c_sda_oe_o one cycle later)
    // START or STOP candidate: an SDA edge with SCL high, waiting for COND_HOLD cycles of SCL high
    logic                     cond;
    logic                     cond_start;  // SDA fell
    logic [COND_CNT_BITS-1:0] cond_count;  // cycles since the SDA edge, less one
  } ctl_t;

  typedef struct packed {
    logic                     valid;
    logic                     trip;
    logic [7:0]               code;
    logic [REG_ADDR_BITS-1:0] addr;
  } err_t;

  logic                                 scl;
  logic                                 scl_edge;
  logic                                 sda;
  logic                                 sda_edge;
  logic                                 scl_rise;
  logic                                 scl_fall;
  logic                                 cond_edge;
  logic                                 cond_due;
  logic                                 start_cond;
  logic                                 stop_cond;
  ctl_t                                 ctl_q;
  ctl_t                                 ctl_d;
  logic [ WDOG_BITS-1:0]                wdog_q;
  logic [ WDOG_BITS-1:0]                wdog_d;
  err_t                                 err_q;
  err_t                                 err_d;
  logic                                 own;  // inside a transfer the watchdog guards
  logic                                 trip;
  logic                                 rsp_now;
  logic                                 rsp_lost;
  logic                                 rsp_ok;
  logic                                 partial;
  logic                                 byte_ok;
  logic [HELD_BYTES-1:0]                held_ok;
  logic                                 addr_match;
  logic [ BYTE_BITS-1:0]                shift_q;
  logic                                 par_q;  // parity of the bits as sampled
  logic [HELD_BYTES-1:0][BYTE_BITS-1:0] held_q;
  logic [HELD_BYTES-1:0]                held_par_q;
  logic [ DATA_BITS-1:0]                snap_q;
  logic [ DATA_BITS-1:0]                snap_d;
  logic                                 sda_oe_q;
  logic                                 shift_en;
  logic                                 par_clr;
  logic [HELD_BYTES-1:0]                held_en;
  logic                                 snap_en;
  logic                                 data_err;
  logic                                 mismatch_q;
  logic                                 mm_scl;
  logic                                 mm_sda;
  logic                                 mm_ctl;
  logic                                 mm_wdog;
  logic                                 mm_err;

  // Read bit of the snapshot: byte lane, most significant bit first.
  function automatic logic tx_bit(input logic [DATA_BITS-1:0] word,
                                  input logic [LANE_IDX_BITS-1:0] lane,
                                  input logic [BIT_CNT_BITS-1:0] bit_idx);
    logic [BYTE_BITS-1:0] byte_val;
    byte_val = word[BYTE_BITS*lane+:BYTE_BITS];
    return byte_val[(BYTE_BITS-1)-int'(bit_idx)];
  endfunction

  function automatic byte_kind_e next_kind(input byte_kind_e kind);
    case (kind)
      BK_ADDR:   return BK_PTR_HI;
      BK_PTR_HI: return BK_PTR_LO;
      default:   return BK_DATA;
    endcase
  endfunction

  // ---------------------------------------------------------------- lines
  trl_i2c_filter #(
      .DELAY        (0),
      .SPIKE_SAMPLES(SPIKE_SAMPLES)
  ) u_scl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rst_tmr_ni(rst_tmr_ni),
      .line_i    (i2c_scl_i),
      .level_o   (scl),
      .edge_o    (scl_edge),
      .mismatch_o(mm_scl)
  );

  trl_i2c_filter #(
      .DELAY        (SDA_DELAY),
      .SPIKE_SAMPLES(SPIKE_SAMPLES)
  ) u_sda (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rst_tmr_ni(rst_tmr_ni),
      .line_i    (i2c_sda_i),
      .level_o   (sda),
      .edge_o    (sda_edge),
      .mismatch_o(mm_sda)
  );

  // Levels before the edge decide. An SDA edge with SCL high and not falling opens a candidate;
  // a second SDA edge confirms it at once, an SCL fall first makes it data. start_cond and
  // stop_cond are the confirmed ones.
  assign scl_rise = scl_edge && !scl;
  assign scl_fall = scl_edge && scl;
  assign cond_edge = sda_edge && scl && !scl_fall;
  assign cond_due = ctl_q.cond && ((ctl_q.cond_count == COND_LAST) || cond_edge);
  assign start_cond = cond_due && ctl_q.cond_start;
  assign stop_cond = cond_due && !ctl_q.cond_start;

  // ---------------------------------------------------------------- checks of the datapath
  // Shift register, held bytes and snapshot are single copies. Each received byte keeps the
  // parity of its bits as sampled, so an upset in the shift register, a held byte or a parity
  // flop is found before the word is written: the word is refused (NACK) and no request goes out.
  // An upset in the read snapshot flips one bit of one word sent; nothing is written.
  assign byte_ok = (^shift_q) == par_q;
  for (genvar l = 0; l < HELD_BYTES; l++) begin : g_held_ok
    assign held_ok[l] = (^held_q[l]) == held_par_q[l];
  end
  assign addr_match = byte_ok && (shift_q[BYTE_BITS-1:1] == i2c_addr_i)
      && (shift_q[BYTE_BITS-1:1] != GENERAL_CALL);

  // A transfer is this target's once its address byte has matched: an address byte in progress
  // (after START or repeated START) may be another target's, so the watchdog does not count it.
  assign own = (ctl_q.state != ST_IDLE) && (ctl_q.state != ST_IGNORE)
      && !((ctl_q.state == ST_RX) && (ctl_q.kind == BK_ADDR));
  assign trip = own && (wdog_q == WDOG_LIMIT);
  assign rsp_now = ctl_q.wait_rsp && !ctl_q.req && bus.rsp_valid;
  assign rsp_lost = ctl_q.wait_rsp && !ctl_q.req && !bus.rsp_valid && (wdog_q >= RSP_LIMIT);
  assign rsp_ok = rsp_now && bus.rsp_ok;
  // A write holds 1..3 bytes of a word.
  assign partial = !ctl_q.read && (ctl_q.kind == BK_DATA) && (ctl_q.lane != '0)
      && ((ctl_q.state == ST_RX) || (ctl_q.state == ST_RX_ACK));

  // ---------------------------------------------------------------- target FSM
  always_comb begin
    ctl_d    = ctl_q;
    ctl_d.req = 1'b0;
    err_d    = '0;
    wdog_d   = (!own || scl_edge || start_cond) ? '0 : wdog_q + WDOG_BITS'(1);
    shift_en = 1'b0;
    par_clr  = 1'b0;
    held_en  = '0;
    snap_en  = 1'b0;
    snap_d   = '0;
    data_err = 1'b0;

    // The candidate follows the lines alone, whatever the transfer state.
    if (cond_edge) begin
      ctl_d.cond       = 1'b1;
      ctl_d.cond_start = sda;
      ctl_d.cond_count = '0;
    end else if (cond_due || scl_fall) begin
      ctl_d.cond       = 1'b0;
      ctl_d.cond_count = '0;
    end else if (ctl_q.cond) begin
      ctl_d.cond_count = ctl_q.cond_count + COND_CNT_BITS'(1);
    end

    if (trip) begin
      // Release SDA and drop the transfer; a partial word is discarded without its own code.
      ctl_d.state    = ST_IDLE;
      ctl_d.kind     = BK_ADDR;
      ctl_d.read     = 1'b0;
      ctl_d.bits     = '0;
      ctl_d.lane     = '0;
      ctl_d.wait_rsp = 1'b0;
      ctl_d.drive    = 1'b0;
      err_d          = '{valid: 1'b1, trip: 1'b1, code: ERR_I2C_TIMEOUT, addr: ctl_q.ptr};
    end else if (ctl_q.wait_rsp) begin
      if (rsp_now || rsp_lost) begin
        ctl_d.wait_rsp = 1'b0;
        if (ctl_q.read) begin
          // A refused read returns 0.
          snap_en     = 1'b1;
          snap_d      = rsp_ok ? bus.rsp_rdata : '0;
          ctl_d.drive = !tx_bit(snap_d, '0, '0);
        end else begin
          // Byte 3 is ACKed with the bus answer; the pointer moves on either way.
          ctl_d.drive = rsp_ok;
          ctl_d.lane  = '0;
          ctl_d.ptr   = ctl_q.ptr + WORD_STEP;
        end
      end
    end else if (start_cond) begin
      if (partial) begin
        err_d = '{valid: 1'b1, trip: 1'b0, code: ERR_PARTIAL_RSTART, addr: ctl_q.ptr};
      end
      ctl_d.state = ST_RX;
      ctl_d.kind  = BK_ADDR;
      ctl_d.read  = 1'b0;
      ctl_d.bits  = '0;
      ctl_d.lane  = '0;
      ctl_d.drive = 1'b0;
      par_clr     = 1'b1;
    end else if (stop_cond) begin
      if (partial) begin
        err_d = '{valid: 1'b1, trip: 1'b0, code: ERR_PARTIAL_STOP, addr: ctl_q.ptr};
      end
      ctl_d.state = ST_IDLE;
      ctl_d.kind  = BK_ADDR;
      ctl_d.read  = 1'b0;
      ctl_d.bits  = '0;
      ctl_d.lane  = '0;
      ctl_d.drive = 1'b0;
    end else if (scl_rise) begin
      case (ctl_q.state)
        ST_RX: begin
          if (ctl_q.bits != LAST_BIT) begin
            shift_en   = 1'b1;
            ctl_d.bits = ctl_q.bits + BIT_CNT_BITS'(1);
          end
        end
        ST_TX: begin
          if (ctl_q.bits != LAST_BIT) begin
            ctl_d.bits = ctl_q.bits + BIT_CNT_BITS'(1);
          end
        end
        ST_TX_ACK: ctl_d.acked = !sda;
        default:   ;
      endcase
    end else if (scl_fall) begin
      case (ctl_q.state)
        ST_RX: begin
          if (ctl_q.bits == LAST_BIT) begin
            ctl_d.bits  = '0;
            ctl_d.state = ST_RX_ACK;
            ctl_d.drive = 1'b1;
            case (ctl_q.kind)
              BK_ADDR: begin
                ctl_d.read = shift_q[0];
                if (!addr_match) begin
                  ctl_d.state = ST_IGNORE;
                  ctl_d.drive = 1'b0;
                end
              end
              BK_PTR_HI: held_en[0] = 1'b1;
              BK_PTR_LO: begin
                if (byte_ok && held_ok[0]) begin
                  ctl_d.ptr  = {held_q[0], shift_q};
                  ctl_d.lane = '0;
                end else begin
                  ctl_d.state = ST_HOLD;
                  ctl_d.drive = 1'b0;
                  data_err    = 1'b1;
                end
              end
              default: begin
                if (ctl_q.lane != LAST_LANE) begin
                  held_en    = HELD_BYTES'(1) << ctl_q.lane;
                  ctl_d.lane = ctl_q.lane + LANE_IDX_BITS'(1);
                end else if (byte_ok && (&held_ok)) begin
                  // Byte 3: the word goes to the register bus; SDA waits for the answer.
                  ctl_d.req      = 1'b1;
                  ctl_d.wait_rsp = 1'b1;
                  ctl_d.drive    = 1'b0;
                end else begin
                  ctl_d.drive = 1'b0;
                  ctl_d.lane  = '0;
                  ctl_d.ptr   = ctl_q.ptr + WORD_STEP;
                  data_err    = 1'b1;
                end
              end
            endcase
          end
        end
        ST_RX_ACK: begin
          par_clr    = 1'b1;
          ctl_d.bits = '0;
          if ((ctl_q.kind == BK_ADDR) && ctl_q.read) begin
            // Byte 0 of a read: snapshot the word; the address ACK holds SDA until it is there.
            ctl_d.state    = ST_TX;
            ctl_d.req      = 1'b1;
            ctl_d.wait_rsp = 1'b1;
          end else begin
            ctl_d.state = ST_RX;
            ctl_d.kind  = next_kind(ctl_q.kind);
            ctl_d.drive = 1'b0;
          end
        end
        ST_TX: begin
          if (ctl_q.bits == LAST_BIT) begin
            ctl_d.state = ST_TX_ACK;
            ctl_d.bits  = '0;
            ctl_d.acked = 1'b0;
            ctl_d.drive = 1'b0;
            ctl_d.lane  = ctl_q.lane + LANE_IDX_BITS'(1);
            if (ctl_q.lane == LAST_LANE) begin
              ctl_d.ptr = ctl_q.ptr + WORD_STEP;
            end
          end else begin
            ctl_d.drive = !tx_bit(snap_q, ctl_q.lane, ctl_q.bits);
          end
        end
        ST_TX_ACK: begin
          if (ctl_q.acked) begin
            ctl_d.state = ST_TX;
            ctl_d.bits  = '0;
            if (ctl_q.lane == '0) begin
              ctl_d.req      = 1'b1;
              ctl_d.wait_rsp = 1'b1;
            end else begin
              ctl_d.drive = !tx_bit(snap_q, ctl_q.lane, '0);
            end
          end else begin
            ctl_d.state = ST_HOLD;
          end
        end
        default: ;
      endcase
    end
  end

  trl_tmr_reg #(
      .WIDTH($bits(ctl_t))
  ) u_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctl_d),
      .q_o       (ctl_q),
      .mismatch_o(mm_ctl)
  );

  trl_tmr_reg #(
      .WIDTH(WDOG_BITS)
  ) u_wdog (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (wdog_d),
      .q_o       (wdog_q),
      .mismatch_o(mm_wdog)
  );

  // Error report registered in triplicate: a single upset must not fake a sticky error.
  trl_tmr_reg #(
      .WIDTH($bits(err_t))
  ) u_err (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (err_d),
      .q_o       (err_q),
      .mismatch_o(mm_err)
  );

  // ---------------------------------------------------------------- datapath (single copy)
  // SDA is refreshed from the voted drive bit every cycle, so an upset of this flop lasts one
  // cycle (2.5 ns, below the controller's 50 ns spike filter).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shift_q    <= '0;
      par_q      <= 1'b0;
      held_q     <= '0;
      held_par_q <= '0;
      snap_q     <= '0;
      sda_oe_q   <= 1'b0;
      mismatch_q <= 1'b0;
    end else begin
      sda_oe_q <= ctl_q.drive;
      if (shift_en) begin
        shift_q <= {shift_q[BYTE_BITS-2:0], sda};
      end
      if (par_clr) begin
        par_q <= 1'b0;
      end else if (shift_en) begin
        par_q <= par_q ^ sda;
      end
      for (int l = 0; l < HELD_BYTES; l++) begin
        if (held_en[l]) begin
          held_q[l]     <= shift_q;
          held_par_q[l] <= par_q;
        end
      end
      if (snap_en) begin
        snap_q <= snap_d;
      end
      mismatch_q <= mm_scl || mm_sda || mm_ctl || mm_wdog || mm_err || data_err;
    end
  end

  assign i2c_sda_oe_o  = sda_oe_q;

  // Little-endian: byte 0 in bits [7:0]; byte 3 is still in the shift register.
  assign bus.req_valid = ctl_q.req;
  assign bus.req_write = !ctl_q.read;
  assign bus.req_addr  = ctl_q.ptr;
  assign bus.req_wdata = {shift_q, held_q};

  assign err_valid_o   = err_q.valid;
  assign err_code_o    = err_q.code;
  assign err_addr_o    = err_q.addr;
  assign wdog_trip_o   = err_q.valid && err_q.trip;
  assign mismatch_o    = mismatch_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The refusal code is the register file's to record; the target answers NACK only.
  logic unused_rsp_err;
  assign unused_rsp_err = ^bus.rsp_err;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
