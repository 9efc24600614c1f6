// Context access: register file <-> trl_ctx for CTX_CMD, CTX_STATUS, STAGE_CRC and the windows.
// Reads are forwarded with one response each; writes are checked by trl_ctx in the request cycle
// and delivered when the register file commits them. trl_ctx also exposes the module state.
interface trl_ctx_acc_if;
  import trl_pkg::*;

  // request to a context address (0x0080..0x008F, 0x4000..0x7FFF), one cycle
  logic                     req_valid;
  logic                     req_write;
  logic [REG_ADDR_BITS-1:0] req_addr;
  logic [DATA_BITS-1:0]     req_wdata;
  // write check, combinational in the request cycle: ERR_NONE when trl_ctx takes the write
  logic [7:0]               wr_err;
  // the register file accepted that write (no refusal of its own, e.g. WRITE_BUSY), same cycle
  logic                     wr_accept;
  // commit of the accepted context write: one cycle, the cycle its pending entry commits
  logic                     wr_commit;
  logic [REG_ADDR_BITS-1:0] wr_addr;
  logic [DATA_BITS-1:0]     wr_data;
  // read response, within CTX_RSP_MAX cycles of a read request
  logic                     rsp_valid;
  logic                     rsp_ok;
  logic [7:0]               rsp_err;  // ERR_READ_RESERVED when !rsp_ok
  logic [DATA_BITS-1:0]     rsp_rdata;
  // voted module state and write permission
  logic [NUM_MODULES-1:0]   quarantined;
  logic [NUM_MODULES-1:0]   sel_staging;  // for MOD_STATE
  logic [NUM_MODULES-1:0]   align_ok;     // ALIGN_DELAY[m] writable: quarantined, no commit to m checking or armed

  modport regs(
      output req_valid,
      output req_write,
      output req_addr,
      output req_wdata,
      input wr_err,
      output wr_accept,
      output wr_commit,
      output wr_addr,
      output wr_data,
      input rsp_valid,
      input rsp_ok,
      input rsp_err,
      input rsp_rdata,
      input quarantined,
      input sel_staging,
      input align_ok
  );
  modport ctx(
      input req_valid,
      input req_write,
      input req_addr,
      input req_wdata,
      output wr_err,
      input wr_accept,
      input wr_commit,
      input wr_addr,
      input wr_data,
      output rsp_valid,
      output rsp_ok,
      output rsp_err,
      output rsp_rdata,
      output quarantined,
      output sel_staging,
      output align_ok
  );
endinterface
