// Assertions of trl_i2c_target, bound to it: START and STOP after the SDA hold, SDA slots and
// timing, one request per word, the register-bus wait, the watchdog release. The bind gives the
// control state as flags.
module trl_i2c_target_sva
  import trl_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     i2c_sda_oe_i,
    input logic                     drive_q_i,
    input logic                     drive_d_i,
    input logic                     in_rx_ack_i,   // ctl state ST_RX_ACK
    input logic                     in_tx_i,       // ST_TX
    input logic                     in_idle_i,     // ST_IDLE
    input logic                     in_quiet_i,    // ST_IDLE, ST_IGNORE or ST_HOLD
    input logic                     req_i,
    input logic                     wait_rsp_i,
    input logic                     read_i,
    input logic                     kind_data_i,   // the byte is a data byte
    input logic                     lane_last_i,   // byte 3 of the word
    input logic                     lane_zero_i,
    input logic                     bits_zero_i,
    input logic [REG_ADDR_BITS-1:0] ptr_i,
    input logic                     scl_i,
    input logic                     sda_i,         // filtered levels
    input logic                     sda_edge_i,
    input logic                     scl_fall_i,
    input logic                     scl_edge_i,
    input logic                     start_cond_i,
    input logic                     stop_cond_i,
    input logic                     trip_i,
    input logic                     rsp_now_i,
    input logic                     rsp_lost_i,
    input logic                     wdog_trip_i,
    input logic [              7:0] err_code_i
);
  localparam logic [REG_ADDR_BITS-1:0] WORD_STEP = REG_ADDR_BITS'(DATA_BITS / 8);
  localparam int unsigned COND_HOLD = 48;  // cycles of SCL high after a START or STOP edge
  localparam int unsigned AGE_MAX = 2 * COND_HOLD;

  // The last SDA edge (Interface specification, Slow control): whether it came with SCL high and
  // not falling, its direction, the cycles since, an SCL fall since, and a condition taken since.
  logic        edge_high;
  logic        cond;
  logic        last_high_q;
  logic        last_fell_q;
  int unsigned last_age_q;  // saturating at AGE_MAX
  logic        fall_since_q;
  logic        cond_since_q;
  logic        cond_open;  // the last edge still waits to be START or STOP

  assign edge_high = sda_edge_i && scl_i && !scl_fall_i;
  assign cond = start_cond_i || stop_cond_i;
  assign cond_open = last_high_q && !fall_since_q && !cond_since_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_high_q  <= 1'b0;
      last_fell_q  <= 1'b0;
      last_age_q   <= AGE_MAX;
      fall_since_q <= 1'b0;
      cond_since_q <= 1'b0;
    end else if (sda_edge_i) begin
      last_high_q  <= edge_high;
      last_fell_q  <= sda_i;
      last_age_q   <= 1;
      fall_since_q <= 1'b0;
      cond_since_q <= 1'b0;
    end else begin
      if (last_age_q < AGE_MAX) last_age_q <= last_age_q + 1;
      if (scl_fall_i) fall_since_q <= 1'b1;
      if (cond) cond_since_q <= 1'b1;
    end
  end

  // A condition only for an SDA edge seen with SCL high, on the COND_HOLD-th cycle of SCL high after it
  // (an SCL fall in that cycle ends the hold too late), or at once on a second SDA edge; never
  // after an SCL fall in the window, and once.
  a_cond_after_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cond |-> cond_open && ((last_age_q == COND_HOLD) || edge_high));
  a_cond_on_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cond_open && (last_age_q == COND_HOLD) |-> cond);
  a_cond_on_second_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cond_open && (last_age_q < COND_HOLD) && edge_high |-> cond);
  a_start_on_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cond |-> start_cond_i == last_fell_q && stop_cond_i == !last_fell_q);

  // Internal signals only: tests may force bus.req_* while the target is idle.
  // SDA is pulled only in the ACK slot of a received byte and in the bits of a read byte.
  a_sda_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_q_i |-> in_rx_ack_i || in_tx_i);
  a_sda_from_drive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> i2c_sda_oe_i == $past(
      drive_q_i
  ));
  // SDA changes only while SCL is low, except the release at a watchdog trip.
  a_sda_scl_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (drive_d_i != drive_q_i) |-> scl_fall_i || !scl_i || trip_i);
  // One request per byte 3 of a write and per byte 0 of a read, never while one is outstanding.
  a_req_starts_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> wait_rsp_i && $past(
      !wait_rsp_i
  ));
  a_wait_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_rsp_i && $past(
      !wait_rsp_i
  ) |-> req_i);
  a_req_write_byte3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i && !read_i |-> in_rx_ack_i && kind_data_i && lane_last_i);
  a_req_read_byte0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i && read_i |-> in_tx_i && lane_zero_i && bits_zero_i);
  a_write_rsp_next_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_rsp_i && !read_i && (rsp_now_i || rsp_lost_i) |=> lane_zero_i
          && (ptr_i == $past(
      ptr_i
  ) + WORD_STEP));
  // The filter keeps SCL still while a request is outstanding, and the register bus answers
  // within REG_RSP_MAX cycles.
  a_wait_no_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_rsp_i |-> !scl_edge_i && !start_cond_i && !stop_cond_i);
  a_rsp_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_lost_i);
  a_trip_releases :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trip_i |=> in_idle_i && !drive_q_i && wdog_trip_i && (err_code_i == ERR_I2C_TIMEOUT));
  a_quiet_outside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_quiet_i |-> !drive_q_i && !req_i && !wait_rsp_i);
endmodule
