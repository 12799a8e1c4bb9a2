// First pass of the layered decoder and the state shared by both passes.
// An edge is issued to the bank when no write to its word is in flight, its
// word is rotated into check order, the old check message is subtracted and
// the per-check minimum search runs over the sub-block. Each finished
// sub-block leaves its compressed messages in the check RAM and a result for
// the second pass, which adds the new messages and writes the words back.
module bdg_ldp_core
  import bdg_pkg::*;
  import bdg_ldp_pkg::*;
#(
    parameter int MAX_Z = 1024,
    parameter int MAX_ROWS = 24,
    parameter int MAX_COLS = 48
) (
    input logic clk,
    input logic rst_n,

    // Iteration control
    input  logic       iter_start,
    input  logic       first_iter,
    input  logic [3:0] norm,
    input  logic       seq_busy,
    output logic       iter_done,
    output logic       iter_ok,

    // Edges from the sequencer
    input  logic          edge_valid,
    input  bdg_ldp_edge_t edge_head,
    output logic          edge_pop,

    // Bank port
    bdg_bank_if.owner bank
);

  localparam int MAX_M = MAX_Z / LANES;
  localparam int BANK_DEPTH = MAX_COLS * MAX_M;
  localparam int BANK_INDEX_W = $clog2(BANK_DEPTH);
  localparam int CHK_DEPTH = MAX_ROWS * MAX_M;
  localparam int CHK_ADDR_W = $clog2(CHK_DEPTH);
  localparam int Q_DEPTH = 64;
  localparam int Q_PTR_W = 6;
  localparam int RES_DEPTH = 8;
  localparam int RES_PTR_W = 3;
  localparam int MSG_BITS = $bits(bdg_ldp_msg_t);
  localparam int RES_BITS = $bits(bdg_ldp_res_t);
  localparam int QENT_BITS = $bits(bdg_ldp_qent_t);

  // FIFO pointers wrap on their own
  if (Q_DEPTH != (1 << Q_PTR_W)) begin : g_q_depth_check
    $fatal(1, "bdg_ldp_core: Q FIFO depth %0d is not 2**%0d", Q_DEPTH, Q_PTR_W);
  end
  if (RES_DEPTH != (1 << RES_PTR_W)) begin : g_res_depth_check
    $fatal(1, "bdg_ldp_core: result FIFO depth %0d is not 2**%0d", RES_DEPTH, RES_PTR_W);
  end

  // Stage tags after issue
  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [EDGE_W-1:0]      index;
    logic [BANK_ADDR_W-1:0] addr;
    logic [ROT_W-1:0]       rot;
    logic [CHK_ADDR_W-1:0]  chk_addr;
  } tag_t;

  localparam int TAG_STAGES = 8;

  logic          [  TAG_STAGES-1:0]                 tag_valid;
  tag_t          [  TAG_STAGES-1:0]                 tag;
  tag_t                                             issue_tag;

  // Issue
  logic          [  BANK_DEPTH-1:0]                 pending;
  logic          [ BANK_ADDR_W-1:0]                 issue_addr;
  logic          [BANK_INDEX_W-1:0]                 hazard_index;
  logic                                             head_blocked;
  logic                                             issue;
  logic          [       Q_PTR_W:0]                 q_credit;
  logic          [     RES_PTR_W:0]                 res_credit;
  logic          [             7:0]                 inflight;
  logic                                             running;

  // Second-pass feedback
  logic                                             p2_write;
  logic          [ BANK_ADDR_W-1:0]                 p2_write_addr;
  logic                                             p2_q_read;
  logic                                             p2_res_read;
  logic                                             p2_change;

  // First-pass datapath
  logic          [       LANES-1:0][    POST_W-1:0] rotated;
  bdg_ldp_msg_t  [       LANES-1:0]                 chk_rdata;
  bdg_ldp_msg_t  [       LANES-1:0]                 msg_hold;
  bdg_ldp_msg_t  [       LANES-1:0]                 msg_cur;
  logic          [       LANES-1:0][    POST_W-1:0] p6;
  logic          [       LANES-1:0][     MSG_W-1:0] rold6;
  logic          [       LANES-1:0][    POST_W-1:0] q7;
  logic          [       LANES-1:0][     MAG_W-1:0] mag7;
  logic          [       LANES-1:0]                 sgn7;
  logic          [       LANES-1:0]                 psign7;

  // Minimum search
  logic          [       LANES-1:0][     MAG_W-1:0] acc_min1;
  logic          [       LANES-1:0][     MAG_W-1:0] acc_min2;
  logic          [       LANES-1:0][    EDGE_W-1:0] acc_idx;
  logic          [       LANES-1:0]                 acc_sign;
  logic          [       LANES-1:0]                 acc_parity;
  logic          [       LANES-1:0][MAX_DEGREE-1:0] acc_sgnvec;

  // Results
  logic                                             res_valid;
  logic          [  CHK_ADDR_W-1:0]                 res_chk_addr;
  logic          [      EDGE_W-1:0]                 res_degree;
  bdg_ldp_msg_t  [       LANES-1:0]                 res_msg;
  bdg_ldp_res_t  [       LANES-1:0]                 res_word;
  logic                                             res_parity_fail;
  logic          [       LANES-1:0]                 res_sign;

  // Check RAM
  logic                                             chk_rd;
  logic                                             chk_wr_pend;
  logic          [  CHK_ADDR_W-1:0]                 chk_wr_addr;
  bdg_ldp_msg_t  [       LANES-1:0]                 chk_wr_data;
  logic                                             chk_en;
  logic                                             chk_we;
  logic          [  CHK_ADDR_W-1:0]                 chk_addr;

  // FIFOs toward the second pass
  logic          [     Q_PTR_W-1:0]                 q_wr_ptr;
  logic          [     Q_PTR_W-1:0]                 q_rd_ptr;
  bdg_ldp_qent_t                                    q_wdata;
  bdg_ldp_qent_t                                    q_rdata;
  logic          [   RES_PTR_W-1:0]                 res_wr_ptr;
  logic          [   RES_PTR_W-1:0]                 res_rd_ptr;
  logic          [     RES_PTR_W:0]                 res_count;
  logic          [   RES_DEPTH-1:0][    EDGE_W-1:0] res_deg_mem;
  bdg_ldp_res_t  [       LANES-1:0]                 res_rdata;

  // Bank address and hazard bit. A code table that breaks the column or lift
  // rules can name a word past the bank, so such an address is held at the
  // last word to keep the bank port and the hazard table in range.
  always_comb begin
    issue_addr   = edge_head.addr;
    hazard_index = BANK_INDEX_W'(edge_head.addr);
    if (edge_head.addr >= BANK_ADDR_W'(BANK_DEPTH)) begin
      issue_addr   = BANK_ADDR_W'(BANK_DEPTH - 1);
      hazard_index = BANK_INDEX_W'(BANK_DEPTH - 1);
    end
    head_blocked = pending[hazard_index];
  end

  // Issue when the word is free and both FIFOs have room
  assign issue = edge_valid && !head_blocked && (q_credit != '0) &&
      (!edge_head.first || (res_credit != '0));
  assign edge_pop = issue;

  always_comb begin
    issue_tag.first = edge_head.first;
    issue_tag.last = edge_head.last;
    issue_tag.index = edge_head.index;
    issue_tag.addr = issue_addr;
    issue_tag.rot = edge_head.rot;
    issue_tag.chk_addr = CHK_ADDR_W'(edge_head.layer) * CHK_ADDR_W'(MAX_M) +
        CHK_ADDR_W'(edge_head.sub);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank.rd_en   <= 1'b0;
      bank.rd_addr <= '0;
    end else begin
      bank.rd_en   <= issue;
      bank.rd_addr <= issue_addr;
    end
  end

  // Words with a write in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int w = 0; w < BANK_DEPTH; w++) begin
        if (issue && issue_addr == BANK_ADDR_W'(w)) begin
          pending[w] <= 1'b1;
        end else if (p2_write && p2_write_addr == BANK_ADDR_W'(w)) begin
          pending[w] <= 1'b0;
        end
      end
    end
  end

  // Credits for the two FIFOs and the count of edges not yet written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_credit   <= (Q_PTR_W + 1)'(Q_DEPTH);
      res_credit <= (RES_PTR_W + 1)'(RES_DEPTH);
      inflight   <= '0;
    end else begin
      q_credit <= q_credit - (Q_PTR_W + 1)'(issue) + (Q_PTR_W + 1)'(p2_q_read);
      res_credit <= res_credit - (RES_PTR_W + 1)'(issue && edge_head.first) +
          (RES_PTR_W + 1)'(p2_res_read);
      inflight <= inflight + 8'(issue) - 8'(p2_write);
    end
  end

  // Tag pipeline: stage 0 is the request, data comes back in stage 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[TAG_STAGES-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    tag <= {tag[TAG_STAGES-2:0], issue_tag};
  end

  // Rotation into check order (data with stage 2, rotated with stage 4)
  bdg_ldp_rotate #(
      .WIDTH  (POST_W),
      .INVERSE(1'b0)
  ) u_rotate (
      .clk     (clk),
      .data_in (bank.rd_data),
      .rot     (tag[2].rot),
      .data_out(rotated)
  );

  // Old check messages (read with stage 3, used with stage 4)
  assign chk_rd = tag_valid[3] && tag[3].first;

  always_ff @(posedge clk) begin
    if (tag_valid[4] && tag[4].first) begin
      msg_hold <= chk_rdata;
    end
  end

  assign msg_cur = (tag_valid[4] && tag[4].first) ? chk_rdata : msg_hold;

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      logic [MAG_W-1:0] mag;
      mag = (msg_cur[j].idx == tag[4].index) ? msg_cur[j].nm2 : msg_cur[j].nm1;
      if (first_iter) begin
        rold6[j] <= '0;
      end else if (tag[4].index < EDGE_W'(MAX_DEGREE) && msg_cur[j].rsign[tag[4].index]) begin
        rold6[j] <= -MSG_W'(mag);
      end else begin
        rold6[j] <= MSG_W'(mag);
      end
      p6[j] <= rotated[j];
    end
  end

  // Q = sat10(P - R), magnitude and sign (with stage 5)
  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      logic signed [WIDE_W-1:0] diff;
      logic signed [POST_W-1:0] qsat;
      logic [POST_W-1:0] qabs;
      diff = WIDE_W'(signed'(p6[j])) - WIDE_W'(signed'(rold6[j]));
      if (diff > WIDE_W'(POST_MAX)) qsat = POST_W'(POST_MAX);
      else if (diff < -WIDE_W'(POST_MAX)) qsat = -POST_W'(POST_MAX);
      else qsat = POST_W'(diff);
      qabs = qsat[POST_W-1] ? POST_W'(-qsat) : POST_W'(qsat);
      q7[j] <= qsat;
      mag7[j] <= (qabs > POST_W'(MAG_MAX)) ? MAG_W'(MAG_MAX) : MAG_W'(qabs);
      sgn7[j] <= qsat[POST_W-1];
      psign7[j] <= p6[j][POST_W-1];
    end
  end

  // Running min1, min2, index and signs (with stage 6)
  always_ff @(posedge clk) begin
    if (tag_valid[6]) begin
      for (int j = 0; j < LANES; j++) begin
        if (tag[6].first) begin
          acc_min1[j]   <= mag7[j];
          acc_min2[j]   <= MAG_W'(MAG_MAX);
          acc_idx[j]    <= tag[6].index;
          acc_sign[j]   <= sgn7[j];
          acc_parity[j] <= psign7[j];
        end else begin
          if (mag7[j] < acc_min1[j]) begin
            acc_min1[j] <= mag7[j];
            acc_min2[j] <= acc_min1[j];
            acc_idx[j]  <= tag[6].index;
          end else if (mag7[j] < acc_min2[j]) begin
            acc_min2[j] <= mag7[j];
          end
          acc_sign[j]   <= acc_sign[j] ^ sgn7[j];
          acc_parity[j] <= acc_parity[j] ^ psign7[j];
        end
        acc_sgnvec[j][tag[6].index] <= sgn7[j];
      end
    end
  end

  // Normalized result of a finished sub-block (with stage 7)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid       <= 1'b0;
      res_parity_fail <= 1'b0;
    end else begin
      res_valid       <= tag_valid[7] && tag[7].last;
      res_parity_fail <= tag_valid[7] && tag[7].last && (acc_parity != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid[7] && tag[7].last) begin
      res_chk_addr <= tag[7].chk_addr;
      res_degree   <= tag[7].index + 1'b1;
      res_sign     <= acc_sign;
      for (int j = 0; j < LANES; j++) begin
        // The low four bits are the fraction dropped by the shift
        /* verilator lint_off UNUSEDSIGNAL */
        logic [MAG_W+3:0] prod1;
        logic [MAG_W+3:0] prod2;
        /* verilator lint_on UNUSEDSIGNAL */
        prod1 = (MAG_W + 4)'(acc_min1[j]) * (MAG_W + 4)'(norm);
        prod2 = (MAG_W + 4)'(acc_min2[j]) * (MAG_W + 4)'(norm);
        res_msg[j].nm1   <= prod1[MAG_W+3:4];
        res_msg[j].nm2   <= prod2[MAG_W+3:4];
        res_msg[j].idx   <= acc_idx[j];
        res_msg[j].rsign <= acc_sgnvec[j] ^ {MAX_DEGREE{acc_sign[j]}};
      end
    end
  end

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      res_word[j].nm1  = res_msg[j].nm1;
      res_word[j].nm2  = res_msg[j].nm2;
      res_word[j].idx  = res_msg[j].idx;
      res_word[j].sign = res_sign[j];
    end
  end

  // Check RAM: one read per sub-block with stage 3, the write waits a clock
  // when it meets a read. Reads of first edges are at least two clocks apart
  // because every layer has degree two or more.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_wr_pend <= 1'b0;
    end else begin
      if (res_valid && chk_rd) begin
        chk_wr_pend <= 1'b1;
      end else if (!chk_rd) begin
        chk_wr_pend <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      chk_wr_addr <= res_chk_addr;
      chk_wr_data <= res_msg;
    end
  end

  always_comb begin
    chk_en   = chk_rd || res_valid || chk_wr_pend;
    chk_we   = !chk_rd;
    chk_addr = tag[3].chk_addr;
    if (!chk_rd) begin
      chk_addr = chk_wr_pend ? chk_wr_addr : res_chk_addr;
    end
  end

  bdg_ram_sp #(
      .DEPTH(CHK_DEPTH),
      .WIDTH(LANES * MSG_BITS)
  ) u_chk_ram (
      .clk  (clk),
      .en   (chk_en),
      .we   (chk_we),
      .addr (chk_addr),
      .wdata(chk_wr_pend ? chk_wr_data : res_msg),
      .rdata(chk_rdata)
  );

  // Q FIFO, written with stage 6
  always_comb begin
    q_wdata.q     = q7;
    q_wdata.psign = psign7;
    q_wdata.addr  = tag[6].addr;
    q_wdata.rot   = tag[6].rot;
    q_wdata.index = tag[6].index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_wr_ptr <= '0;
      q_rd_ptr <= '0;
    end else begin
      if (tag_valid[6]) begin
        q_wr_ptr <= q_wr_ptr + 1'b1;
      end
      if (p2_q_read) begin
        q_rd_ptr <= q_rd_ptr + 1'b1;
      end
    end
  end

  bdg_ram_1r1w #(
      .DEPTH(Q_DEPTH),
      .WIDTH(QENT_BITS)
  ) u_q_fifo (
      .clk    (clk),
      .rd_en  (p2_q_read),
      .rd_addr(q_rd_ptr),
      .rd_data(q_rdata),
      .wr_en  (tag_valid[6]),
      .wr_addr(q_wr_ptr),
      .wr_data(q_wdata)
  );

  // Result FIFO, written the clock after stage 7
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_wr_ptr <= '0;
      res_rd_ptr <= '0;
      res_count  <= '0;
    end else begin
      if (res_valid) begin
        res_wr_ptr <= res_wr_ptr + 1'b1;
      end
      if (p2_res_read) begin
        res_rd_ptr <= res_rd_ptr + 1'b1;
      end
      res_count <= res_count + (RES_PTR_W + 1)'(res_valid) - (RES_PTR_W + 1)'(p2_res_read);
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      res_deg_mem[res_wr_ptr] <= res_degree;
    end
  end

  bdg_ram_1r1w #(
      .DEPTH(RES_DEPTH),
      .WIDTH(LANES * RES_BITS)
  ) u_res_fifo (
      .clk    (clk),
      .rd_en  (p2_res_read),
      .rd_addr(res_rd_ptr),
      .rd_data(res_rdata),
      .wr_en  (res_valid),
      .wr_addr(res_wr_ptr),
      .wr_data(res_word)
  );

  // Second pass
  bdg_ldp_pass2 u_pass2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .res_ready   (res_count != '0),
      .res_degree  (res_deg_mem[res_rd_ptr]),
      .res_read    (p2_res_read),
      .res_rdata   (res_rdata),
      .q_read      (p2_q_read),
      .q_rdata     (q_rdata),
      .write       (p2_write),
      .write_addr  (p2_write_addr),
      .sign_change (p2_change),
      .bank_wr_en  (bank.wr_en),
      .bank_wr_addr(bank.wr_addr),
      .bank_wr_data(bank.wr_data)
  );

  // Iteration end once every write has landed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running   <= 1'b0;
      iter_done <= 1'b0;
      iter_ok   <= 1'b0;
    end else begin
      iter_done <= 1'b0;
      if (iter_start) begin
        running <= 1'b1;
        iter_ok <= 1'b1;
      end else begin
        if (res_parity_fail || p2_change) begin
          iter_ok <= 1'b0;
        end
        if (running && !seq_busy && inflight == '0 && !tag_valid[0] && !res_valid &&
            !chk_wr_pend) begin
          running   <= 1'b0;
          iter_done <= 1'b1;
        end
      end
    end
  end

endmodule
