// Context access: register file -> trl_ctx for CTX_CMD, CTX_STATUS, STAGE_CRC and the context
// windows; trl_ctx answers like a register-bus slave and exposes the module state.
interface trl_ctx_acc_if;
  import trl_pkg::*;

  logic                     req_valid;
  logic                     req_write;
  logic [REG_ADDR_BITS-1:0] req_addr;
  logic [DATA_BITS-1:0]     req_wdata;
  logic                     rsp_valid;
  logic                     rsp_ok;
  logic [7:0]               rsp_err;
  logic [DATA_BITS-1:0]     rsp_rdata;
  logic [NUM_MODULES-1:0]   quarantined;  // voted module state, for the ALIGN_DELAY write check
  logic [NUM_MODULES-1:0]   sel_staging;  // voted, for MOD_STATE

  modport regs(
      output req_valid,
      output req_write,
      output req_addr,
      output req_wdata,
      input rsp_valid,
      input rsp_ok,
      input rsp_err,
      input rsp_rdata,
      input quarantined,
      input sel_staging
  );
  modport ctx(
      input req_valid,
      input req_write,
      input req_addr,
      input req_wdata,
      output rsp_valid,
      output rsp_ok,
      output rsp_err,
      output rsp_rdata,
      output quarantined,
      output sel_staging
  );
endinterface
