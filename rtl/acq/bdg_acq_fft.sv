// Streaming radix-2^2 SDF FFT, one point per enable, sizes 64 to 2^MAX_LOG2
// chosen at run time. Stages past the run-time size pass data through, so
// the register latency is fixed and only the delay lines change with N. The
// output is in bit-reversed order and out_valid marks points of the current
// run, which starts at start (a pulse while en is low).
module bdg_acq_fft #(
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W   = 18,
    parameter int COUNT_W  = MAX_LOG2 + 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                en,
    input  logic                start,
    input  logic [         3:0] fft_log2,
    input  logic [2*RAIL_W-1:0] din,
    output logic                out_valid,
    output logic [2*RAIL_W-1:0] dout,
    output logic [ COUNT_W-1:0] latency
);

  localparam int TWIDDLE_LATENCY = 5;
  localparam int TWIDDLES = (MAX_LOG2 - 1) / 2;
  localparam int REG_LATENCY = MAX_LOG2 + TWIDDLE_LATENCY * TWIDDLES;

  logic [  MAX_LOG2:0] size;
  logic [ COUNT_W-1:0] count;
  logic [2*RAIL_W-1:0] stage_in [MAX_LOG2+1];
  logic [2*RAIL_W-1:0] stage_out[  MAX_LOG2];

  assign size = (MAX_LOG2 + 1)'(1) << fft_log2;
  assign latency = COUNT_W'(size) - COUNT_W'(1) + COUNT_W'(REG_LATENCY);
  assign stage_in[0] = din;

  for (genvar s = 0; s < MAX_LOG2; s++) begin : g_stage
    localparam int STAGE_REGS = s + TWIDDLE_LATENCY * (s / 2);
    logic [  MAX_LOG2:0] lead;
    logic [MAX_LOG2-1:0] start_pos;

    // Position of the first point at this stage's input, modulo 2^MAX_LOG2
    assign lead = size - (size >> s);
    assign start_pos = MAX_LOG2'(-(lead + (MAX_LOG2 + 1)'(STAGE_REGS)));

    bdg_acq_fft_stage #(
        .STAGE   (s),
        .MAX_LOG2(MAX_LOG2),
        .RAIL_W  (RAIL_W)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .en       (en),
        .start    (start),
        .start_pos(start_pos),
        .fft_log2 (fft_log2),
        .din      (stage_in[s]),
        .dout     (stage_out[s])
    );

    if ((s % 2 == 1) && (s <= MAX_LOG2 - 2)) begin : g_twiddle
      logic [  MAX_LOG2:0] tw_lead;
      logic [MAX_LOG2-1:0] tw_start_pos;

      assign tw_lead = size - (size >> (s + 1));
      // The twiddle counts two points ahead of its input
      assign tw_start_pos = MAX_LOG2'(-(tw_lead + (MAX_LOG2 + 1)'(STAGE_REGS - 1)));

      bdg_acq_twiddle #(
          .STAGE   (s),
          .MAX_LOG2(MAX_LOG2),
          .RAIL_W  (RAIL_W)
      ) u_twiddle (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (en),
          .start    (start),
          .start_pos(tw_start_pos),
          .fft_log2 (fft_log2),
          .din      (stage_out[s]),
          .dout     (stage_in[s+1])
      );
    end else begin : g_direct
      assign stage_in[s+1] = stage_out[s];
    end
  end

  assign dout = stage_in[MAX_LOG2];

  // Output qualification
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count     <= '0;
      out_valid <= 1'b0;
    end else if (start) begin
      count     <= '0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= en && (count >= latency - COUNT_W'(1));
      if (en) begin
        count <= count + 1'b1;
      end
    end
  end

endmodule
