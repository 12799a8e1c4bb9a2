// Sixty-four sign-add correlation lanes. A 32-entry shift register carries
// the preamble bit, segment index and segment-close flag of the last 32
// symbols, so lane 2i + parity reads entry i for the sample in hand. Lanes
// that close a segment in the same clock are 2L apart, so each bank of 16
// lanes sees at most one close per clock. The last segment of every lane is
// written after the stream by a 16-clock drain. In PM mode an entry is a
// chip, and the pattern is the symbol's bit flipped on every odd chip.
module bdg_acq_lanes
  import bdg_pkg::*;
#(
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W   = 18
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   pass_start,
    input  logic                                   pm_mode,
    input  logic        [       4:0]               sc_cycles,
    input  logic        [      23:0]               pre_poly,
    input  logic        [      23:0]               pre_seed,
    input  logic        [      13:0]               preamble_len,
    input  logic        [       6:0]               seg_len,
    input  logic        [MAX_LOG2:0]               seg_count,
    input  logic                                   in_valid,
    input  bdg_sample_t                            in_sample,
    input  logic                                   drain,
    output logic        [       3:0]               bank_we,
    output logic        [       3:0][MAX_LOG2+3:0] bank_addr,
    output logic        [       3:0][2*RAIL_W-1:0] bank_wdata,
    output logic                                   busy,
    output logic        [       3:0][        15:0] close_vector
);

  localparam int SYMBOLS = LANES / 2;
  localparam int ACC_W = RAIL_W + 1;
  localparam int SEG_W = MAX_LOG2;
  localparam int BANK_COUNT = 4;
  localparam int BANK_LANES = 16;
  localparam logic signed [ACC_W-1:0] RAIL_MAX = ACC_W'((1 << (RAIL_W - 1)) - 1);

  typedef struct packed {
    logic             valid;
    logic             negate;
    logic             close;
    logic [SEG_W-1:0] segment;
  } symbol_t;

  // Symbol generator, one entry per chip in PM mode
  logic    [     23:0] lfsr;
  logic    [     13:0] symbol_count;
  logic    [      5:0] chip;
  logic                symbol_end;
  logic    [      6:0] seg_pos;
  logic    [SEG_W-1:0] segment;
  logic                parity;
  symbol_t             next_symbol;
  symbol_t             symbols      [SYMBOLS];
  logic                seg_end;

  assign seg_end = seg_pos == seg_len - 7'd1;
  assign next_symbol.valid = symbol_count < preamble_len;
  assign next_symbol.negate = lfsr[0] ^ (pm_mode && chip[0]);
  assign next_symbol.close = seg_end && ((MAX_LOG2 + 1)'(segment) != seg_count - 1'b1);
  assign next_symbol.segment = segment;
  assign symbol_end = !pm_mode || (chip == {sc_cycles - 5'd1, 1'b1});

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      lfsr         <= pre_seed;
      symbol_count <= '0;
      seg_pos      <= '0;
      segment      <= '0;
      chip         <= '0;
      parity       <= 1'b0;
      for (int i = 0; i < SYMBOLS; i++) begin
        symbols[i] <= '0;
      end
    end else if (in_valid) begin
      parity <= !parity;
      if (!parity) begin
        symbols[0] <= next_symbol;
        for (int i = 1; i < SYMBOLS; i++) begin
          symbols[i] <= symbols[i-1];
        end
        if (next_symbol.valid) begin
          if (symbol_end) begin
            lfsr <= (lfsr >> 1) ^ (lfsr[0] ? pre_poly : 24'd0);
          end
          chip         <= symbol_end ? '0 : chip + 1'b1;
          symbol_count <= symbol_count + 1'b1;
          seg_pos      <= seg_end ? '0 : seg_pos + 1'b1;
          segment      <= seg_end ? segment + 1'b1 : segment;
        end
      end
    end
  end

  // Sample stage
  logic                    sample_valid;
  logic                    sample_parity;
  logic signed [ACC_W-1:0] sample_i;
  logic signed [ACC_W-1:0] sample_q;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      sample_valid <= 1'b0;
    end else begin
      sample_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sample_parity <= parity;
      sample_i      <= ACC_W'(in_sample.i);
      sample_q      <= ACC_W'(in_sample.q);
    end
  end

  // Lanes
  logic signed [ACC_W-1:0] acc_i   [LANES];
  logic signed [ACC_W-1:0] acc_q   [LANES];
  logic        [LANES-1:0] restart;
  logic        [LANES-1:0] active;
  logic        [LANES-1:0] closing;

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    logic                    entry_valid;
    logic                    entry_negate;
    logic                    entry_close;
    logic signed [ACC_W-1:0] base_i;
    logic signed [ACC_W-1:0] base_q;

    assign entry_valid = symbols[j/2].valid;
    assign entry_negate = symbols[j/2].negate;
    assign entry_close = symbols[j/2].close;
    assign active[j] = sample_valid && (sample_parity == 1'(j % 2)) && entry_valid;
    assign closing[j] = active[j] && entry_close;
    assign base_i = restart[j] ? '0 : acc_i[j];
    assign base_q = restart[j] ? '0 : acc_q[j];

    always_ff @(posedge clk) begin
      if (!rst_n || pass_start) begin
        restart[j] <= 1'b1;
      end else if (active[j]) begin
        restart[j] <= entry_close;
      end
    end

    always_ff @(posedge clk) begin
      if (active[j]) begin
        acc_i[j] <= entry_negate ? base_i - sample_i : base_i + sample_i;
        acc_q[j] <= entry_negate ? base_q - sample_q : base_q + sample_q;
      end
    end
  end

  // Bank writers: pick the closing lane, then read its sum a clock later
  logic [3:0]            pick_valid;
  logic [3:0][      3:0] pick_lane;
  logic [3:0][SEG_W-1:0] pick_segment;
  logic [4:0]            drain_count;
  logic                  draining;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      drain_count <= '0;
      draining    <= 1'b0;
    end else if (drain) begin
      drain_count <= '0;
      draining    <= 1'b1;
    end else if (draining) begin
      drain_count <= drain_count + 1'b1;
      draining    <= drain_count != 5'(BANK_LANES - 1);
    end
  end

  for (genvar b = 0; b < BANK_COUNT; b++) begin : g_bank
    logic [      3:0] lane_sel;
    logic [SEG_W-1:0] seg_sel;
    logic             any_close;

    assign close_vector[b] = closing[BANK_LANES*b+:BANK_LANES];

    always_comb begin
      lane_sel  = '0;
      seg_sel   = '0;
      any_close = 1'b0;
      for (int i = 0; i < BANK_LANES; i++) begin
        if (closing[BANK_LANES*b+i]) begin
          lane_sel  = lane_sel | 4'(i);
          seg_sel   = seg_sel | symbols[(BANK_LANES*b+i)/2].segment;
          any_close = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || pass_start) begin
        pick_valid[b] <= 1'b0;
      end else begin
        pick_valid[b] <= any_close || draining;
      end
    end

    always_ff @(posedge clk) begin
      if (draining) begin
        pick_lane[b]    <= drain_count[3:0];
        pick_segment[b] <= SEG_W'(seg_count - 1'b1);
      end else begin
        pick_lane[b]    <= lane_sel;
        pick_segment[b] <= seg_sel;
      end
    end

    logic signed [ ACC_W-1:0] pick_i;
    logic signed [ ACC_W-1:0] pick_q;
    logic        [RAIL_W-1:0] clamp_i;
    logic        [RAIL_W-1:0] clamp_q;

    // Only +2^17 can fall outside 18 bits
    assign pick_i  = acc_i[BANK_LANES*b+int'(pick_lane[b])];
    assign pick_q  = acc_q[BANK_LANES*b+int'(pick_lane[b])];
    assign clamp_i = (pick_i > RAIL_MAX) ? RAIL_MAX[RAIL_W-1:0] : pick_i[RAIL_W-1:0];
    assign clamp_q = (pick_q > RAIL_MAX) ? RAIL_MAX[RAIL_W-1:0] : pick_q[RAIL_W-1:0];

    always_ff @(posedge clk) begin
      if (!rst_n || pass_start) begin
        bank_we[b] <= 1'b0;
      end else begin
        bank_we[b] <= pick_valid[b];
      end
    end

    always_ff @(posedge clk) begin
      if (pick_valid[b]) begin
        bank_addr[b]  <= {pick_lane[b], pick_segment[b]};
        bank_wdata[b] <= {clamp_q, clamp_i};
      end
    end
  end

  assign busy = sample_valid || draining || (|pick_valid) || (|bank_we);

endmodule
