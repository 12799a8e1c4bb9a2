// Combiner window reports waiting for their status records, oldest first. The
// head is the RAM's read register, refilled in the clock of a pop.
module bdg_out_cmb
  import bdg_pkg::*;
#(
    parameter int DEPTH = 32
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           bdg_cmb_rec_if.dst                       cmb_rec,
    input  logic                                    pop,
    output logic                                    head_valid,
    output logic              [     BURST_ID_W-1:0] head_burst_id,
    output bdg_cmb_rec_t                            head_rec,
    output logic              [$clog2(DEPTH+1)-1:0] stored
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int REPORT_W = BURST_ID_W + $bits(bdg_cmb_rec_t);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  // Pointers wrap on their own
  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $fatal(1, "bdg_out_cmb: DEPTH %0d is not a power of two", DEPTH);
  end

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic rd_en;
  logic [REPORT_W-1:0] head;

  assign rd_en = (stored != '0) && (!head_valid || pop);

  bdg_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(REPORT_W)
  ) u_queue (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr),
      .rd_data(head),
      .wr_en  (cmb_rec.valid),
      .wr_addr(wr_ptr),
      .wr_data({cmb_rec.burst_id, cmb_rec.rec})
  );

  assign {head_burst_id, head_rec} = head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      stored <= '0;
      head_valid <= 1'b0;
    end else begin
      if (cmb_rec.valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (rd_en) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(cmb_rec.valid) - COUNT_W'(rd_en);
      if (rd_en) begin
        head_valid <= 1'b1;
      end else if (pop) begin
        head_valid <= 1'b0;
      end
    end
  end

endmodule
