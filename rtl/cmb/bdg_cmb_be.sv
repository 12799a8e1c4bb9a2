// Back end of the two-antenna combiner. It follows the window events to choose
// each window's source at its open, passes fe_a's link to the capture ring
// with a fixed latency and fe_b's samples or the weighted sum in their place,
// and pushes one record per window at its end. Counted pairs feed the
// correlators, whose sub-block and block stages measure the remaining phase,
// trend and delay of B and send loop steps to the input side.
module bdg_cmb_be
  import bdg_pkg::*;
  import bdg_cmb_be_pkg::*;
(
    input logic              clk,
    input logic              rx_rst_n,
          bdg_fe_ctl_if.cmb  fe_ctl,
          bdg_win_if.dst     win_a,
          bdg_win_if.dst     win_b,
          bdg_win_if.src     win,
          bdg_cmb_ctl_if.cmb ctl,
          bdg_cmb_rec_if.src rec,
          bdg_cmb_loop_if.be loop
);

  localparam int CMB_BE_LATENCY = 3;
  // A block counts only if no model load came after its last pair. Loads come
  // at most every two clocks, and a block reaches the block stage at most 93
  // clocks after its last pair arrived (32 in the pair queue, 60 in the
  // correlators), so seven bits never wrap back onto a block's own epoch.
  localparam int EPOCH_W = 7;
  localparam int TAG_W = EPOCH_W + CMB_DECIM_W + CMB_SCALE_W;
  localparam int WEIGHTED_W = SAMPLE_W + 17;
  localparam int SUM_W = WEIGHTED_W + 1;

  typedef struct packed {
    logic [EPOCH_W-1:0]     epoch;
    logic [CMB_DECIM_W-1:0] decim;
    logic [CMB_SCALE_W-1:0] freq_scale;
  } tag_t;

  typedef struct packed {
    logic                  valid;
    logic                  sow;
    logic                  in_win;
    logic [BURST_ID_W-1:0] burst_id;
    logic                  eow;
    logic                  cut;
  } link_t;

  logic rst_n;
  assign rst_n = rx_rst_n;

  // Block lengths outside their range act as the nearest end, so the reset
  // value 0 still gives sub-blocks the stages can keep up with
  localparam logic [CMB_LOG2_W-1:0] KS_MIN = 4;
  localparam logic [CMB_LOG2_W-1:0] KS_MAX = 12;
  localparam logic [CMB_LOG2_W-1:0] KB_MAX = 8;

  bdg_cmb_cfg_t cfg;

  always_comb begin
    cfg = ctl.cfg;
    if (ctl.cfg.ks_log2 < KS_MIN) begin
      cfg.ks_log2 = KS_MIN;
    end else if (ctl.cfg.ks_log2 > KS_MAX) begin
      cfg.ks_log2 = KS_MAX;
    end
    if (ctl.cfg.kb_log2 > KB_MAX) begin
      cfg.kb_log2 = KB_MAX;
    end
  end

  // Profile of the latest start
  bdg_cmb_prof_t prof_latched;
  bdg_cmb_prof_t prof_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prof_latched <= '0;
    end else if (fe_ctl.start) begin
      prof_latched <= fe_ctl.cmb_prof;
    end
  end

  assign prof_now = fe_ctl.start ? fe_ctl.cmb_prof : prof_latched;

  // Window state, as the front ends keep it
  logic window_open;
  logic window_end;

  assign window_end = window_open && (fe_ctl.close || fe_ctl.close_cut || fe_ctl.open);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
    end else begin
      window_open <= fe_ctl.open || (window_open && !fe_ctl.close && !fe_ctl.close_cut);
    end
  end

  // Source decision at open
  logic            locked;
  bdg_cmb_source_e source_used;
  logic            fallback;

  always_comb begin
    source_used = CMB_SOURCE_A;
    fallback = 1'b0;
    if (!ctl.cfg.enable) begin
      fallback = prof_now.source == CMB_SOURCE_B || prof_now.source == CMB_SOURCE_SUM;
    end else if (prof_now.source == CMB_SOURCE_B) begin
      source_used = CMB_SOURCE_B;
    end else if (prof_now.source == CMB_SOURCE_SUM) begin
      if (loop.aligned && locked) begin
        source_used = CMB_SOURCE_SUM;
      end else begin
        fallback = 1'b1;
      end
    end
  end

  bdg_cmb_source_e                   window_source;
  logic            [CMB_DECIM_W-1:0] window_decim;
  logic            [CMB_SCALE_W-1:0] window_freq_scale;
  logic                              fallback_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_source <= CMB_SOURCE_A;
      window_decim <= '0;
      window_freq_scale <= '0;
      fallback_event <= 1'b0;
    end else begin
      fallback_event <= fe_ctl.open && fallback;
      if (fe_ctl.open) begin
        window_source <= source_used;
        window_decim <= prof_now.decim;
        window_freq_scale <= prof_now.freq_scale;
      end
    end
  end

  // Window record
  bdg_cmb_rec_t                  record;
  logic         [BURST_ID_W-1:0] record_id;
  bdg_cmb_rec_t                  record_final;

  always_comb begin
    record_final = record;
    record_final.align_err = record.align_err || loop.align_err;
    record_final.delay_err = record.delay_err || loop.delay_err;
    record_final.tau = loop.tau;
    record_final.theta = loop.theta;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record <= '0;
      record_id <= '0;
    end else if (fe_ctl.open) begin
      record_id <= fe_ctl.open_id;
      record.enabled <= ctl.cfg.enable;
      record.source <= source_used;
      record.locked <= locked;
      record.aligned <= loop.aligned;
      record.fallback <= fallback;
      record.align_err <= 1'b0;
      record.delay_err <= 1'b0;
      record.tau <= '0;
      record.theta <= '0;
    end else if (window_open) begin
      record.align_err <= record_final.align_err;
      record.delay_err <= record_final.delay_err;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec.valid <= 1'b0;
      rec.burst_id <= '0;
      rec.rec <= '0;
    end else begin
      rec.valid <= window_end;
      if (window_end) begin
        rec.burst_id <= record_id;
        rec.rec <= record_final;
      end
    end
  end

  // Pairs into the correlators; a discard restarts the numbering at the next
  // counted pair
  logic [EPOCH_W-1:0] epoch;
  logic               counted;
  logic               restart_pending;
  logic               push_restart;
  tag_t               push_tag;

  assign counted = win_a.valid && win_a.in_win && ctl.cfg.enable && loop.aligned;
  assign push_restart = restart_pending || win_a.eow || ctl.model_load;
  assign push_tag = '{epoch: epoch, decim: window_decim, freq_scale: window_freq_scale};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
      restart_pending <= 1'b1;
    end else begin
      if (ctl.model_load) begin
        epoch <= epoch + 1'b1;
      end
      if (counted) begin
        restart_pending <= 1'b0;
      end else if (push_restart || (win_a.valid && win_a.in_win)) begin
        restart_pending <= 1'b1;
      end
    end
  end

  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          corr_lost;
  logic                          sub_busy;
  logic                          block_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          sub_valid;
  logic                          sub_first;
  logic                          sub_last;
  logic signed [    CMB_R_W-1:0] r0_i;
  logic signed [    CMB_R_W-1:0] r0_q;
  logic signed [    CMB_R_W-1:0] rp_i;
  logic signed [    CMB_R_W-1:0] rp_q;
  logic signed [    CMB_R_W-1:0] rm_i;
  logic signed [    CMB_R_W-1:0] rm_q;
  logic        [CMB_POWER_W-1:0] sub_power_a;
  logic        [CMB_POWER_W-1:0] sub_power_b;
  logic        [      TAG_W-1:0] sub_tag;
  logic        [ CMB_LOG2_W-1:0] sub_ks;
  logic        [ CMB_LOG2_W-1:0] sub_kb;

  bdg_cmb_be_corr #(
      .TAG_W(TAG_W)
  ) u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .ks_log2     (cfg.ks_log2),
      .kb_log2     (cfg.kb_log2),
      .push        (counted),
      .push_restart(push_restart),
      .push_a      (win_a.sample),
      .push_b      (win_b.sample),
      .push_tag    (push_tag),
      .lost        (corr_lost),
      .sub_valid   (sub_valid),
      .sub_first   (sub_first),
      .sub_last    (sub_last),
      .r0_i        (r0_i),
      .r0_q        (r0_q),
      .rp_i        (rp_i),
      .rp_q        (rp_q),
      .rm_i        (rm_i),
      .rm_q        (rm_q),
      .power_a     (sub_power_a),
      .power_b     (sub_power_b),
      .tag         (sub_tag),
      .sub_ks      (sub_ks),
      .sub_kb      (sub_kb)
  );

  logic                              block_valid;
  logic        [   CMB_NC_SUM_W-1:0] noncoherent;
  logic        [  CMB_MAG_SUM_W-1:0] late_sum;
  logic        [  CMB_MAG_SUM_W-1:0] early_sum;
  logic signed [ CMB_COHERENT_W-1:0] coherent_i;
  logic signed [ CMB_COHERENT_W-1:0] coherent_q;
  logic signed [CMB_PHASE_SUM_W-1:0] phase_total;
  logic        [    CMB_ANGLE_W-1:0] trend;
  logic signed [    CMB_PLAIN_W-1:0] plain_i;
  logic signed [    CMB_PLAIN_W-1:0] plain_q;
  logic        [    CMB_POWER_W-1:0] block_power_a;
  logic        [    CMB_POWER_W-1:0] block_power_b;
  logic        [          TAG_W-1:0] block_tag_bits;
  logic        [     CMB_LOG2_W-1:0] block_ks;
  logic        [     CMB_LOG2_W-1:0] block_kb;
  tag_t                              block_tag;

  bdg_cmb_be_sub #(
      .TAG_W(TAG_W)
  ) u_sub (
      .clk        (clk),
      .rst_n      (rst_n),
      .sub_valid  (sub_valid),
      .sub_first  (sub_first),
      .sub_last   (sub_last),
      .r0_i       (r0_i),
      .r0_q       (r0_q),
      .rp_i       (rp_i),
      .rp_q       (rp_q),
      .rm_i       (rm_i),
      .rm_q       (rm_q),
      .sub_power_a(sub_power_a),
      .sub_power_b(sub_power_b),
      .sub_tag    (sub_tag),
      .sub_ks     (sub_ks),
      .sub_kb     (sub_kb),
      .busy       (sub_busy),
      .block_valid(block_valid),
      .noncoherent(noncoherent),
      .late_sum   (late_sum),
      .early_sum  (early_sum),
      .coherent_i (coherent_i),
      .coherent_q (coherent_q),
      .phase_total(phase_total),
      .trend      (trend),
      .plain_i    (plain_i),
      .plain_q    (plain_q),
      .power_a    (block_power_a),
      .power_b    (block_power_b),
      .tag        (block_tag_bits),
      .block_ks   (block_ks),
      .block_kb   (block_kb)
  );

  assign block_tag = block_tag_bits;

  logic lock_event;
  logic unlock_event;
  logic signed [31:0] status_r0_i;
  logic signed [31:0] status_r0_q;
  logic [31:0] status_power_a;
  logic [31:0] status_power_b;
  logic [31:0] blocks;

  bdg_cmb_be_block u_block (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .clear         (ctl.model_load),
      .block_valid   (block_valid),
      .block_current (block_tag.epoch == epoch),
      .noncoherent   (noncoherent),
      .late_sum      (late_sum),
      .early_sum     (early_sum),
      .coherent_i    (coherent_i),
      .coherent_q    (coherent_q),
      .phase_total   (phase_total),
      .trend         (trend),
      .plain_i       (plain_i),
      .plain_q       (plain_q),
      .power_a       (block_power_a),
      .power_b       (block_power_b),
      .decim         (block_tag.decim),
      .block_ks      (block_ks),
      .block_kb      (block_kb),
      .freq_scale    (block_tag.freq_scale),
      .busy          (block_busy),
      .update        (loop.update),
      .tau_step      (loop.tau_step),
      .theta_step    (loop.theta_step),
      .freq_step     (loop.freq_step),
      .freq_corr     (loop.freq_corr),
      .locked        (locked),
      .lock_event    (lock_event),
      .unlock_event  (unlock_event),
      .r0_i          (status_r0_i),
      .r0_q          (status_r0_q),
      .status_power_a(status_power_a),
      .status_power_b(status_power_b),
      .blocks        (blocks)
  );

  // Status and events
  always_comb begin
    ctl.status.aligned = loop.aligned;
    ctl.status.locked = locked;
    ctl.status.tau = loop.tau;
    ctl.status.theta = loop.theta;
    ctl.status.freq_corr = loop.freq_corr;
    ctl.status.r0_i = status_r0_i;
    ctl.status.r0_q = status_r0_q;
    ctl.status.power_a = status_power_a;
    ctl.status.power_b = status_power_b;
    ctl.status.blocks = blocks;
    ctl.evt.align_err = loop.align_err;
    ctl.evt.delay_err = loop.delay_err;
    ctl.evt.lock = lock_event;
    ctl.evt.unlock = unlock_event;
    ctl.evt.fallback = fallback_event;
  end

  // Output: weights, sum, then rounding and the source's choice
  link_t                            link         [CMB_BE_LATENCY-1];
  bdg_cmb_source_e                  select1;
  bdg_cmb_source_e                  select2;
  bdg_sample_t                      a1;
  bdg_sample_t                      b1;
  bdg_sample_t                      a2;
  bdg_sample_t                      b2;
  logic signed     [WEIGHTED_W-1:0] weighted_a_i;
  logic signed     [WEIGHTED_W-1:0] weighted_a_q;
  logic signed     [WEIGHTED_W-1:0] weighted_b_i;
  logic signed     [WEIGHTED_W-1:0] weighted_b_q;
  logic signed     [     SUM_W-1:0] sum_i;
  logic signed     [     SUM_W-1:0] sum_q;
  bdg_sample_t                      combined;

  function automatic logic signed [SAMPLE_W-1:0] round_sat(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-16:0] scaled;
    scaled = (SUM_W - 15)'(value >>> 15);
    if (scaled > (SUM_W - 15)'(2 ** (SAMPLE_W - 1) - 1)) begin
      return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    end else if (scaled < -(SUM_W - 15)'(2 ** (SAMPLE_W - 1))) begin
      return SAMPLE_W'(-(2 ** (SAMPLE_W - 1)));
    end
    return SAMPLE_W'(scaled);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link <= '{default: '0};
    end else begin
      link[0] <= '{
          valid: win_a.valid,
          sow: win_a.sow,
          in_win: win_a.in_win,
          burst_id: win_a.burst_id,
          eow: win_a.eow,
          cut: win_a.cut
      };
      for (int stage = 1; stage < CMB_BE_LATENCY - 1; stage++) begin
        link[stage] <= link[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    select1 <= win_a.in_win ? window_source : CMB_SOURCE_A;
    a1 <= win_a.sample;
    b1 <= win_b.sample;
    weighted_a_i <= signed'({1'b0, ctl.cfg.w_a}) * win_a.sample.i;
    weighted_a_q <= signed'({1'b0, ctl.cfg.w_a}) * win_a.sample.q;
    weighted_b_i <= signed'({1'b0, ctl.cfg.w_b}) * win_b.sample.i;
    weighted_b_q <= signed'({1'b0, ctl.cfg.w_b}) * win_b.sample.q;
    select2 <= select1;
    a2 <= a1;
    b2 <= b1;
    sum_i <= SUM_W'(weighted_a_i) + SUM_W'(weighted_b_i) + SUM_W'(2 ** 14);
    sum_q <= SUM_W'(weighted_a_q) + SUM_W'(weighted_b_q) + SUM_W'(2 ** 14);
  end

  assign combined.i = round_sat(sum_i);
  assign combined.q = round_sat(sum_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.valid <= 1'b0;
      win.sow <= 1'b0;
      win.in_win <= 1'b0;
      win.burst_id <= '0;
      win.eow <= 1'b0;
      win.cut <= 1'b0;
    end else begin
      win.valid <= link[CMB_BE_LATENCY-2].valid;
      win.sow <= link[CMB_BE_LATENCY-2].sow;
      win.in_win <= link[CMB_BE_LATENCY-2].in_win;
      win.burst_id <= link[CMB_BE_LATENCY-2].burst_id;
      win.eow <= link[CMB_BE_LATENCY-2].eow;
      win.cut <= link[CMB_BE_LATENCY-2].cut;
    end
  end

  always_ff @(posedge clk) begin
    case (select2)
      CMB_SOURCE_B: win.sample <= b2;
      CMB_SOURCE_SUM: win.sample <= combined;
      default: win.sample <= a2;
    endcase
  end

endmodule
