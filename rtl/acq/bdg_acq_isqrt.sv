// Sequential integer square root, two radicand bits per clock
module bdg_acq_isqrt #(
    parameter int IN_W = 36
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic [  IN_W-1:0] radicand,
    output logic              done,
    output logic [IN_W/2-1:0] root
);

  localparam int ROOT_W = IN_W / 2;
  localparam int REM_W = ROOT_W + 2;
  localparam int COUNT_W = $clog2(ROOT_W + 1);

  logic [   IN_W-1:0] bits;
  // The remainder stays below 2^ROOT_W before the last step, so its top bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  REM_W-1:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  REM_W-1:0] shifted;
  logic [  REM_W-1:0] trial;
  logic [COUNT_W-1:0] remaining;
  logic               fits;

  assign shifted = {remainder[REM_W-3:0], bits[IN_W-1:IN_W-2]};
  assign trial = {root, 2'b01};
  assign fits = shifted >= trial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      done      <= 1'b0;
    end else if (start) begin
      remaining <= COUNT_W'(ROOT_W);
      done      <= 1'b0;
    end else if (remaining != '0) begin
      remaining <= remaining - 1'b1;
      done      <= remaining == COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      bits      <= radicand;
      remainder <= '0;
      root      <= '0;
    end else if (remaining != '0) begin
      bits      <= bits << 2;
      remainder <= fits ? shifted - trial : shifted;
      root      <= {root[ROOT_W-2:0], fits};
    end
  end

endmodule
