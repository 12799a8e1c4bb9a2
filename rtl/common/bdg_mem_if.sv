// Simple table access: request with valid/ready, response with valid
interface bdg_mem_if #(
    parameter int ADDR_W = 8,
    parameter int DATA_W = 32
);
  logic              req_valid;
  logic              req_ready;
  logic              req_write;
  logic [ADDR_W-1:0] req_addr;
  logic [DATA_W-1:0] req_wdata;
  logic              rsp_valid;
  logic [DATA_W-1:0] rsp_rdata;

  modport master(
      output req_valid, req_write, req_addr, req_wdata,
      input req_ready, rsp_valid, rsp_rdata
  );
  modport slave(
      input req_valid, req_write, req_addr, req_wdata,
      output req_ready, rsp_valid, rsp_rdata
  );
endinterface
