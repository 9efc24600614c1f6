// Read pipeline of the register file: request snapshot, register select and the bus response.
// Single-copy datapath; its stage valid bits are triplicated in trl_regfile.
module trl_regfile_read
  import trl_pkg::*;
  import trl_regfile_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    // request, cycle 0
    input  logic                                                           req_valid_i,
    input  logic                                                           req_write_i,
    input  reg_sel_t                                                       req_sel_i,
    input  logic     [   ERR_FIELD_BITS-1:0]                               req_err_i,
    input  logic     [        DATA_BITS-1:0]                               health_rd_data_i,
    // stage valid bits of trl_regfile (stage A holds a request, stage B its selected data)
    input  logic                                                           stage_a_valid_i,
    input  logic                                                           stage_b_valid_i,
    // context read answer, in the cycle it leaves the wait
    input  logic                                                           ctx_done_i,
    input  logic                                                           ctx_refused_i,
    input  logic     [   ERR_FIELD_BITS-1:0]                               ctx_err_i,
    input  logic     [        DATA_BITS-1:0]                               ctx_rdata_i,
    // values in force
    input  logic                                                           ctrl_i,
    input  logic     [          BC_BITS-1:0]                               orbit_len_i,
    input  logic     [          BC_BITS-1:0]                               bcr_value_i,
    input  logic     [   TRAIN_LEN_BITS-1:0]                               train_len_i,
    input  logic     [    ERR_CODE_BITS-1:0]                               err_code_i,
    input  logic                                                           locked_i,
    input  logic     [      NUM_MODULES-1:0]                               quarantined_i,
    input  logic     [      NUM_MODULES-1:0]                               sel_staging_i,
    input  logic     [TEST_PATTERN_REGS-1:0][   TP_BITS-1:0]               test_pattern_i,
    input  logic     [      NUM_MODULES-1:0][ALIGN_BITS-1:0]               align_delay_i,
    input  logic     [      NUM_MODULES-1:0][SHIFT_BITS-1:0]               shift_in_i,
    input  logic     [      NUM_MODULES-1:0][ NUM_CELLS-1:0][CAL_BITS-1:0] cal_i,
    // response, valid the cycle after stage_b_valid_i or ctx_done_i
    output logic                                                           rsp_ok_o,
    output logic     [   ERR_FIELD_BITS-1:0]                               rsp_err_o,
    output logic     [        DATA_BITS-1:0]                               rsp_rdata_o
);
  localparam int unsigned TP_IDX_BITS = $clog2(TEST_PATTERN_REGS);
  localparam int unsigned CAL_GAP_BITS = CAL_GAIN_LSB - PED_BITS;  // zero bits between the fields
  localparam int unsigned ERR_GAP_BITS = DATA_BITS - REG_ADDR_BITS - ERR_FIELD_BITS;
  localparam int unsigned MOD_STATE_STAGING_LSB = 16;
  localparam logic [DATA_BITS-1:0] BUILD_VALUE = {
    16'(LINK_BITS), 4'(0), 4'(NUM_LANES), 8'(NUM_MODULES)
  };

  // Cycle 0 decides and samples the health data, cycle 1 selects per module (CAL) and among the
  // small registers, cycle 2 selects the module; the response is valid in cycle 3. Context reads
  // leave the pipeline and re-enter it at its last stage.
  typedef struct packed {
    logic                      write;
    reg_sel_t                  sel;
    logic [ERR_FIELD_BITS-1:0] err;
    logic [DATA_BITS-1:0]      data;   // health read data in stage A, selected data in stage B
  } rd_stage_t;

  rd_stage_t                                 stage_a_q;
  rd_stage_t                                 stage_b_q;
  rd_stage_t                                 stage_b_d;
  logic      [NUM_MODULES-1:0][CAL_BITS-1:0] cal_row_q;
  logic      [NUM_MODULES-1:0][CAL_BITS-1:0] cal_row_d;
  logic      [   CAL_BITS-1:0]               cal_word;
  logic      [  DATA_BITS-1:0]               rdata_d;

  // Stage A.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_a_q <= '0;
    end else if (req_valid_i) begin
      stage_a_q.write <= req_write_i;
      stage_a_q.sel   <= req_sel_i;
      stage_a_q.err   <= req_err_i;
      stage_a_q.data  <= health_rd_data_i;
    end
  end

  // Stage B: 48-to-1 CAL select per module, and the small registers.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      cal_row_d[m] = '0;
      for (int unsigned c = 0; c < NUM_CELLS; c++) begin
        if (stage_a_q.sel.index == CELL_IDX_BITS'(c)) begin
          cal_row_d[m] = cal_i[m][c];
        end
      end
    end
  end

  always_comb begin
    stage_b_d      = stage_a_q;
    stage_b_d.data = '0;
    unique case (stage_a_q.sel.kind)
      RK_ID:                    stage_b_d.data = ID_VALUE;
      RK_BUILD:                 stage_b_d.data = BUILD_VALUE;
      RK_CTRL:                  stage_b_d.data = DATA_BITS'(ctrl_i);
      RK_ORBIT_LEN:             stage_b_d.data = DATA_BITS'(orbit_len_i);
      RK_BCR_VALUE:             stage_b_d.data = DATA_BITS'(bcr_value_i);
      RK_TRAIN_LEN:             stage_b_d.data = DATA_BITS'(train_len_i);
      RK_ERR_CODE: begin
        stage_b_d.data = {
          err_code_i[ERR_CODE_BITS-1-:REG_ADDR_BITS],
          ERR_GAP_BITS'(0),
          err_code_i[ERR_FIELD_BITS-1:0]
        };
      end
      RK_FC_STATUS:             stage_b_d.data = DATA_BITS'(locked_i);
      RK_MOD_STATE: begin
        stage_b_d.data = (DATA_BITS'(sel_staging_i) << MOD_STATE_STAGING_LSB) | DATA_BITS'(quarantined_i);
      end
      RK_TEST_PATTERN: begin
        stage_b_d.data = DATA_BITS'(test_pattern_i[stage_a_q.sel.index[TP_IDX_BITS-1:0]]);
      end
      RK_ALIGN_DELAY: begin
        stage_b_d.data = DATA_BITS'(align_delay_i[stage_a_q.sel.mod_idx[MODULE_IDX_BITS-1:0]]);
      end
      RK_SHIFT_IN: begin
        stage_b_d.data = DATA_BITS'(shift_in_i[stage_a_q.sel.mod_idx[MODULE_IDX_BITS-1:0]]);
      end
      RK_ERR_STATUS, RK_HEALTH: stage_b_d.data = stage_a_q.data;
      RK_WDOG_LAST:             stage_b_d.data = stage_a_q.data;
      default:                  stage_b_d.data = '0;  // reserved, CAL, context
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_b_q <= '0;
      cal_row_q <= '0;
    end else if (stage_a_valid_i) begin
      stage_b_q <= stage_b_d;
      cal_row_q <= cal_row_d;
    end
  end

  // Stage C: module select and response.
  assign cal_word = cal_row_q[stage_b_q.sel.mod_idx[MODULE_IDX_BITS-1:0]];

  always_comb begin
    rdata_d = stage_b_q.data;
    if (stage_b_q.sel.kind == RK_CAL) begin
      rdata_d = DATA_BITS'({
        cal_word[CAL_BITS-1-:GAIN_BITS], CAL_GAP_BITS'(0), cal_word[PED_BITS-1:0]
      });
    end
    if (stage_b_q.write || (stage_b_q.err != ERR_NONE)) begin
      rdata_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_ok_o    <= 1'b0;
      rsp_err_o   <= '0;
      rsp_rdata_o <= '0;
    end else if (ctx_done_i) begin
      rsp_ok_o    <= !ctx_refused_i;
      rsp_err_o   <= ctx_refused_i ? ctx_err_i : ERR_NONE;
      rsp_rdata_o <= ctx_refused_i ? '0 : ctx_rdata_i;
    end else if (stage_b_valid_i) begin
      rsp_ok_o    <= stage_b_q.err == ERR_NONE;
      rsp_err_o   <= stage_b_q.err;
      rsp_rdata_o <= rdata_d;
    end
  end
endmodule
