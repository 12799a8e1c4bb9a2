// Input side of the combiner. Both ports are written into their own delay
// lines, and every A beat reads one pair: A at the reference delay D and B
// at D - tau through the Farrow interpolator and the fringe rotator. The pair
// leaves CMB_LATENCY clocks after the A beat with one valid for both front
// ends. A never waits and never depends on B, the marks or the models.
module bdg_cmb_in
  import bdg_pkg::*;
#(
    parameter int LINE_SAMPLES = 16384
) (
    input logic clk,
    input logic rst_n,
    input logic rx_rst_n,

    input logic [TIME_W-1:0] time_now,

    input  logic                 a_valid,
    output logic                 a_ready,
    input  logic [2*IQ_IN_W-1:0] a_data,
    input  logic                 a_mark,

    input  logic                 b_valid,
    output logic                 b_ready,
    input  logic [2*IQ_IN_W-1:0] b_data,
    input  logic                 b_mark,

    output logic                 fe_valid,
    output logic [2*IQ_IN_W-1:0] fe_a_data,
    output logic [2*IQ_IN_W-1:0] fe_b_data,

    input logic window_open,
    input logic window_close,
    input logic window_cut,

    input logic                            enable,
    input logic           [CMB_DREF_W-1:0] d_ref,
    input bdg_cmb_model_t                  model,
    input logic                            model_load,

    bdg_cmb_loop_if.in loop
);

  localparam int IQ_W = 2 * IQ_IN_W;
  localparam int INDEX_W = 32;
  localparam int LINE_W = $clog2(LINE_SAMPLES);
  localparam int SAT_W = LINE_W + 1;
  localparam int DELAY_MAX = LINE_SAMPLES - 128;
  localparam int REACH = LINE_SAMPLES - 32;
  localparam int OFFSET_W = LINE_W + 2;
  localparam int RAW_W = 18;
  localparam int REFILL = 8;
  localparam int REFILL_W = $clog2(REFILL);
  localparam int THETA_LEAD = 5;
  localparam int FLAG_STAGES = CMB_LATENCY - 1;
  localparam int A_STAGES = CMB_LATENCY - 3;
  localparam int B_STAGES = CMB_LATENCY - 12;

  logic a_beat;
  logic b_beat;

  assign a_ready = rx_rst_n;
  assign b_ready = rx_rst_n;
  assign a_beat  = a_valid && rx_rst_n;
  assign b_beat  = b_valid && rx_rst_n;

  // Reference delay in use, changed only outside windows
  logic window;
  logic [CMB_DREF_W-1:0] delay;
  logic [CMB_DREF_W-1:0] delay_next;
  logic [CMB_DREF_W-1:0] delay_limited;

  // The limit is registered, because the delay clamp behind it is long
  assign delay_next = (!window || window_close || window_cut || !rx_rst_n) ? delay_limited : delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window <= 1'b0;
      delay <= '0;
      delay_limited <= '0;
    end else begin
      delay_limited <= d_ref > CMB_DREF_W'(DELAY_MAX) ? CMB_DREF_W'(DELAY_MAX) : d_ref;
      delay <= delay_next;
      if (!rx_rst_n) begin
        window <= 1'b0;
      end else if (window_open) begin
        window <= 1'b1;
      end else if (window_close || window_cut) begin
        window <= 1'b0;
      end
    end
  end

  // Models and loop corrections
  logic signed [CMB_TAU_W-1:0] tau_early;
  logic [CMB_THETA_W-1:0] theta;

  bdg_cmb_in_model u_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_rst_n  (rx_rst_n),
      .time_now  (time_now),
      .model     (model),
      .model_load(model_load),
      .update    (loop.update && rx_rst_n),
      .tau_step  (loop.tau_step),
      .theta_step(loop.theta_step),
      .freq_step (loop.freq_step),
      .tau       (tau_early),
      .theta     (theta),
      .freq_corr (loop.freq_corr)
  );

  // Delay clamp for the next clock: floor(tau / 2^16) - D kept in
  // [-DELAY_MAX, -2]
  logic signed [RAW_W-1:0] shift_raw;
  logic signed [OFFSET_W:0] shift_next;
  logic [15:0] mu_next;
  logic low_next;
  logic high_next;
  logic signed [OFFSET_W:0] shift;
  logic [15:0] mu;
  logic clamped;
  logic signed [CMB_TAU_W-1:0] tau_clamped;

  always_comb begin
    shift_raw = RAW_W'($signed(tau_early[31:16])) - $signed({2'b00, delay_next});
    low_next = shift_raw < -RAW_W'(DELAY_MAX);
    high_next = shift_raw > -RAW_W'(2);
    shift_next = low_next ? -(OFFSET_W + 1)'(DELAY_MAX) : high_next ? -(OFFSET_W + 1)'(2) :
        (OFFSET_W + 1)'(shift_raw);
    mu_next = low_next ? 16'd0 : high_next ? 16'hFFFF : tau_early[15:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clamped <= 1'b0;
    end else begin
      clamped <= low_next || high_next;
    end
    shift <= shift_next;
    mu <= mu_next;
    tau_clamped <= {16'(shift_next) + delay_next, mu_next};
  end

  always_ff @(posedge clk) begin
    loop.tau   <= tau_clamped;
    loop.theta <= theta;
  end

  // Beat counts and alignment
  logic [INDEX_W-1:0] a_count;
  logic [INDEX_W-1:0] b_count;
  logic [  SAT_W-1:0] a_count_sat;
  logic [  SAT_W-1:0] b_count_sat;
  logic [INDEX_W-1:0] offset;

  bdg_cmb_in_align #(
      .INDEX_W(INDEX_W),
      .SAT_W  (SAT_W)
  ) u_align (
      .clk        (clk),
      .rst_n      (rx_rst_n),
      .enable     (enable),
      .a_beat     (a_beat),
      .a_mark     (a_mark),
      .b_beat     (b_beat),
      .b_mark     (b_mark),
      .a_count    (a_count),
      .b_count    (b_count),
      .a_count_sat(a_count_sat),
      .b_count_sat(b_count_sat),
      .aligned    (loop.aligned),
      .offset     (offset),
      .align_err  (loop.align_err)
  );

  // Unaligned at some clock since the last beat
  logic unaligned_seen;

  always_ff @(posedge clk) begin
    if (!rx_rst_n) begin
      unaligned_seen <= 1'b1;
    end else if (a_beat) begin
      unaligned_seen <= !loop.aligned;
    end else if (!loop.aligned) begin
      unaligned_seen <= 1'b1;
    end
  end

  // Read points of the beat
  logic s1_valid;
  logic s1_started;
  logic s1_a_ok;
  logic s1_aligned;
  logic s1_unaligned_seen;
  logic [INDEX_W-1:0] s1_a_first;
  logic [INDEX_W-1:0] s1_b_first;
  logic [INDEX_W-1:0] s1_point;
  logic [INDEX_W-1:0] s1_b_count;
  logic [SAT_W:0] s1_b_sat;
  logic [CMB_DREF_W-1:0] s1_delay;
  logic [15:0] s1_mu;
  logic [CMB_THETA_W-1:0] s1_theta;

  always_ff @(posedge clk) begin
    if (!rx_rst_n) begin
      s1_valid <= 1'b0;
      loop.delay_err <= 1'b0;
    end else begin
      s1_valid <= a_beat;
      loop.delay_err <= a_beat && clamped && enable;
    end
  end

  always_ff @(posedge clk) begin
    if (a_beat) begin
      s1_started <= a_count_sat != '0;
      s1_a_ok <= a_count_sat >= SAT_W'(delay);
      s1_aligned <= loop.aligned;
      s1_unaligned_seen <= unaligned_seen;
      s1_a_first <= a_count - INDEX_W'(delay);
      s1_b_first <= a_count + INDEX_W'(shift - (OFFSET_W + 1)'(1)) - offset;
      s1_point <= a_count + INDEX_W'(shift);
      s1_b_count <= b_count + INDEX_W'(b_beat);
      s1_b_sat <= (SAT_W + 1)'(b_count_sat) + (SAT_W + 1)'(b_beat);
      s1_delay <= delay;
      s1_mu <= mu;
      s1_theta <= theta;
    end
  end

  // Jumps, refills and B's samples in the line
  logic [INDEX_W-1:0] point_last;
  logic [CMB_DREF_W-1:0] delay_last;
  logic [INDEX_W-1:0] point_step;
  logic [CMB_DREF_W-1:0] delay_step;
  logic [INDEX_W-1:0] b_span;
  logic b_in_line;
  logic a_jump;
  logic b_jump;
  logic [REFILL_W-1:0] a_refill;
  logic [REFILL_W-1:0] b_refill;
  logic a_ok;
  logic b_ok;

  always_comb begin
    point_step = s1_point - point_last;
    delay_step = s1_delay - delay_last;
    b_span = s1_b_count - s1_b_first;
    b_in_line = b_span >= INDEX_W'(4) && b_span <= INDEX_W'(REACH) && b_span <= INDEX_W'(s1_b_sat);
    a_jump = s1_started && delay_step != '0 && delay_step != CMB_DREF_W'(1) && delay_step != '1;
    b_jump = s1_aligned && (s1_unaligned_seen || point_step > INDEX_W'(2));
    a_ok = s1_valid && s1_a_ok && !a_jump && a_refill == '0;
    b_ok = s1_valid && s1_aligned && b_in_line && !b_jump && b_refill == '0;
  end

  always_ff @(posedge clk) begin
    if (!rx_rst_n) begin
      a_refill <= '0;
      b_refill <= '0;
    end else if (s1_valid) begin
      a_refill <= a_jump ? REFILL_W'(REFILL - 1) : a_refill == '0 ? '0 : a_refill - 1'b1;
      b_refill <= b_jump ? REFILL_W'(REFILL - 1) : b_refill == '0 ? '0 : b_refill - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      point_last <= s1_point;
      delay_last <= s1_delay;
    end
  end

  // Lines
  logic [IQ_W-1:0] a_tap;
  logic [3:0][IQ_W-1:0] b_taps;
  // Served flags and write counts are for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic a_served;
  logic [3:0] b_served;
  logic [INDEX_W-1:0] a_written;
  logic [INDEX_W-1:0] b_written;
  /* verilator lint_on UNUSEDSIGNAL */

  bdg_cmb_in_line #(
      .LINE_SAMPLES(LINE_SAMPLES),
      .WIDTH       (IQ_W),
      .TAPS        (1),
      .INDEX_W     (INDEX_W)
  ) u_line_a (
      .clk       (clk),
      .rst_n     (rx_rst_n),
      .wr_valid  (a_beat),
      .wr_data   (a_data),
      .rd_valid  (s1_valid),
      .rd_first  (s1_a_first),
      .tap_data  (a_tap),
      .tap_served(a_served),
      .count     (a_written)
  );

  bdg_cmb_in_line #(
      .LINE_SAMPLES(LINE_SAMPLES),
      .WIDTH       (IQ_W),
      .TAPS        (4),
      .INDEX_W     (INDEX_W)
  ) u_line_b (
      .clk       (clk),
      .rst_n     (rx_rst_n),
      .wr_valid  (b_beat),
      .wr_data   (b_data),
      .rd_valid  (s1_valid),
      .rd_first  (s1_b_first),
      .tap_data  (b_taps),
      .tap_served(b_served),
      .count     (b_written)
  );

  // Flags and phase down to the output
  logic [FLAG_STAGES-1:0] valid_pipe;
  logic [FLAG_STAGES-1:0] a_ok_pipe;
  logic [FLAG_STAGES-1:0] b_ok_pipe;
  logic [15:0] mu_pipe[2];
  logic [CMB_THETA_W-1:0] theta_pipe[THETA_LEAD];

  always_ff @(posedge clk) begin
    if (!rx_rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[FLAG_STAGES-2:0], s1_valid};
    end
  end

  always_ff @(posedge clk) begin
    a_ok_pipe <= {a_ok_pipe[FLAG_STAGES-2:0], a_ok};
    b_ok_pipe <= {b_ok_pipe[FLAG_STAGES-2:0], b_ok};
    mu_pipe[0] <= s1_mu;
    mu_pipe[1] <= mu_pipe[0];
    theta_pipe[0] <= s1_theta;
    for (int stage = 1; stage < THETA_LEAD; stage++) begin
      theta_pipe[stage] <= theta_pipe[stage-1];
    end
  end

  // B: Farrow per rail, then the rotator
  logic signed [IQ_IN_W-1:0] farrow_i;
  logic signed [IQ_IN_W-1:0] farrow_q;
  logic signed [IQ_IN_W-1:0] rotated_i;
  logic signed [IQ_IN_W-1:0] rotated_q;

  bdg_cmb_in_farrow u_farrow_i (
      .clk       (clk),
      .tap_before(b_taps[0][IQ_IN_W-1:0]),
      .tap_at    (b_taps[1][IQ_IN_W-1:0]),
      .tap_after (b_taps[2][IQ_IN_W-1:0]),
      .tap_second(b_taps[3][IQ_IN_W-1:0]),
      .mu        (mu_pipe[1]),
      .value     (farrow_i)
  );

  bdg_cmb_in_farrow u_farrow_q (
      .clk       (clk),
      .tap_before(b_taps[0][IQ_W-1:IQ_IN_W]),
      .tap_at    (b_taps[1][IQ_W-1:IQ_IN_W]),
      .tap_after (b_taps[2][IQ_W-1:IQ_IN_W]),
      .tap_second(b_taps[3][IQ_W-1:IQ_IN_W]),
      .mu        (mu_pipe[1]),
      .value     (farrow_q)
  );

  bdg_cmb_in_rotator u_rotator (
      .clk  (clk),
      .theta(theta_pipe[THETA_LEAD-1]),
      .in_i (farrow_i),
      .in_q (farrow_q),
      .out_i(rotated_i),
      .out_q(rotated_q)
  );

  // Output alignment; the last stage puts in the zeros
  logic [IQ_W-1:0] a_pipe[A_STAGES];
  logic [IQ_W-1:0] b_pipe[B_STAGES];

  always_ff @(posedge clk) begin
    a_pipe[0] <= a_tap;
    for (int stage = 1; stage < A_STAGES - 1; stage++) begin
      a_pipe[stage] <= a_pipe[stage-1];
    end
    a_pipe[A_STAGES-1] <= a_ok_pipe[FLAG_STAGES-2] ? a_pipe[A_STAGES-2] : '0;
    b_pipe[0] <= {rotated_q, rotated_i};
    for (int stage = 1; stage < B_STAGES - 1; stage++) begin
      b_pipe[stage] <= b_pipe[stage-1];
    end
    b_pipe[B_STAGES-1] <= b_ok_pipe[FLAG_STAGES-2] ? b_pipe[B_STAGES-2] : '0;
  end

  assign fe_valid  = valid_pipe[FLAG_STAGES-1] && rx_rst_n;
  assign fe_a_data = a_pipe[A_STAGES-1];
  assign fe_b_data = b_pipe[B_STAGES-1];

endmodule
