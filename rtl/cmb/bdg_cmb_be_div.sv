// Sequential divider for the delay detector: floor(2^15 num / den) for num at
// most den, one quotient bit per clock, clamped to 32,767 and zero when den is
// zero
module bdg_cmb_be_div #(
    parameter int D_W = 35
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           start,
    input  logic [D_W-1:0] num,
    input  logic [D_W-1:0] den,
    output logic           done,
    output logic [   14:0] quotient
);

  localparam int Q_W = 16;
  localparam int COUNT_W = $clog2(Q_W + 1);

  logic [      D_W:0] remainder;
  logic [    D_W-1:0] divisor;
  logic [    Q_W-1:0] bits;
  logic [COUNT_W-1:0] remaining;
  logic [      D_W:0] trial;
  logic               fits;

  assign trial = remainder - {1'b0, divisor};
  assign fits  = !trial[D_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      done      <= 1'b0;
    end else if (start) begin
      remaining <= COUNT_W'(Q_W);
      done      <= 1'b0;
    end else if (remaining != '0) begin
      remaining <= remaining - 1'b1;
      done      <= remaining == COUNT_W'(1);
    end else begin
      done <= 1'b0;
    end
  end

  // The first step only catches num = den; later steps double the remainder
  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= {1'b0, num};
      divisor   <= den;
      bits      <= '0;
    end else if (remaining != '0) begin
      bits <= {bits[Q_W-2:0], fits};
      if (fits) begin
        remainder <= {trial[D_W-1:0], 1'b0};
      end else begin
        remainder <= {remainder[D_W-1:0], 1'b0};
      end
    end
  end

  always_comb begin
    if (divisor == '0) begin
      quotient = '0;
    end else if (bits[Q_W-1]) begin
      quotient = '1;
    end else begin
      quotient = bits[14:0];
    end
  end

endmodule
