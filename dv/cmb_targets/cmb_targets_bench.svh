// Stimulus, monitors and window control of the combiner target harness

int errors = 0;
int checks = 0;
bdg_rng rng;
cmb_source src;

function automatic void fail(string text);
  errors++;
  $error("%s", text);
endfunction

// Clocks since the last receive reset, the time counter and the watchdog
longint cycle;
longint watchdog_limit = 20_000_000;
longint clocks_total = 0;
initial time_now = 64'h0000_0123_4567_0000;
always @(posedge clk) begin
  time_now <= time_now + 1;
  clocks_total <= clocks_total + 1;
  if (clocks_total > watchdog_limit) $fatal(1, "watchdog: %0d clocks", clocks_total);
end

// Beat schedule: A beat j is offered in clock ceil((j + 1) den / num) - 1 after the receive
// reset, B's beat of the same instant skew clocks later
int rate_num = 8;
int rate_den = 17;
int skew = 0;
longint mark_period = 4096;
longint mark_first = 1000;
bit ports_on = 0;

function automatic longint a_clock(longint j);
  return (longint'(rate_den) * (j + 1) + rate_num - 1) / rate_num - 1;
endfunction

function automatic bit a_beat_in(longint c);
  return ((c + 1) * rate_num) / rate_den > (c * rate_num) / rate_den;
endfunction

// Front-end profile: CIC ratio R, halfband, and the group delay D in input samples
int cic_ratio = 1;
bit hb_enable = 1;
bdg_profile_cfg prof_cfg;

function automatic int decim();
  return cic_ratio * (hb_enable ? 2 : 1);
endfunction

// Input sample, counted from fe input 0, around which output n is centred
function automatic longint output_centre(longint n);
  longint taken;
  longint delay2;
  taken  = hb_enable ? (2 * n + 1) * cic_ratio + cic_ratio - 1 : n * cic_ratio + cic_ratio - 1;
  delay2 = 5 * (cic_ratio - 1) + 32 * cic_ratio + 26 * cic_ratio * (hb_enable ? 1 : 0);
  if (delay2 % 2 != 0) $fatal(1, "group delay of R = %0d is not a whole sample", cic_ratio);
  return taken - delay2 / 2;
endfunction

// Port drivers. A's samples stay in a history for the check of the A path.
longint a_next;
longint b_next;
bit [31:0] a_history[LineSamples];

always @(posedge clk) begin
  if (!rx_rst_n || !ports_on) begin
    a_tvalid <= 1'b0;
    a_tuser  <= 1'b0;
    a_tdata  <= '0;
    b_tvalid <= 1'b0;
    b_tuser  <= 1'b0;
    b_tdata  <= '0;
  end else begin
    a_tvalid <= 1'b0;
    a_tuser  <= 1'b0;
    b_tvalid <= 1'b0;
    b_tuser  <= 1'b0;
    if (a_beat_in(cycle)) begin
      a_history[a_next%LineSamples] = src.sample_a(a_next);
      a_tvalid <= 1'b1;
      a_tdata  <= a_history[a_next%LineSamples];
      a_tuser  <= (a_next >= mark_first && (a_next - mark_first) % mark_period == 0);
      a_next++;
    end
    while (a_clock(b_next) + skew < 0) b_next++;
    if (a_clock(b_next) + skew == cycle) begin
      b_tvalid <= 1'b1;
      b_tdata  <= src.sample_b(b_next);
      b_tuser  <= (b_next >= mark_first && (b_next - mark_first) % mark_period == 0);
      b_next++;
    end
  end
end

always @(posedge clk) begin
  if (!rx_rst_n) cycle <= 0;
  else if (ports_on) cycle <= cycle + 1;
end

// Pairs to the front ends. Pair m carries A sample m - D_ref (zero for the first D_ref), which
// the specification gives exactly, and B read at A-index m - D_ref + tau turned by -theta.
int d_ref = 8192;
longint pairs;
longint start_pair;
int a_path_errors;
bit a_path_reported;

always @(posedge clk) begin
  if (!rx_rst_n) begin
    pairs <= 0;
  end else begin
    if (fe_ctl_fe.start) start_pair <= pairs;
    if (fe_valid) begin
      checks++;
      if (fe_a_data !== ((pairs >= d_ref) ? a_history[(pairs-d_ref)%LineSamples] : 32'h0)) begin
        a_path_errors++;
        if (!a_path_reported)
          fail($sformatf(
               "pair %0d: A to the front end %08h, expected %08h",
               pairs,
               fe_a_data,
               (pairs >= d_ref) ? a_history[(pairs-d_ref)%LineSamples] : 32'h0
               ));
        a_path_reported = 1;
      end
      pairs <= pairs + 1;
    end
  end
end

// B sample that pair m should read: b - tau(b) = m - D_ref
function automatic real b_needed(longint m);
  real b;
  b = real'(m - d_ref);
  repeat (3) b = real'(m - d_ref) + src.tau(b);
  return b;
endfunction

// Front-end outputs. n counts fe_a's outputs since the start; window samples are kept by
// burst id for the measured windows.
longint out_a;
longint sow_n[int];
int measure_id = -1;
int win_a_i[$];
int win_a_q[$];
int win_b_i[$];
int win_b_q[$];
int win_c_i[$];
int win_c_q[$];
bit sow_c_seen;
int eow_count;

always @(posedge clk) begin
  if (!rx_rst_n) begin
    out_a <= 0;
  end else begin
    if (win_a.valid) begin
      if (win_a.sow) sow_n[int'(win_a.burst_id)] = out_a;
      if (win_a.in_win && int'(win_a.burst_id) == measure_id) begin
        win_a_i.push_back(int'(win_a.sample.i));
        win_a_q.push_back(int'(win_a.sample.q));
      end
      out_a <= out_a + 1;
    end
    if (win_b.valid && win_b.in_win && int'(win_b.burst_id) == measure_id) begin
      win_b_i.push_back(int'(win_b.sample.i));
      win_b_q.push_back(int'(win_b.sample.q));
    end
    if (win.valid && win.in_win && int'(win.burst_id) == measure_id) begin
      if (win.sow) sow_c_seen = 1;
      win_c_i.push_back(int'(win.sample.i));
      win_c_q.push_back(int'(win.sample.q));
    end
    if (win.eow) eow_count++;
  end
end

// Records, one per opened window
bdg_cmb_rec_t records[int];
always @(posedge clk) if (rec.valid) records[int'(rec.burst_id)] = rec.rec;

// Blocks and lock as the combiner reports them
function automatic int blocks_now();
  return int'(cmb_ctl.status.blocks);
endfunction

// Phase of theta against the truth while the measured window is open. CMB_THETA in clock c + 1
// is the theta of the beats of clock c, which leave as pairs CMB_LATENCY clocks later, so the
// truth is taken that many beats past the latest pair. The error is unwrapped from its first
// sample on, so a cycle slip shows as a step of one cycle. Block-end samples are taken in the
// clock before a block's update lands.
bit theta_on = 0;
bit trace_blocks = 0;
initial trace_blocks = $test$plusargs("trace_blocks");
int theta_every = 16;
real theta_sum;
real theta_sum_sq;
int theta_count;
real theta_unwrapped;
real theta_reference;
real theta_last;
real theta_worst;
bit theta_started;
real theta_blocks[$];
int blocks_seen;
real error_before;

function automatic real theta_error();
  real truth;
  real seen;
  truth = src.theta(b_needed(pairs + longint'(CMB_LATENCY * rate_num / rate_den)));
  seen  = real'(cmb_ctl.status.theta) / 4294967296.0;
  return wrap(truth - seen);
endfunction

always @(posedge clk) begin
  real error;
  if (rx_rst_n && (theta_on || trace_blocks)) begin
    if (int'(cmb_ctl.status.blocks) != blocks_seen && theta_started)
      theta_blocks.push_back(error_before);
    if (int'(cmb_ctl.status.blocks) != blocks_seen && trace_blocks)
      $display(
          "block %0d: theta error %0.4f, freq_corr %0d, r0 %0d %0d, locked %0d",
          cmb_ctl.status.blocks,
          error_before,
          $signed(
              cmb_ctl.status.freq_corr
          ),
          $signed(
              cmb_ctl.status.r0_i
          ),
          $signed(
              cmb_ctl.status.r0_q
          ),
          cmb_ctl.status.locked
      );
    error_before = theta_error();
    if (fe_valid && pairs % theta_every == 0) begin
      error = error_before;
      if (!theta_started) begin
        theta_started   = 1;
        theta_unwrapped = error;
        theta_reference = error;
      end else theta_unwrapped += wrap(error - theta_last);
      theta_last = error;
      theta_sum += error;
      theta_sum_sq += error * error;
      theta_count++;
      if (bdg_dsp::abs_real(theta_unwrapped - theta_reference) > theta_worst)
        theta_worst = bdg_dsp::abs_real(theta_unwrapped - theta_reference);
    end
  end
  blocks_seen = int'(cmb_ctl.status.blocks);
end

function automatic void theta_clear();
  theta_sum = 0.0;
  theta_sum_sq = 0.0;
  theta_count = 0;
  theta_started = 0;
  theta_worst = 0.0;
  theta_blocks.delete();
endfunction

// Sub-blocks of K_s measured-window pairs, each mean A conj(B) turned back by the residual
// phase of theta, for the cross-correlation's SNR
int  sub_pairs = 256;
int  sub_count_pairs;
real sub_re;
real sub_im;
real sub_sum_re;
real sub_sum_im;
real sub_sum_sq;
int  sub_blocks;

always @(posedge clk) begin
  real ar;
  real ai;
  real br;
  real bi;
  real turn;
  real mr;
  real mi;
  if (rx_rst_n && theta_on && theta_started && win_a.valid && win_a.in_win &&
      int'(win_a.burst_id) == measure_id) begin
    ar = real'(win_a.sample.i);
    ai = real'(win_a.sample.q);
    br = real'(win_b.sample.i);
    bi = real'(win_b.sample.q);
    sub_re += ar * br + ai * bi;
    sub_im += ai * br - ar * bi;
    sub_count_pairs++;
    if (sub_count_pairs == sub_pairs) begin
      turn = 2.0 * Pi * theta_last;
      mr   = (sub_re * $cos(turn) - sub_im * $sin(turn)) / sub_pairs;
      mi   = (sub_re * $sin(turn) + sub_im * $cos(turn)) / sub_pairs;
      sub_sum_re += mr;
      sub_sum_im += mi;
      sub_sum_sq += mr * mr + mi * mi;
      sub_blocks++;
      sub_re = 0.0;
      sub_im = 0.0;
      sub_count_pairs = 0;
    end
  end
end

function automatic void sub_clear();
  sub_count_pairs = 0;
  sub_re = 0.0;
  sub_im = 0.0;
  sub_sum_re = 0.0;
  sub_sum_im = 0.0;
  sub_sum_sq = 0.0;
  sub_blocks = 0;
endfunction

// |mean|^2 over the variance of the sub-block means
function automatic real sub_snr_measured();
  real mean_sq;
  if (sub_blocks < 2) return 0.0;
  mean_sq = (sub_sum_re / sub_blocks) ** 2 + (sub_sum_im / sub_blocks) ** 2;
  return mean_sq / (sub_sum_sq / sub_blocks - mean_sq);
endfunction

// Window events into the combiner, which passes them to both front ends CMB_LATENCY clocks
// later. lead is that delay in front-end output samples, rounded up.
function automatic int lead();
  return (CMB_LATENCY * rate_num + decim() * rate_den - 1) / (decim() * rate_den);
endfunction

task automatic fe_idle();
  fe_ctl.start <= 1'b0;
  fe_ctl.open <= 1'b0;
  fe_ctl.close <= 1'b0;
  fe_ctl.close_cut <= 1'b0;
  fe_ctl.open_id <= '0;
endtask

task automatic fe_start(bdg_cmb_source_e source, int freq_scale);
  bdg_fe_prof_t prof;
  prof.cic_ratio  = 12'(cic_ratio);
  prof.cic_shift  = 6'(prof_cfg.cic_shift);
  prof.cic_gain   = 16'(prof_cfg.cic_gain);
  prof.hb_enable  = hb_enable;
  prof.agc_target = 12'(prof_cfg.agc_target);
  prof.agc_shift  = 4'(prof_cfg.agc_shift);
  prof.agc_hold   = 1'b0;
  for (int k = 0; k < FIR_HALF_TAPS; k++) prof.fir_taps[k] = 18'(prof_cfg.fir_taps[k]);
  @(posedge clk);
  fe_ctl.start <= 1'b1;
  fe_ctl.prof <= prof;
  fe_ctl.cmb_prof.source <= source;
  fe_ctl.cmb_prof.decim <= CMB_DECIM_W'(decim());
  fe_ctl.cmb_prof.freq_scale <= CMB_SCALE_W'(freq_scale);
  fe_ctl.doppler <= '0;
  fe_ctl.doppler_rate <= '0;
  @(posedge clk);
  fe_ctl.start <= 1'b0;
  @(posedge clk);
endtask

task automatic fe_open(int id);
  @(posedge clk);
  fe_ctl.open <= 1'b1;
  fe_ctl.open_id <= BURST_ID_W'(id);
  @(posedge clk);
  fe_ctl.open <= 1'b0;
endtask

task automatic fe_close();
  @(posedge clk);
  fe_ctl.close <= 1'b1;
  fe_ctl.close_cut <= 1'b0;
  @(posedge clk);
  fe_ctl.close <= 1'b0;
endtask

task automatic wait_pairs(longint count);
  longint target;
  target = pairs + count;
  while (pairs < target) @(posedge clk);
endtask

// Full and receive reset, then the ports start from beat 0
task automatic reset_all();
  ports_on = 0;
  fe_idle();
  cmb_ctl.model_load <= 1'b0;
  rst_n <= 1'b0;
  rx_rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  rst_n <= 1'b1;
  rx_rst_n <= 1'b1;
  a_next = 0;
  b_next = 0;
  a_path_reported = 0;
  a_path_errors = 0;
  sow_n.delete();
  records.delete();
  @(posedge clk);
  ports_on = 1;
endtask

task automatic load_model(bdg_cmb_model_t model);
  @(posedge clk);
  cmb_ctl.model <= model;
  cmb_ctl.model_load <= 1'b1;
  @(posedge clk);
  cmb_ctl.model_load <= 1'b0;
endtask
