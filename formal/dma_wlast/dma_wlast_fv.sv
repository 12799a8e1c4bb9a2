// wlast on the last beat of every DMA burst and on no other, and W beats only
// for bursts whose AW has gone. The write data path is proved on its own.
// The AW side may issue a burst whenever fewer than eight are waiting for
// their data, which the whole DMA keeps (at most eight outstanding, and a
// response only after the data), and moves the read pointer only while the
// path is idle, which the whole DMA proof checks.
module dma_wlast_fv
  import bdg_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  aw_fire,
    input logic [           4:0] aw_len,
    input logic                  load,
    input logic [           9:0] load_ptr,
    input logic [AXI_DATA_W-1:0] buf_rd_data,
    input logic                  wready
);

  localparam int BUF_BEATS = 768;
  localparam int MAX_OUTSTANDING = 8;
  localparam int LEN_DEPTH = 8;

  logic idle;
  logic buf_rd_en;
  logic [9:0] buf_rd_addr;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;

  bdg_dma_wdata #(
      .BUF_BEATS      (BUF_BEATS),
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .aw_fire    (aw_fire),
      .aw_len     (aw_len),
      .load       (load),
      .load_ptr   (load_ptr),
      .idle       (idle),
      .buf_rd_en  (buf_rd_en),
      .buf_rd_addr(buf_rd_addr),
      .buf_rd_data(buf_rd_data),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .wready     (wready)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Lengths of the bursts whose data has not all gone
  logic [4:0] burst_len[LEN_DEPTH];
  logic [2:0] len_wr;
  logic [2:0] len_rd;
  logic [3:0] pending;
  logic [4:0] w_beat;
  logic w_take;

  assign w_take = wvalid && wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_wr  <= '0;
      len_rd  <= '0;
      pending <= '0;
      w_beat  <= '0;
    end else begin
      if (aw_fire) begin
        burst_len[len_wr] <= aw_len;
        len_wr <= len_wr + 1'b1;
      end
      if (w_take) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
        if (wlast) begin
          len_rd <= len_rd + 1'b1;
        end
      end
      pending <= pending + 4'(aw_fire) - 4'(w_take && wlast);
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      if (aw_fire) begin
        assume (aw_len != '0 && aw_len <= 5'd16);
        assume (pending < 4'(MAX_OUTSTANDING));
      end
      if (load) begin
        assume (idle);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (pending <= 4'(MAX_OUTSTANDING));
      if (wvalid) begin
        assert (pending != '0);
        assert (wlast == (w_beat == burst_len[len_rd] - 1'b1));
      end
    end
  end

  // Induction helpers: the beats in the output FIFO and in flight, the burst
  // being read and the queued lengths line up with the AW lengths
  logic [4:0] queued_len[LEN_DEPTH];
  logic [3:0] queued_count;
  logic [2:0] queued_rd;
  logic [AXI_DATA_W:0] out_mem[4];
  logic [2:0] out_count;
  logic [1:0] out_rd;
  logic [4:0] burst_left;
  logic read_valid_q;
  logic read_last_q;

  assign queued_count = u_dut.u_lengths.count;
  assign queued_rd = u_dut.u_lengths.rd_ptr;
  assign out_count = u_dut.u_out.count;
  assign out_rd = u_dut.u_out.rd_ptr;
  assign burst_left = u_dut.burst_left;
  assign read_valid_q = u_dut.read_valid_q;
  assign read_last_q = u_dut.read_last_q;

  always_comb begin
    for (int k = 0; k < LEN_DEPTH; k++) begin
      queued_len[k] = u_dut.u_lengths.mem[k];
    end
    for (int k = 0; k < 4; k++) begin
      out_mem[k] = u_dut.u_out.mem[k];
    end
  end

`ifdef INDUCTION_HELPERS
  always_comb begin
    logic [3:0] burst;
    logic [4:0] beat;
    logic flag;
    logic [3:0] open_bursts;

    if (rst_n && started) begin
      assert ({1'b0, out_count} + 4'(read_valid_q) <= 4'd4);
      assert (u_dut.u_out.wr_ptr == out_rd + out_count[1:0]);
      assert (queued_count <= 4'(LEN_DEPTH));
      assert (u_dut.u_lengths.wr_ptr == queued_rd + queued_count[2:0]);
      assert (len_wr == len_rd + pending[2:0]);
      assert (w_beat < 5'd16);
      assert (burst_left <= 5'd15);
      for (int k = 0; k < LEN_DEPTH; k++) begin
        if (3'(k) - len_rd < 3'(pending) || pending == 4'd8) begin
          assert (burst_len[k] != '0 && burst_len[k] <= 5'd16);
        end
      end

      // Walk the beats already read, oldest first
      burst = '0;
      beat  = w_beat;
      for (int i = 0; i < 5; i++) begin
        if (i < int'(out_count) + int'(read_valid_q)) begin
          flag = (i < int'(out_count)) ? out_mem[2'(out_rd+2'(i))][AXI_DATA_W] : read_last_q;
          assert (burst < pending);
          assert (flag == (beat == burst_len[3'(len_rd+3'(burst))] - 1'b1));
          if (flag) begin
            burst = burst + 1'b1;
            beat  = '0;
          end else begin
            beat = beat + 1'b1;
          end
        end
      end

      // Then the burst being read and the queued lengths
      open_bursts = burst + 4'(burst_left != '0) + queued_count;
      assert (open_bursts == pending);
      if (burst_left != '0) begin
        assert ({1'b0, burst_left} + {1'b0, beat} == {1'b0, burst_len[3'(len_rd+3'(burst))]});
      end else begin
        assert (beat == '0);
      end
      for (int k = 0; k < LEN_DEPTH; k++) begin
        if (4'(k) < queued_count) begin
          assert (queued_len[3'(queued_rd+3'(k))]
                  == burst_len[3'(len_rd+3'(burst)+3'(burst_left != '0)+3'(k))]);
        end
      end
    end
  end
`endif

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (w_take && wlast && burst_len[len_rd] == 5'd4 && pending == 4'd3);
      cover (w_take && wlast && u_dut.out_count == 3'd4);
    end
  end

endmodule
