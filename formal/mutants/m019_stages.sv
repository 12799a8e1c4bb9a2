// Every FFT stage of the shipped unit side by side, each with inputs of its own
module bdg_acq_fft_stages_eq #(
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W   = 18
) (
    input  logic                              clk,
    input  logic [MAX_LOG2-1:0]               rst_n,
    input  logic [MAX_LOG2-1:0]               en,
    input  logic [MAX_LOG2-1:0]               start,
    input  logic [MAX_LOG2-1:0][MAX_LOG2-1:0] start_pos,
    input  logic [MAX_LOG2-1:0][         3:0] fft_log2,
    input  logic [MAX_LOG2-1:0][2*RAIL_W-1:0] din,
    output logic [MAX_LOG2-1:0][2*RAIL_W-1:0] dout
);

  for (genvar s = 0; s < MAX_LOG2; s++) begin : g_stage
    bdg_acq_fft_stage #(
        .STAGE   (s),
        .MAX_LOG2(MAX_LOG2),
        .RAIL_W  (RAIL_W)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n[s]),
        .en       (en[s]),
        .start    (start[s]),
        .start_pos(start_pos[s]),
        .fft_log2 (fft_log2[s]),
        .din      (din[s]),
        .dout     (dout[s])
    );
  end

endmodule
