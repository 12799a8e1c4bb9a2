// Sticky interrupt status with write-one-to-clear, enables and the registered
// interrupt output
module bdg_ctl_irq
  import bdg_pkg::*;
  import bdg_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [IRQ_BITS-1:0] events,
    input logic                status_wr,
    input logic                enable_wr,
    input logic [  WORD_W-1:0] wr_data,
    input logic [  WORD_W-1:0] wr_mask,

    output logic [IRQ_BITS-1:0] status,
    output logic [IRQ_BITS-1:0] enable,
    output logic                irq
);

  logic [IRQ_BITS-1:0] clear;

  assign clear = status_wr ? IRQ_BITS'(wr_data & wr_mask) : '0;

  // A set and a clear in the same clock leave the bit set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      enable <= '0;
      irq <= 1'b0;
    end else begin
      status <= (status & ~clear) | events;
      if (enable_wr) begin
        enable <= (enable & ~IRQ_BITS'(wr_mask)) | IRQ_BITS'(wr_data & wr_mask);
      end
      irq <= |(status & enable);
    end
  end

endmodule
