// Cycle trace of a lone interpolator, written with +FARROW_TRACE=FILE
module bdg_tim_farrow_trace
  import bdg_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       out_valid,
    input logic signed [SYMBOL_W-1:0] out_i,
    input logic signed [SYMBOL_W-1:0] out_q
);

  int    file;
  longint cycle;
  string path;

  initial begin
    file = 0;
    if ($value$plusargs("FARROW_TRACE=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $error("bdg_tim_farrow_trace: cannot open %s", path);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (file != 0 && rst_n && out_valid) $fwrite(file, "%0d out %0d %0d\n", cycle, out_i, out_q);
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule
