// A combiner delay line serves every read that the specification calls
// available with exactly the samples written at those indices, and its RAM
// is never read at a word that is not yet written or already overwritten.
// One watched sample (any index, any value) stands for all of them. With
// A_PATH set the reads are A's: one tap per beat, a clock after the beat, at
// the beat's index minus a delay that may change at any time.
module cmb_line_fv #(
    parameter int LINE_SAMPLES = 32,
    parameter int WIDTH = 1,
    parameter int TAPS = 4,
    parameter int INDEX_W = 7,
    parameter int HISTORY = 8,
    parameter bit A_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic               wr_valid,
    input logic [  WIDTH-1:0] wr_data,
    input logic               rd_free,
    input logic [INDEX_W-1:0] rd_free_first,
    input logic [INDEX_W-1:0] a_delay,
    input logic [INDEX_W-1:0] watch_index
);

  localparam int WORDS = LINE_SAMPLES / 4;
  localparam int WORD_W = INDEX_W - 2;
  localparam int REACH = LINE_SAMPLES - HISTORY;
  localparam int REFILL = 8;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (started || !rst_n);
  end

  // Reads: free, or A's one clock after each beat
  logic [INDEX_W-1:0] count;
  logic beat_last;
  logic [INDEX_W-1:0] beat_index;
  logic rd_valid;
  logic [INDEX_W-1:0] rd_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_last <= 1'b0;
    end else begin
      beat_last <= wr_valid;
    end
    beat_index <= count;
  end

  assign rd_valid = A_PATH ? beat_last : rd_free;
  assign rd_first = A_PATH ? beat_index - a_delay : rd_free_first;

  logic [TAPS-1:0][WIDTH-1:0] tap_data;
  logic [TAPS-1:0] tap_served;

  bdg_cmb_in_line #(
      .LINE_SAMPLES(LINE_SAMPLES),
      .WIDTH       (WIDTH),
      .TAPS        (TAPS),
      .INDEX_W     (INDEX_W),
      .HISTORY     (HISTORY)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (wr_valid),
      .wr_data   (wr_data),
      .rd_valid  (rd_valid),
      .rd_first  (rd_first),
      .tap_data  (tap_data),
      .tap_served(tap_served),
      .count     (count)
  );

  // The counts stay far from wrapping within the bound
  always_comb begin
    assume (count < INDEX_W'(2 ** (INDEX_W - 1)));
    if (A_PATH) begin
      assume (a_delay <= INDEX_W'(REACH - 1));
    end
  end

  // Availability and refills as the specification gives them
  logic [INDEX_W-1:0] span;
  logic [INDEX_W-1:0] step;
  logic [INDEX_W-1:0] first_last;
  logic [INDEX_W-1:0] delay_last;
  logic [INDEX_W-1:0] delay_step;
  logic seen;
  logic jump;
  logic [3:0] refill;
  logic available;

  always_comb begin
    span = count - rd_first;
    step = rd_first - first_last;
    delay_step = a_delay - delay_last;
    available = span >= INDEX_W'(A_PATH ? 1 : TAPS) && span <= INDEX_W'(REACH) && span <= count;
    if (A_PATH) begin
      jump = seen && delay_step != '0 && delay_step != INDEX_W'(1) && delay_step != '1;
    end else begin
      jump = !seen || step > INDEX_W'(2);
    end
  end

  logic ok;
  logic [1:0] ok_pipe;
  logic [INDEX_W-1:0] first_pipe[2];

  assign ok = rd_valid && available && !jump && refill == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
      refill <= '0;
      ok_pipe <= '0;
    end else begin
      ok_pipe <= {ok_pipe[0], ok};
      if (rd_valid) begin
        seen   <= 1'b1;
        refill <= jump ? 4'(REFILL - 1) : refill == '0 ? '0 : refill - 1'b1;
      end
    end
    if (rd_valid) begin
      first_last <= rd_first;
      delay_last <= a_delay;
    end
    first_pipe[0] <= rd_first;
    first_pipe[1] <= first_pipe[0];
  end

  // Watched sample, free but fixed for the run
  logic [INDEX_W-1:0] watch_index_q;
  logic [WIDTH-1:0] watch_data;
  logic watch_written;

  always_ff @(posedge clk) begin
    watch_index_q <= watch_index;
  end

  always_comb begin
    if (started) begin
      assume (watch_index == watch_index_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_written <= 1'b0;
    end else if (wr_valid && count == watch_index) begin
      watch_written <= 1'b1;
    end
    if (wr_valid && count == watch_index) begin
      watch_data <= wr_data;
    end
  end

  // Served taps carry the written samples
  always_ff @(posedge clk) begin
    if (rst_n && started && ok_pipe[1]) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        if (!A_PATH || tap == 0) begin
          assert (tap_served[tap]);
          if (first_pipe[1] + INDEX_W'(tap) == watch_index) begin
            assert (watch_written);
            assert (tap_data[tap] == watch_data);
          end
        end
      end
    end
  end

  // Shadow of the RAM: which word each address holds
  logic [WORD_W-1:0] shadow_word  [WORDS];
  logic [ WORDS-1:0] shadow_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else if (u_dut.ram_en && u_dut.ram_we) begin
      shadow_valid[u_dut.ram_addr] <= 1'b1;
      shadow_word[u_dut.ram_addr]  <= u_dut.words_written;
    end
  end

  always_comb begin
    if (rst_n && started && u_dut.ram_en) begin
      if (u_dut.ram_we) begin
        assert (u_dut.words_written != u_dut.words_done);
        assert (count - {u_dut.words_written, 2'b00} <= INDEX_W'(HISTORY));
      end else begin
        assert (shadow_valid[u_dut.ram_addr]);
        assert (shadow_word[u_dut.ram_addr] == u_dut.base + WORD_W'(u_dut.fetch_slot));
      end
    end
  end

  // Covers
  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      cover (ok_pipe[1] && first_pipe[1] == watch_index && count > INDEX_W'(LINE_SAMPLES));
      cover (ok_pipe[1] && count - first_pipe[1] > INDEX_W'(HISTORY + 4));
      cover (u_dut.fetch && u_dut.write_due);
    end
  end

endmodule
