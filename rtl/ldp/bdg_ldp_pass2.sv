// Second pass of the layered decoder. It takes finished sub-blocks in order,
// reads their first-pass values back one circulant per clock, adds the new
// normalized check message, rotates the word back into bank order and writes
// it. Writes never wait, so a read stalled on one of them always clears.
module bdg_ldp_pass2
  import bdg_pkg::*;
  import bdg_ldp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Result FIFO
    input  logic                      res_ready,
    input  logic         [EDGE_W-1:0] res_degree,
    output logic                      res_read,
    input  bdg_ldp_res_t [ LANES-1:0] res_rdata,

    // Q FIFO
    output logic          q_read,
    input  bdg_ldp_qent_t q_rdata,

    // Write-back
    output logic                   write,
    output logic [BANK_ADDR_W-1:0] write_addr,
    output logic                   sign_change,

    // Bank write port
    output logic                   bank_wr_en,
    output logic [BANK_ADDR_W-1:0] bank_wr_addr,
    output logic [BANK_DATA_W-1:0] bank_wr_data
);

  logic         [     EDGE_W-1:0]             edges_left;
  logic                                       start;

  // Stage 1: FIFO data
  logic                                       valid1;
  logic                                       first1;
  bdg_ldp_res_t [      LANES-1:0]             res_hold;
  bdg_ldp_res_t [      LANES-1:0]             res_cur;

  // Stage 2: new message
  logic                                       valid2;
  logic         [      LANES-1:0][POST_W-1:0] q2;
  logic         [      LANES-1:0][ MSG_W-1:0] rnew2;
  logic         [      LANES-1:0]             psign2;
  logic         [BANK_ADDR_W-1:0]             addr2;
  logic         [      ROT_W-1:0]             rot2;

  // Stage 3: new posterior
  logic                                       valid3;
  logic         [      LANES-1:0][POST_W-1:0] pnew3;
  logic         [BANK_ADDR_W-1:0]             addr3;
  logic         [      ROT_W-1:0]             rot3;
  logic         [      LANES-1:0]             psign3;
  logic         [      LANES-1:0]             psign3_xor;

  // Stages 4 and 5: inverse rotation
  logic                                       valid4;
  logic         [BANK_ADDR_W-1:0]             addr4;
  logic                                       valid5;
  logic         [BANK_ADDR_W-1:0]             addr5;
  logic         [      LANES-1:0][POST_W-1:0] rotated;

  // One circulant per clock, a new sub-block as soon as the last one is read
  assign start    = (edges_left == '0) && res_ready;
  assign q_read   = start || (edges_left != '0);
  assign res_read = start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edges_left <= '0;
      valid1     <= 1'b0;
      first1     <= 1'b0;
    end else begin
      valid1 <= q_read;
      first1 <= start;
      if (start) begin
        edges_left <= res_degree - 1'b1;
      end else if (edges_left != '0) begin
        edges_left <= edges_left - 1'b1;
      end
    end
  end

  assign res_cur = first1 ? res_rdata : res_hold;

  always_ff @(posedge clk) begin
    if (first1) begin
      res_hold <= res_rdata;
    end
  end

  // R = +-(min2 on the minimum's own edge, else min1)
  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      logic [MAG_W-1:0] mag;
      mag = (res_cur[j].idx == q_rdata.index) ? res_cur[j].nm2 : res_cur[j].nm1;
      if (res_cur[j].sign ^ q_rdata.q[j][POST_W-1]) begin
        rnew2[j] <= -MSG_W'(mag);
      end else begin
        rnew2[j] <= MSG_W'(mag);
      end
    end
    q2     <= q_rdata.q;
    psign2 <= q_rdata.psign;
    addr2  <= q_rdata.addr;
    rot2   <= q_rdata.rot;
  end

  // P = sat10(Q + R)
  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      logic signed [WIDE_W-1:0] sum;
      sum = WIDE_W'(signed'(q2[j])) + WIDE_W'(signed'(rnew2[j]));
      if (sum > WIDE_W'(POST_MAX)) pnew3[j] <= POST_W'(POST_MAX);
      else if (sum < -WIDE_W'(POST_MAX)) pnew3[j] <= -POST_W'(POST_MAX);
      else pnew3[j] <= POST_W'(sum);
    end
    addr3 <= addr2;
    rot3  <= rot2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2      <= 1'b0;
      valid3      <= 1'b0;
      valid4      <= 1'b0;
      valid5      <= 1'b0;
      sign_change <= 1'b0;
    end else begin
      valid2      <= valid1;
      valid3      <= valid2;
      valid4      <= valid3;
      valid5      <= valid4;
      sign_change <= valid3 && (psign3_xor != '0);
    end
  end

  // Hard-decision change against the posterior as read
  always_ff @(posedge clk) begin
    psign3 <= psign2;
  end

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      psign3_xor[j] = pnew3[j][POST_W-1] ^ psign3[j];
    end
  end

  bdg_ldp_rotate #(
      .WIDTH  (POST_W),
      .INVERSE(1'b1)
  ) u_rotate (
      .clk     (clk),
      .data_in (pnew3),
      .rot     (rot3),
      .data_out(rotated)
  );

  always_ff @(posedge clk) begin
    addr4 <= addr3;
    addr5 <= addr4;
  end

  // Registered write port; the scoreboard clears with the same edge
  assign write        = valid4;
  assign write_addr   = addr4;
  assign bank_wr_en   = valid5;
  assign bank_wr_addr = addr5;
  assign bank_wr_data = rotated;

endmodule
