// Bridge from register accesses to the decoder's code table port. One request
// is raised at a time and held until the decoder takes it; a read then waits
// for the decoder's response. A read left without its response by a receive
// reset is finished with an error so the register port never hangs.
module bdg_ctl_code
  import bdg_pkg::*;
  import bdg_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rx_rst_n,

    input  logic                   wr_req,
    input  logic [CODE_ADDR_W-1:0] wr_index,
    input  logic [     WORD_W-1:0] wr_data,
    output logic                   wr_done,

    input  logic                   rd_req,
    input  logic [CODE_ADDR_W-1:0] rd_index,
    output logic                   rd_done,
    output logic [     WORD_W-1:0] rd_data,
    output logic                   rd_err,

    bdg_mem_if.master code
);

  logic                        req_valid;
  logic                        req_write;
  logic      [CODE_ADDR_W-1:0] req_addr;
  bdg_circ_t                   req_circ;
  logic                        read_pending;
  logic                        req_take;
  logic                        issue_write;
  logic                        issue_read;
  bdg_circ_t                   wr_circ;
  bdg_circ_t                   rsp_circ;

  assign wr_circ.shift_mod = wr_data[CIRC_SHIFT_MOD+:SHIFT_MOD_W];
  assign wr_circ.shift_div = wr_data[CIRC_SHIFT_DIV+:SHIFT_DIV_W];
  assign wr_circ.col = wr_data[CIRC_COL+:COLS_W];
  assign wr_circ.layer_end = wr_data[CIRC_LAYER_END];

  // Writes go first when both wait
  assign issue_write = wr_req && !req_valid && !read_pending && rx_rst_n;
  assign issue_read = rd_req && !issue_write && !req_valid && !read_pending && rx_rst_n;
  assign req_take = req_valid && code.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_write <= 1'b0;
      read_pending <= 1'b0;
    end else begin
      if (issue_write || issue_read) begin
        req_valid <= 1'b1;
        req_write <= issue_write;
      end else if (req_take) begin
        req_valid <= 1'b0;
      end

      if (req_take && !req_write) begin
        read_pending <= 1'b1;
      end else if (rd_done) begin
        read_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_write) begin
      req_addr <= wr_index;
      req_circ <= wr_circ;
    end else if (issue_read) begin
      req_addr <= rd_index;
      req_circ <= '0;
    end
  end

  assign code.req_valid = req_valid;
  assign code.req_write = req_write;
  assign code.req_addr = req_addr;
  assign code.req_wdata = req_circ;

  assign wr_done = req_take && req_write;

  // Read response
  assign rd_done = read_pending && (code.rsp_valid || !rx_rst_n);
  assign rd_err = !code.rsp_valid;
  assign rsp_circ = code.rsp_rdata;

  always_comb begin
    rd_data = '0;
    rd_data[CIRC_SHIFT_MOD+:SHIFT_MOD_W] = rsp_circ.shift_mod;
    rd_data[CIRC_SHIFT_DIV+:SHIFT_DIV_W] = rsp_circ.shift_div;
    rd_data[CIRC_COL+:COLS_W] = rsp_circ.col;
    rd_data[CIRC_LAYER_END] = rsp_circ.layer_end;
  end

endmodule
