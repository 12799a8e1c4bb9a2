// Ring settings to the DMA and its pointers and error report back
interface bdg_dma_ctl_if #(
    parameter int ADDR_W = 40
);
  import bdg_pkg::*;

  // From control
  logic                                      enable;
  logic      [       1:0][       ADDR_W-1:0] base;
  logic      [       1:0][RING_OFFSET_W-1:0] size;
  logic      [       1:0][RING_OFFSET_W-1:0] tail;
  logic                                      reset_req;

  // From the DMA
  logic      [       1:0][RING_OFFSET_W-1:0] head;
  logic                                      reset_done;
  logic                                      halted;
  logic                                      err_valid;
  bdg_ring_e                                 err_ring;
  logic      [       1:0]                    err_resp;
  logic      [ADDR_W-1:0]                    err_addr;
  logic      [       1:0]                    rec_written;

  modport ctl(
      output enable, base, size, tail, reset_req,
      input head, reset_done, halted, err_valid, err_ring, err_resp, err_addr, rec_written
  );
  modport dma(
      input enable, base, size, tail, reset_req,
      output head, reset_done, halted, err_valid, err_ring, err_resp, err_addr, rec_written
  );
endinterface
