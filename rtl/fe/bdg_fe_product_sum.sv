// Pipelined sum of products plus an offset, four clocks from data to sum. We
// cut every coefficient into slices of SLICE_W bits so that each multiplier is
// short, reduce the sliced products and the offset in carry-save form, and let
// the one carry ripple through two registered halves. The arithmetic is modulo
// 2^SUM_W, so SUM_W must hold the true sum.
module bdg_fe_product_sum #(
    parameter int TERMS   = 1,
    parameter int DATA_W  = 18,
    parameter int COEF_W  = 18,
    parameter int SUM_W   = 42,
    parameter int SLICE_W = 4
) (
    input  logic                     clk,
    input  logic signed [DATA_W-1:0] data  [TERMS],
    input  logic signed [COEF_W-1:0] coef  [TERMS],
    input  logic signed [ SUM_W-1:0] offset,
    output logic signed [ SUM_W-1:0] sum
);

  localparam int SLICES = (COEF_W + SLICE_W - 1) / SLICE_W;
  localparam int WIDE_COEF_W = SLICES * SLICE_W;
  localparam int PART_W = DATA_W + SLICE_W + 1;
  localparam int OPERANDS = TERMS * SLICES + 1;
  localparam int LOW_W = SUM_W / 2;
  localparam int HIGH_W = SUM_W - LOW_W;

  // Operands left after a number of 3:2 levels
  function automatic int count_after(int levels);
    int count = OPERANDS;
    for (int level = 0; level < levels; level++) count = count - count / 3;
    return count;
  endfunction

  function automatic int level_count();
    int levels = 0;
    while (count_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int LEVELS = level_count();

  // Sliced products, the top slice signed and the others unsigned
  logic signed [WIDE_COEF_W-1:0] wide_coef[TERMS];
  logic signed [PART_W-1:0] part[TERMS][SLICES];
  logic signed [SUM_W-1:0] offset_late;

  always_comb begin
    for (int term = 0; term < TERMS; term++) begin
      wide_coef[term] = {{(WIDE_COEF_W - COEF_W) {coef[term][COEF_W-1]}}, coef[term]};
    end
  end

  always_ff @(posedge clk) begin
    for (int term = 0; term < TERMS; term++) begin
      for (int slice = 0; slice < SLICES - 1; slice++) begin
        part[term][slice] <= data[term] * $signed({1'b0, wide_coef[term][slice*SLICE_W+:SLICE_W]});
      end
      part[term][SLICES-1] <= data[term] * $signed(wide_coef[term][WIDE_COEF_W-1-:SLICE_W]);
    end
    offset_late <= offset;
  end

  // Carry-save reduction, three rows into two at each level
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = count_after(level);
    logic [SUM_W-1:0] row[COUNT];

    if (level == 0) begin : g_operands
      always_comb begin
        for (int term = 0; term < TERMS; term++) begin
          for (int slice = 0; slice < SLICES; slice++) begin
            row[term*SLICES+slice] = unsigned'(SUM_W'(part[term][slice])) << (slice * SLICE_W);
          end
        end
        row[OPERANDS-1] = unsigned'(offset_late);
      end
    end else begin : g_reduce
      localparam int GROUPS = count_after(level - 1) / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [SUM_W-1:0] first;
        logic [SUM_W-1:0] second;
        logic [SUM_W-1:0] third;

        assign first = g_level[level-1].row[3*group];
        assign second = g_level[level-1].row[3*group+1];
        assign third = g_level[level-1].row[3*group+2];
        assign row[2*group] = first ^ second ^ third;
        assign row[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
      end

      for (genvar index = 3 * GROUPS; index < count_after(level - 1); index++) begin : g_pass
        assign row[index-GROUPS] = g_level[level-1].row[index];
      end
    end
  end

  logic [SUM_W-1:0] save_sum;
  logic [SUM_W-1:0] save_carry;

  always_ff @(posedge clk) begin
    save_sum   <= g_level[LEVELS].row[0];
    save_carry <= g_level[LEVELS].row[1];
  end

  // Carry-propagate add, low half first
  logic [LOW_W:0] low;
  logic [HIGH_W-1:0] high_sum;
  logic [HIGH_W-1:0] high_carry;

  always_ff @(posedge clk) begin
    low <= {1'b0, save_sum[LOW_W-1:0]} + {1'b0, save_carry[LOW_W-1:0]};
    high_sum <= save_sum[SUM_W-1:LOW_W];
    high_carry <= save_carry[SUM_W-1:LOW_W];
    sum <= signed'({high_sum + high_carry + HIGH_W'(low[LOW_W]), low[LOW_W-1:0]});
  end

endmodule
