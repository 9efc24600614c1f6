// I2C line conditioning: the synchronizer wrapper, an optional sample delay and a spike filter
// that takes a new level only after SPIKE_SAMPLES consecutive samples of it. Out of reset the
// first level is taken the same way, with no edge.
module trl_i2c_filter
  import trl_pkg::*;
#(
    parameter int unsigned DELAY         = 0,  // samples of delay before the filter
    parameter int unsigned SPIKE_SAMPLES = 24
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  tmr_rst_t rst_tmr_ni,  // one per TMR copy
    input  logic     line_i,      // asynchronous, idle high
    output logic     level_o,     // filtered level (voted); 0 until the first level is taken
    output logic     edge_o,      // level_o toggles at the end of this cycle
    output logic     mismatch_o
);
  localparam int unsigned SYNC_STAGES = 2;  // flops of trl_sync2
  // Out of reset the synchronizer and the delay line show their reset value for this many
  // samples; the first level counts only the line's own samples after them.
  localparam int unsigned FILL_SAMPLES = SYNC_STAGES + DELAY;
  localparam int unsigned FIRST_LAST = FILL_SAMPLES + SPIKE_SAMPLES - 1;
  localparam int unsigned FILT_CNT_BITS = $clog2(FIRST_LAST + 1);
  localparam logic [FILT_CNT_BITS-1:0] LAST_COUNT = FILT_CNT_BITS'(SPIKE_SAMPLES - 1);
  localparam logic [FILT_CNT_BITS-1:0] FILL_COUNT = FILT_CNT_BITS'(FILL_SAMPLES);
  localparam logic [FILT_CNT_BITS-1:0] FIRST_COUNT = FILT_CNT_BITS'(FIRST_LAST);

  // has_level: the first level is taken. count, before it: the fill samples skipped (up to
  // FILL_SAMPLES), then FILL_SAMPLES plus the run of samples equal to level (the first level's
  // candidate); after it: consecutive samples so far that differ from level.
  typedef struct packed {
    logic                     has_level;
    logic                     level;
    logic [FILT_CNT_BITS-1:0] count;
  } filt_t;

  logic  synced;
  logic  delayed;
  logic  differs;
  filt_t filt_q;
  filt_t filt_d;

  trl_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (line_i),
      .q_o   (synced)
  );

  // The synchronizer and the delay line are single copies: an upset there is a one-sample spike,
  // which the filter drops.
  if (DELAY == 0) begin : g_no_delay
    assign delayed = synced;
  end else begin : g_delay
    logic [DELAY-1:0] delay_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        delay_q <= '1;
      end else begin
        delay_q <= DELAY'({delay_q, synced});
      end
    end
    assign delayed = delay_q[DELAY-1];
  end

  assign differs = delayed != filt_q.level;
  assign edge_o  = filt_q.has_level && differs && (filt_q.count == LAST_COUNT);

  always_comb begin
    filt_d = filt_q;
    if (!filt_q.has_level) begin
      if (filt_q.count < FILL_COUNT) begin
        filt_d.count = filt_q.count + FILT_CNT_BITS'(1);
      end else if (differs || (filt_q.count == FILL_COUNT)) begin
        // first sample of a run
        filt_d.level = delayed;
        filt_d.count = FILL_COUNT + FILT_CNT_BITS'(1);
      end else if (filt_q.count == FIRST_COUNT) begin
        filt_d.has_level = 1'b1;
        filt_d.count     = '0;
      end else begin
        filt_d.count = filt_q.count + FILT_CNT_BITS'(1);
      end
    end else begin
      if (!differs || edge_o) begin
        filt_d.count = '0;
      end else begin
        filt_d.count = filt_q.count + FILT_CNT_BITS'(1);
      end
      if (edge_o) begin
        filt_d.level = delayed;
      end
    end
  end

  // has_level, level and count triplicated: a single upset must neither fake an edge nor move a
  // real one.
  trl_tmr_reg #(
      .WIDTH      ($bits(filt_t)),
      .RESET_VALUE({1'b0, 1'b1, FILT_CNT_BITS'(0)})
  ) u_filt (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (filt_d),
      .q_o       (filt_q),
      .mismatch_o(mismatch_o)
  );

  // A line not yet known is low: SCL so seen makes no START or STOP.
  assign level_o = filt_q.has_level && filt_q.level;
endmodule
