// Run-time length delay line for one FFT stage
module bdg_acq_delay #(
    parameter int MAX_DEPTH = 512,
    parameter int WIDTH = 36,
    parameter int DEPTH_W = $clog2(MAX_DEPTH) + 1
) (
    input  logic               clk,
    // The reset and restart only move the RAM pointer
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               rst_n,
    input  logic               restart,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               en,
    input  logic [DEPTH_W-1:0] depth,
    input  logic [  WIDTH-1:0] din,
    output logic [  WIDTH-1:0] dout
);

  localparam int PTR_W = (MAX_DEPTH > 1) ? $clog2(MAX_DEPTH) : 1;
  localparam bit USE_RAM = (MAX_DEPTH * WIDTH) > 4096;

  if (USE_RAM) begin : g_ram
    logic [  PTR_W-1:0] wr_ptr;
    logic [  PTR_W-1:0] next_ptr;
    logic [DEPTH_W-1:0] wr_ptr_ext;

    assign wr_ptr_ext = DEPTH_W'(wr_ptr);
    assign next_ptr   = (wr_ptr_ext + 1'b1 >= depth) ? '0 : wr_ptr + 1'b1;

    // Restart at every run, because a pointer left past a shorter depth by the
    // previous job would skew the first block of the next one
    always_ff @(posedge clk) begin
      if (!rst_n || restart) begin
        wr_ptr <= '0;
      end else if (en) begin
        wr_ptr <= next_ptr;
      end
    end

    // Reading one slot ahead hides the RAM latency, so depth must be at least 2
    bdg_ram_1r1w #(
        .DEPTH(MAX_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (en),
        .rd_addr(next_ptr),
        .rd_data(dout),
        .wr_en  (en),
        .wr_addr(wr_ptr),
        .wr_data(din)
    );
  end else begin : g_flops
    // A shift register tapped at the run-time depth. The tap only moves with
    // the FFT size, so no pointer decodes the write or steers the read.
    localparam logic [PTR_W:0] TAPS = (PTR_W + 1)'(MAX_DEPTH);

    logic [WIDTH-1:0] line[MAX_DEPTH];
    logic [PTR_W-1:0] tap;

    // The tap of a one-slot line still has one bit, so a tap past the line
    // reads its last slot
    assign tap  = (depth == '0) ? '0 : PTR_W'(depth - 1'b1);
    assign dout = ({1'b0, tap} < TAPS) ? line[tap] : line[MAX_DEPTH-1];

    always_ff @(posedge clk) begin
      if (en) begin
        line[0] <= din;
        for (int i = 1; i < MAX_DEPTH; i++) begin
          line[i] <= line[i-1];
        end
      end
    end
  end

endmodule
