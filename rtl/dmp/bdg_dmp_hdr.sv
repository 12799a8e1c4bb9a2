// Header decoder. The in-phase rails of the four repetitions are summed into
// 32 registers, an in-place fast Hadamard transform runs one butterfly stage
// per clock, and a scan over the 32 results keeps the largest and second
// largest magnitudes. The scan replaces the best only on a strictly larger
// magnitude, which gives the lowest index on a tie.
module bdg_dmp_hdr
  import bdg_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           sym_valid,
    input  logic        [             4:0] sym_pos,
    input  logic signed [    SYMBOL_W-1:0] sym_value,
    input  logic                           decode,
    output logic                           busy,
    output logic                           done,
    output logic        [MODCOD_IDX_W-1:0] index,
    output logic        [            15:0] margin
);

  localparam int POINTS = 32;
  localparam int STAGES = 5;
  localparam int ACC_W = SYMBOL_W + 2;
  localparam int WALSH_W = ACC_W + STAGES;
  localparam int MARGIN_SHIFT = 6;

  typedef enum logic [1:0] {
    IDLE,
    TRANSFORM,
    SCAN,
    REPORT
  } state_e;

  state_e state;
  logic signed [WALSH_W-1:0] walsh[POINTS];
  logic [2:0] stage;
  logic [4:0] scan_pos;
  logic [WALSH_W-1:0] best_mag;
  logic [WALSH_W-1:0] second_mag;
  logic [4:0] best_pos;
  logic best_neg;

  logic signed [WALSH_W-1:0] scan_value;
  logic [WALSH_W-1:0] scan_mag;
  assign scan_value = walsh[scan_pos];
  assign scan_mag   = scan_value[WALSH_W-1] ? WALSH_W'(-scan_value) : WALSH_W'(scan_value);

  // One butterfly stage over all points
  logic signed [WALSH_W-1:0] stage_out[POINTS];
  always_comb begin
    for (int i = 0; i < POINTS; i++) stage_out[i] = walsh[i];
    for (int s = 0; s < STAGES; s++) begin
      if (stage == 3'(s)) begin
        for (int i = 0; i < POINTS; i++) begin
          if ((i & (1 << s)) == 0) begin
            stage_out[i] = walsh[i] + walsh[i+(1<<s)];
            stage_out[i+(1<<s)] = walsh[i] - walsh[i+(1<<s)];
          end
        end
      end
    end
  end

  logic [WALSH_W-1:0] gap;
  logic [WALSH_W-1:0] gap_scaled;
  assign gap = best_mag - second_mag;
  assign gap_scaled = gap >> MARGIN_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      stage <= '0;
      scan_pos <= '0;
      best_mag <= '0;
      second_mag <= '0;
      best_pos <= '0;
      best_neg <= 1'b0;
      done <= 1'b0;
      index <= '0;
      margin <= '0;
      for (int i = 0; i < POINTS; i++) walsh[i] <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        IDLE: begin
          if (clear) begin
            for (int i = 0; i < POINTS; i++) walsh[i] <= '0;
          end else if (sym_valid) begin
            walsh[sym_pos] <= walsh[sym_pos] + WALSH_W'(sym_value);
          end else if (decode) begin
            stage <= '0;
            state <= TRANSFORM;
          end
        end

        TRANSFORM: begin
          for (int i = 0; i < POINTS; i++) walsh[i] <= stage_out[i];
          stage <= stage + 3'd1;
          if (stage == 3'(STAGES - 1)) begin
            scan_pos <= '0;
            best_mag <= '0;
            second_mag <= '0;
            best_pos <= '0;
            best_neg <= 1'b0;
            state <= SCAN;
          end
        end

        SCAN: begin
          if (scan_pos == '0 || scan_mag > best_mag) begin
            second_mag <= (scan_pos == '0) ? '0 : best_mag;
            best_mag   <= scan_mag;
            best_pos   <= scan_pos;
            best_neg   <= scan_value[WALSH_W-1];
          end else if (scan_mag > second_mag) begin
            second_mag <= scan_mag;
          end
          scan_pos <= scan_pos + 5'd1;
          if (scan_pos == 5'(POINTS - 1)) state <= REPORT;
        end

        REPORT: begin
          index  <= {best_pos, best_neg};
          margin <= (gap_scaled > WALSH_W'(16'hFFFF)) ? 16'hFFFF : 16'(gap_scaled);
          done   <= 1'b1;
          state  <= IDLE;
        end

        default: state <= IDLE;
      endcase
    end
  end

  assign busy = (state != IDLE);

endmodule
