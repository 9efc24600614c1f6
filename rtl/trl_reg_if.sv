// Register bus: the I2C bus engine (or a test's backdoor) to the register file. One request at a
// time; each request gets exactly one response, rsp_valid within REG_RSP_MAX cycles.
interface trl_reg_if;
  import trl_pkg::*;

  logic                     req_valid;
  logic                     req_write;
  logic [REG_ADDR_BITS-1:0] req_addr;  // byte address, word aligned
  logic [DATA_BITS-1:0]     req_wdata;
  logic                     rsp_valid;
  logic                     rsp_ok;    // write accepted (ACK) / read of a defined address
  logic [7:0]               rsp_err;   // err_code_e when !rsp_ok
  logic [DATA_BITS-1:0]     rsp_rdata;

  modport master(
      output req_valid,
      output req_write,
      output req_addr,
      output req_wdata,
      input rsp_valid,
      input rsp_ok,
      input rsp_err,
      input rsp_rdata
  );
  modport slave(
      input req_valid,
      input req_write,
      input req_addr,
      input req_wdata,
      output rsp_valid,
      output rsp_ok,
      output rsp_err,
      output rsp_rdata
  );
endinterface
