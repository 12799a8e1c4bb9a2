// AGC floor and restart at the top's ports, included in the environment class

// Input of the AGC tests: the clock in which each sample is taken and its value
longint unsigned agc_clock[$];
int agc_input_i[$];
int agc_input_q[$];

localparam int AgcUnity = 65536;
localparam int AgcFloor = 256;
localparam int AgcCeiling = (1 << 20) - 1;

task automatic test_fe_agc(string name);
  if (name == "top_fe_agc_floor") test_fe_agc_floor();
  else test_fe_agc_restart();
endtask

// Sample clocks from clock first to last, 2 to 4 clocks apart and 2 in four cases of five.
// Outputs 2 clocks apart make the AGC's step come from the gain of three outputs back.
function automatic void agc_schedule(longint unsigned first, longint unsigned last);
  longint unsigned clock;
  int pick;
  agc_clock.delete();
  agc_input_i.delete();
  agc_input_q.delete();
  clock = first;
  while (clock <= last) begin
    agc_clock.push_back(clock);
    agc_input_i.push_back(0);
    agc_input_q.push_back(0);
    pick = int'(rng.range(0, 9));
    clock += (pick < 8) ? 2 : (pick == 8) ? 3 : 4;
  end
endfunction

// First sample taken in the clock at or after t
function automatic int agc_sample_at(longint unsigned t);
  int low;
  int high;
  int middle;
  low  = 0;
  high = agc_clock.size();
  while (low < high) begin
    middle = (low + high) / 2;
    if (agc_clock[middle] < t) low = middle + 1;
    else high = middle;
  end
  return low;
endfunction

// The driver's grid is left idle while this drives the stored samples
task automatic agc_drive();
  int n;
  n = 0;
  forever begin
    @(posedge iq_vif.clk);
    iq_vif.tvalid <= 1'b0;
    if (n < agc_clock.size() && iq_vif.time_now + 1 >= agc_clock[n]) begin
      if (iq_vif.time_now + 1 != agc_clock[n])
        sb.check(0, $sformatf(
                 "input sample %0d due in clock %0d, driven for clock %0d",
                 n,
                 agc_clock[n],
                 iq_vif.time_now + 1
                 ));
      iq_vif.tvalid <= 1'b1;
      iq_vif.tdata  <= {16'(agc_input_q[n]), 16'(agc_input_i[n])};
      n++;
    end
  end
endtask

// Profile of one window: no halfband, the CIC normalization given, the FIR's centre tap at 1.0
// and every other tap 0, and the acquisition settings of the reference mode
function automatic bdg_profile_cfg agc_profile(int ratio, int cic_gain, int target, int shift);
  bdg_profile_cfg p;
  p = new();
  p.input_rate = p.clock_hz / 2.3;
  p.cic_ratio = ratio;
  p.hb_enable = 0;
  p.symbol_rate = p.input_rate / real'(2 * ratio);
  p.cic_shift = 0;
  p.cic_gain = cic_gain;
  foreach (p.fir_taps[k]) p.fir_taps[k] = 0;
  p.fir_taps[FIR_HALF_TAPS-1] = 65536;
  p.fir_dc_gain = 1.0;
  p.agc_hold = 0;
  p.agc_target = target;
  p.agc_shift = shift;
  return p;
endfunction

function automatic int agc_magnitude(int value);
  return (value < 0) ? -value : value;
endfunction

function automatic int agc_sat12(longint value);
  if (value > 2047) return 2047;
  if (value < -2048) return -2048;
  return int'(value);
endfunction

// AGC of one run as the front end times it, from the 18-bit values g ahead of it and the
// clock in which each output leaves. The step after the output in clock t takes the gain as
// of clock t - 6, and the output in clock u is scaled by the gain as of clock u - 14.
// floor_at lists the outputs whose update summed below zero and clamped to the floor.
function automatic void agc_model(bdg_profile_cfg p, longint g_i[$], longint g_q[$],
                                  longint unsigned out_clock[$], output int y_i[$],
                                  output int y_q[$], output int gain[$], output int floor_at[$]);
  int scale_at;
  int step_at;
  longint scale_gain;
  longint step_gain;
  longint sum;
  int error;
  y_i.delete();
  y_q.delete();
  gain.delete();
  floor_at.delete();
  scale_at = -1;
  step_at  = -1;
  foreach (g_i[n]) begin
    while (scale_at + 1 < n && out_clock[scale_at+1] + 14 <= out_clock[n]) scale_at++;
    while (step_at + 1 < n && out_clock[step_at+1] + 6 <= out_clock[n]) step_at++;
    scale_gain = (scale_at < 0) ? AgcUnity : gain[scale_at];
    step_gain  = (step_at < 0) ? AgcUnity : gain[step_at];
    y_i.push_back(agc_sat12((g_i[n] * scale_gain + 2097152) >>> 22));
    y_q.push_back(agc_sat12((g_q[n] * scale_gain + 2097152) >>> 22));
    if (p.agc_hold) begin
      gain.push_back(AgcUnity);
      continue;
    end
    error = p.agc_target - (agc_magnitude(y_i[n]) + agc_magnitude(y_q[n]));
    sum   = ((n == 0) ? AgcUnity : gain[n-1]) + ((step_gain * error) >>> (12 + p.agc_shift));
    if (sum < 0) floor_at.push_back(n);
    if (sum < AgcFloor) sum = AgcFloor;
    if (sum > AgcCeiling) sum = AgcCeiling;
    gain.push_back(int'(sum));
  end
endfunction

// One front-end run from sample first, bit for bit: the outputs that leave up to clock last,
// with their clocks, the values ahead of the AGC and the AGC's gain after each update
function automatic void agc_run(bdg_profile_cfg p, int first, longint unsigned last,
                                output longint unsigned out_clock[$], output longint g_i[$],
                                output longint g_q[$], output int y_i[$], output int y_q[$],
                                output int gain[$], output int floor_at[$]);
  bdg_fe_tb_pkg::fe_filter_model fe;
  bdg_fe_tb_pkg::stage_e stage;
  int inputs_i[$];
  int inputs_q[$];
  longint unused[$];
  longint values[$];
  longint unsigned leave;
  int decim;
  int count;
  int sample;

  prof  = p;
  decim = p.cic_ratio * (p.hb_enable ? 2 : 1);
  count = 0;
  while (first + count < agc_clock.size()) begin
    if (agc_clock[first+count] + 64'(p.fe_latency) > last) break;
    count++;
  end
  count += decim;
  for (int n = 0; n < count && first + n < agc_clock.size(); n++) begin
    inputs_i.push_back(agc_input_i[first+n]);
    inputs_q.push_back(agc_input_q[first+n]);
  end

  // The values ahead of the AGC are those of the last filter stage before its clamp
  stage = p.hb_enable ? bdg_fe_tb_pkg::STAGE_HALFBAND : bdg_fe_tb_pkg::STAGE_FIR;
  fe = new(exact_fe_prof());
  fe.run(inputs_i, unused, bdg_fe_tb_pkg::RAIL_I);
  values = fe.unclamped[stage];
  g_i.delete();
  foreach (values[j]) g_i.push_back(bdg_fe_tb_pkg::saturate(values[j], 18));
  fe.run(inputs_q, unused, bdg_fe_tb_pkg::RAIL_Q);
  values = fe.unclamped[stage];
  g_q.delete();
  foreach (values[j]) g_q.push_back(bdg_fe_tb_pkg::saturate(values[j], 18));

  out_clock.delete();
  foreach (g_i[j]) begin
    sample = first + (j + 1) * decim - 1;
    if (sample >= agc_clock.size()) break;
    leave = agc_clock[sample] + 64'(p.fe_latency);
    if (leave > last) break;
    out_clock.push_back(leave);
  end
  g_i = g_i[0:out_clock.size()-1];
  g_q = g_q[0:out_clock.size()-1];
  agc_model(p, g_i, g_q, out_clock, y_i, y_q, gain, floor_at);
endfunction

// Outputs that leave in clocks open_clock + 1 to end_clock, and the index of the first
function automatic int agc_window(int y_i[$], int y_q[$], longint unsigned out_clock[$],
                                  longint unsigned open_clock, longint unsigned end_clock,
                                  output int window_i[], output int window_q[]);
  int kept_i[$];
  int kept_q[$];
  int start;
  start = -1;
  foreach (out_clock[j])
  if (out_clock[j] > open_clock && out_clock[j] <= end_clock) begin
    if (start < 0) start = j;
    kept_i.push_back(y_i[j]);
    kept_q.push_back(y_q[j]);
  end
  window_i = new[kept_i.size()];
  window_q = new[kept_q.size()];
  foreach (kept_i[j]) begin
    window_i[j] = kept_i[j];
    window_q[j] = kept_q[j];
  end
  return start;
endfunction

// Entry of one window with its expected acquisition. A window that the exact search detects
// runs on through the chain on samples that hold no burst, so only its acquisition is checked.
function automatic bdg_expect agc_entry(bdg_profile_cfg p, int profile, longint unsigned s,
                                        bdg_desc_t want);
  bdg_expect e;
  e = plan_quiet(s);
  e.profile = profile;
  e.prof = p;
  e.no_detect = !want.acq.detect;
  e.any_outcome = want.acq.detect;
  return e;
endfunction

// Schedule, tables and rings for the AGC tests. Every modcod entry of page 0 is valid, so a
// window that detects finds an entry whatever its header says.
task automatic agc_program(bdg_profile_cfg profiles[$], bdg_expect e[$], longint unsigned n[$]);
  setup_common();
  foreach (profiles[i]) regs.write_profile(i, profiles[i]);
  codes.push_back(shipped_code(0, 1, 2));
  regs.write_code(codes[0]);
  for (int index = 0; index < 64; index++) regs.write_modcod(0, index, codes[0].entry());
  foreach (e[i]) regs.write_entry(e[i].entry, e[i].win_time, n[i], 0.0, 0.0, 2.3, e[i].profile);
  sb.check(iq_vif.time_now + 2000 < e[0].win_time, $sformatf(
           "set-up ran to time %0d, past the first window at %0d", iq_vif.time_now, e[0].win_time));
  commit_schedule();
  enable();
endtask

// Three windows at R = 1, each on its own profile with agc_shift 2, 1 and 0. Each window's
// input is zero until the gain has reached its ceiling, then a square wave of +-30,000 on
// both rails, Q a quarter period ahead of I, which saturates the output. With outputs 2 to 4
// clocks apart the gain then falls on steps taken from a higher gain, and the model must clamp
// a negative sum to the floor in every window, early enough for the search to see it.
task automatic test_fe_agc_floor();
  bdg_profile_cfg profiles[$];
  bdg_expect e[$];
  bdg_desc_t want[$];
  longint unsigned s[$];
  longint unsigned n[$];
  int shifts[3];
  int targets[3];
  int zeros;
  int amplitude;

  shifts = '{2, 1, 0};
  targets = '{600, 1000, 1500};
  zeros = 130;
  amplitude = 30000;
  iq.manual = 1;
  for (int w = 0; w < 3; w++) begin
    profiles.push_back(agc_profile(1, 32768, targets[w], shifts[w]));
    s.push_back(64'd60_000 + 64'(w) * 64'd4_000);
    n.push_back(2_400);
  end
  agc_schedule(1000, s[2] + 64'(profiles[2].group_delay()) + n[2] + 1000);

  // Zeros, then the square wave up to just past the close
  foreach (s[w]) begin
    int first;
    int last;
    int half;
    first = agc_sample_at(s[w]);
    last  = agc_sample_at(s[w] + 64'(profiles[w].group_delay()) + n[w]) + 40;
    half  = int'(rng.range(20, 80));
    for (int k = first + zeros; k < last; k++) begin
      int phase;
      phase = k - first - zeros;
      agc_input_i[k] = ((phase / half) % 2 == 0) ? amplitude : -amplitude;
      agc_input_q[k] = (((phase + half / 2) / half) % 2 == 0) ? amplitude : -amplitude;
    end
    $display(
        "agc floor: window %0d agc_shift %0d agc_target %0d, zeros for %0d samples, half period %0d",
        w, shifts[w], targets[w], zeros, half);
  end
  fork
    agc_drive();
  join_none

  // Expected windows, and the clamp from a negative sum in each
  foreach (s[w]) begin
    longint unsigned out_clock[$];
    longint g_i[$];
    longint g_q[$];
    int y_i[$];
    int y_q[$];
    int gain[$];
    int floor_at[$];
    int window_i[];
    int window_q[];
    int start;
    int onset;
    int seen;
    longint unsigned open_clock;
    longint unsigned end_clock;

    open_clock = s[w] + 64'(profiles[w].group_delay());
    end_clock  = open_clock + n[w];
    agc_run(profiles[w], agc_sample_at(s[w]), end_clock, out_clock, g_i, g_q, y_i, y_q, gain,
            floor_at);
    start = agc_window(y_i, y_q, out_clock, open_clock, end_clock, window_i, window_q);
    onset = -1;
    foreach (g_i[j]) if (onset < 0 && (g_i[j] != 0 || g_q[j] != 0)) onset = j;
    sb.check(onset > 0 && gain[onset-1] == AgcCeiling, $sformatf(
             "model: window %0d gain %0d ahead of the square wave at output %0d, expected %0d",
             w,
             (onset > 0) ? gain[onset-1] : 0,
             onset,
             AgcCeiling
             ));

    // Clamps that the search sees: in the window and within its first 2P samples
    seen = 0;
    foreach (floor_at[i])
    if (start >= 0 && floor_at[i] >= start && floor_at[i] - start < 2 * profiles[w].preamble_len)
      seen++;
    sb.check(seen > 0, $sformatf(
             "model: window %0d has no gain clamped to the floor from a negative sum in its search (%0d in the run)",
             w,
             floor_at.size()
             ));
    if (floor_at.size() > 0 && floor_at[0] >= 4)
      $display(
          "agc floor: window %0d first clamp at output %0d (window sample %0d), gains %0d %0d %0d %0d then %0d, %0d such clamps",
          w,
          floor_at[0],
          floor_at[0] - start,
          gain[floor_at[0]-4],
          gain[floor_at[0]-3],
          gain[floor_at[0]-2],
          gain[floor_at[0]-1],
          gain[floor_at[0]],
          floor_at.size()
      );
    prof = profiles[w];
    want.push_back(exact_acq(s[w], window_i, window_q));
    $display("exact: window %0d holds %0d samples, detect %0d peak %0d noise %0d hyp %0d bin %0d",
             w, window_i.size(), want[w].acq.detect, want[w].acq.peak, want[w].acq.noise,
             want[w].acq.peak_hyp, want[w].acq.peak_bin);
    e.push_back(agc_entry(profiles[w], w, s[w], want[w]));
    sb.add(e[w]);
  end

  agc_program(profiles, e, n);
  wait_records(3, s[2] + n[2] + 400_000 - iq_vif.time_now);
  foreach (e[w]) check_acq(e[w], want[w], $sformatf("window %0d, agc_shift %0d", w, shifts[w]));
endtask

// Two windows on continuous noise of 1,000 rms per rail. The first (R = 1, agc_target 20)
// closes in the clock of the second's start, and the second (R = 2, agc_target 349,
// agc_shift 3) starts on a sample chosen so that the first run's last output leaves fewer
// than 6 clocks ahead of the second run's first output, while the update of that old output
// is still under way. Its level is far from the new target, so an update that reached the new
// run's gain would move it.
task automatic test_fe_agc_restart();
  bdg_profile_cfg profiles[$];
  bdg_expect e[$];
  bdg_desc_t want[$];
  longint unsigned s[$];
  longint unsigned n[$];
  longint unsigned g[$];
  longint unsigned old_clock[$];
  longint unsigned new_clock[$];
  longint g_i[$];
  longint g_q[$];
  int old_i[$];
  int old_q[$];
  int new_i[$];
  int new_q[$];
  int gain[$];
  int floor_at[$];
  int window_i[];
  int window_q[];
  int first[2];
  int last_old;
  int level;
  longint unsigned noise_seed;

  iq.manual = 1;
  profiles.push_back(agc_profile(1, 32768, 20, 3));
  profiles.push_back(agc_profile(2, 16384, 349, 3));
  foreach (profiles[i]) g.push_back(64'(profiles[i].group_delay()));
  s.push_back(60_000);
  agc_schedule(1000, s[0] + g[0] + 2_000 + g[1] + 4_000 + 2_000);
  noise_seed = 64'(seed) * 53 + 9;
  foreach (agc_clock[k]) begin
    agc_input_i[k] = int'(1000.0 * bdg_rng::gauss_at(noise_seed, k, 0));
    agc_input_q[k] = int'(1000.0 * bdg_rng::gauss_at(noise_seed, k, 1));
  end
  fork
    agc_drive();
  join_none

  // The second start goes on a sample whose neighbours are at most 5 clocks apart
  first[0] = agc_sample_at(s[0]);
  first[1] = agc_sample_at(s[0] + g[0] + 2_000);
  while (agc_clock[first[1]+1] - agc_clock[first[1]-1] > 5) first[1]++;
  s.push_back(agc_clock[first[1]]);
  n.push_back(s[1] - s[0] - g[0]);
  n.push_back(4_000);

  // First run up to its last output, which leaves after the second start
  last_old = first[1] - 1;
  agc_run(profiles[0], first[0], agc_clock[last_old] + 64'(profiles[0].fe_latency), old_clock, g_i,
          g_q, old_i, old_q, gain, floor_at);
  void'(agc_window(old_i, old_q, old_clock, s[0] + g[0], s[1], window_i, window_q));
  prof = profiles[0];
  want.push_back(exact_acq(s[0], window_i, window_q));
  agc_run(profiles[1], first[1], s[1] + g[1] + n[1], new_clock, g_i, g_q, new_i, new_q, gain,
          floor_at);
  void'(agc_window(new_i, new_q, new_clock, s[1] + g[1], s[1] + g[1] + n[1], window_i, window_q));
  prof = profiles[1];
  want.push_back(exact_acq(s[1], window_i, window_q));

  // The hazard: an old output leaves after the new start and less than 6 clocks ahead of the
  // new run's first output, with a level that would give a step of its own
  level = agc_magnitude(old_i[old_i.size()-1]) + agc_magnitude(old_q[old_q.size()-1]);
  $display(
      "agc restart: start in clock %0d, old output (%0d, %0d) in clock %0d, new run's first output in clock %0d, first gains %0d %0d %0d",
      s[1], old_i[old_i.size()-1], old_q[old_q.size()-1], old_clock[old_clock.size()-1],
      new_clock[0], gain[0], gain[1], gain[2]);
  sb.check(
      old_clock[old_clock.size()-1] > s[1] &&
               old_clock[old_clock.size()-1] < new_clock[0] &&
               new_clock[0] - old_clock[old_clock.size()-1] < 6,
      $sformatf(
      "model: old output in clock %0d, start in clock %0d, new run's first output in clock %0d",
      old_clock[old_clock.size()-1],
      s[1],
      new_clock[0]
      ));
  sb.check(
      agc_magnitude(profiles[1].agc_target - level) >= 100, $sformatf(
      "model: old output level %0d, too close to the new target %0d", level, profiles[1].agc_target
      ));
  foreach (s[w]) begin
    $display("exact: window %0d detect %0d peak %0d noise %0d hyp %0d bin %0d", w,
             want[w].acq.detect, want[w].acq.peak, want[w].acq.noise, want[w].acq.peak_hyp,
             want[w].acq.peak_bin);
    e.push_back(agc_entry(profiles[w], w, s[w], want[w]));
    sb.add(e[w]);
  end

  agc_program(profiles, e, n);
  wait_records(2, s[1] + n[1] + 400_000 - iq_vif.time_now);
  check_acq(e[0], want[0], "window 0, closed at the restart");
  check_acq(e[1], want[1], "window 1, after the restart");
endtask
