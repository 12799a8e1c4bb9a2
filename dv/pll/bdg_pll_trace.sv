// Value-change trace of the carrier unit's outputs and NCO state
module bdg_pll_trace
  import bdg_pkg::*;
  import bdg_pll_pkg::*;
#(
    parameter int OUT_W  = 1,
    parameter int DESC_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Handshakes and data leaving the unit
    input logic                  in_ready,
    input logic                  in_desc_ready,
    input logic                  hdr_ready,
    input logic                  out_valid,
    input logic [     OUT_W-1:0] out_data,
    input logic [BURST_ID_W-1:0] out_burst_id,
    input logic                  out_desc_valid,
    input logic [    DESC_W-1:0] out_desc,

    // NCO state
    input logic [    ACC_W-1:0] theta,
    input logic [    ACC_W-1:0] freq,
    input logic [    ACC_W-1:0] rate,
    input logic [QUARTER_W-1:0] nco_quarters
);

  int file;
  logic seen_reset;
  longint cycle;
  string line;
  string last_line;

  initial begin
    string path;
    file = 0;
    seen_reset = 1'b0;
    cycle = 0;
    if ($value$plusargs("pll_trace=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "bdg_pll_trace: cannot open %s", path);
    end
  end

  // One line for every clock whose values differ from the clock before. The
  // trace starts at the first reset, because register start values are random.
  always @(posedge clk) begin
    if (!rst_n) seen_reset = 1'b1;
    if (file != 0 && seen_reset) begin
      line = $sformatf(
          "%0b %0b %0b %0b %0b %0b | %h | %h | %h | %h %h %h %h",
          rst_n,
          in_ready,
          in_desc_ready,
          hdr_ready,
          out_valid,
          out_desc_valid,
          out_burst_id,
          out_data,
          out_desc,
          theta,
          freq,
          rate,
          nco_quarters
      );
      if (line != last_line) $fdisplay(file, "%0d %s", cycle, line);
      last_line = line;
      cycle++;
    end
  end

  final begin
    if (file != 0) begin
      $fdisplay(file, "end %0d", cycle);
      $fclose(file);
    end
  end

endmodule
