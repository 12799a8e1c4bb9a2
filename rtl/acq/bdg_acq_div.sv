// Sequential restoring divider, one quotient bit per clock
module bdg_acq_div #(
    parameter int N_W = 32,
    parameter int D_W = 32
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           start,
    input  logic [N_W-1:0] dividend,
    input  logic [D_W-1:0] divisor,
    output logic           done,
    output logic [N_W-1:0] quotient
);

  localparam int COUNT_W = $clog2(N_W + 1);

  logic [    D_W-1:0] denominator;
  // The remainder stays below the divisor, so its top bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      D_W:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      D_W:0] shifted;
  logic [COUNT_W-1:0] remaining;
  logic               fits;

  assign shifted = {remainder[D_W-1:0], quotient[N_W-1]};
  assign fits = shifted >= (D_W + 1)'(denominator);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      done      <= 1'b0;
    end else if (start) begin
      remaining <= COUNT_W'(N_W);
      done      <= 1'b0;
    end else if (remaining != '0) begin
      remaining <= remaining - 1'b1;
      done      <= remaining == COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      denominator <= divisor;
      remainder   <= '0;
      quotient    <= dividend;
    end else if (remaining != '0) begin
      remainder <= fits ? shifted - (D_W + 1)'(denominator) : shifted;
      quotient  <= {quotient[N_W-2:0], fits};
    end
  end

endmodule
