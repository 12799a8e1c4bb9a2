// Window event delay checker
module bdg_cmb_events_chk
  import bdg_pkg::*;
(
    input logic clk,
    input logic rx_rst_n,
    input logic start_in,
    input logic start_out
);

  localparam int SLOTS = 2;

  logic [2:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rx_rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 3'(start_in) - 3'(start_out);
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rx_rst_n);

  // Settings queue depth
  a_slots :
  assert property (in_flight <= 3'(SLOTS))
  else $error("cmb: more starts in the line than settings slots");
  a_start_order :
  assert property (start_out |-> in_flight != '0)
  else $error("cmb: delayed start without a queued start");

endmodule
