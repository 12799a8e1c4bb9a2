// 64-lane barrel rotation in two registered stages (by 8 lanes, then by 1)
module bdg_ldp_rotate
  import bdg_pkg::*;
#(
    parameter int WIDTH   = 10,
    parameter bit INVERSE = 1'b0
) (
    input  logic                        clk,
    input  logic [LANES-1:0][WIDTH-1:0] data_in,
    input  logic [      5:0]            rot,
    output logic [LANES-1:0][WIDTH-1:0] data_out
);

  localparam int LANE_W = 6;

  logic [LANES-1:0][WIDTH-1:0] coarse_comb;
  logic [LANES-1:0][WIDTH-1:0] coarse_q;
  logic [      2:0]            fine_q;
  logic [LANES-1:0][WIDTH-1:0] fine_comb;

  // Forward takes lane (j + rot) mod 64, inverse lane (j - rot) mod 64
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [LANE_W-1:0] source;
      if (INVERSE) source = LANE_W'(j) - {rot[5:3], 3'b000};
      else source = LANE_W'(j) + {rot[5:3], 3'b000};
      coarse_comb[j] = data_in[source];
    end
  end

  always_ff @(posedge clk) begin
    coarse_q <= coarse_comb;
    fine_q   <= rot[2:0];
  end

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [LANE_W-1:0] source;
      if (INVERSE) source = LANE_W'(j) - {3'b000, fine_q};
      else source = LANE_W'(j) + {3'b000, fine_q};
      fine_comb[j] = coarse_q[source];
    end
  end

  always_ff @(posedge clk) begin
    data_out <= fine_comb;
  end

endmodule
