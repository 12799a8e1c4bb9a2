// Synchronizer wrapper for an asynchronous level input
module bdg_sync #(
    parameter int STAGES = 3
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

  logic [STAGES-1:0] chain;

  // Fewer than two flops give no settling time
  if (STAGES < 2) begin : g_stages_check
    $fatal(1, "bdg_sync: STAGES %0d is below 2", STAGES);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], d};
    end
  end

  assign q = chain[STAGES-1];

endmodule
