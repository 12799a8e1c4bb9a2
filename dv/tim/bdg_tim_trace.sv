// Cycle trace of the timing unit, written with +TIM_TRACE=FILE
module bdg_tim_trace
  import bdg_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_fire,
    input logic                       in_desc_fire,
    input logic                       out_fire,
    input bdg_symbol_t                out_data,
    input logic                       out_desc_fire,
    input bdg_desc_t                  out_desc,
    input logic                       ontime_valid,
    input logic signed [SYMBOL_W-1:0] ontime_i,
    input logic signed [SYMBOL_W-1:0] ontime_q,
    input logic                       mid_valid,
    input logic signed [SYMBOL_W-1:0] mid_i,
    input logic signed [SYMBOL_W-1:0] mid_q,
    input logic                       error_valid,
    input logic signed [        35:0] error_ki,
    input logic signed [        35:0] error_kp,
    input logic                       period_take,
    input logic        [        34:0] period
);

  int    file;
  longint cycle;
  string path;

  initial begin
    file = 0;
    if ($value$plusargs("TIM_TRACE=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $error("bdg_tim_trace: cannot open %s", path);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;

    if (file != 0 && rst_n) begin
      if (in_fire) $fwrite(file, "%0d in\n", cycle);
      if (in_desc_fire) $fwrite(file, "%0d in_desc\n", cycle);
      if (ontime_valid) $fwrite(file, "%0d ontime %0d %0d\n", cycle, ontime_i, ontime_q);
      if (mid_valid) $fwrite(file, "%0d mid %0d %0d\n", cycle, mid_i, mid_q);
      if (error_valid) $fwrite(file, "%0d error %0d %0d\n", cycle, error_ki, error_kp);
      if (period_take) $fwrite(file, "%0d period %h\n", cycle, period);
      if (out_fire) $fwrite(file, "%0d out %0d %0d\n", cycle, out_data.i, out_data.q);
      if (out_desc_fire) $fwrite(file, "%0d out_desc %h\n", cycle, out_desc);
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule
