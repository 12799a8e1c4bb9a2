// Corner-turn RAM: four single-port banks of 16 lanes x MAX_FFT segment sums.
// The lanes write during the stream and the FFT feed reads during the FFT
// phase, so the two never meet on a bank.
module bdg_acq_turn #(
    parameter int MAX_LOG2 = 10,
    parameter int WORD_W   = 36
) (
    input  logic                              clk,
    input  logic [         3:0]               wr_en,
    input  logic [         3:0][MAX_LOG2+3:0] wr_addr,
    input  logic [         3:0][  WORD_W-1:0] wr_data,
    input  logic                              rd_en,
    input  logic [         1:0]               rd_bank,
    input  logic [MAX_LOG2+3:0]               rd_addr,
    output logic [  WORD_W-1:0]               rd_data
);

  localparam int BANK_DEPTH = 16 << MAX_LOG2;

  logic [3:0][WORD_W-1:0] bank_rdata;
  logic [1:0]             rd_bank_q;

  for (genvar b = 0; b < 4; b++) begin : g_bank
    logic bank_read;

    assign bank_read = rd_en && (rd_bank == 2'(b));

    bdg_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (wr_en[b] || bank_read),
        .we   (wr_en[b]),
        .addr (wr_en[b] ? wr_addr[b] : rd_addr),
        .wdata(wr_data[b]),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data = bank_rdata[rd_bank_q];

endmodule
