// Front-end testbench: integer filter models and profile helpers
package bdg_fe_tb_pkg;
  import bdg_pkg::*;

  typedef logic signed [127:0] wide_t;

  localparam int HALFBAND_TAPS = 27;

  // Clamp stages in chain order, tallied by rail (I, Q) and sign (+, -)
  typedef enum int {
    STAGE_CIC,
    STAGE_GAIN,
    STAGE_FIR,
    STAGE_HALFBAND,
    STAGE_OUTPUT
  } stage_e;
  localparam int STAGES = 5;
  localparam int RAIL_I = 0;
  localparam int RAIL_Q = 1;
  localparam int SIGN_POSITIVE = 0;
  localparam int SIGN_NEGATIVE = 1;

  function automatic wide_t floor_shift(wide_t value, int bits);
    return value >>> bits;
  endfunction

  function automatic longint saturate(wide_t value, int bits);
    wide_t high = (wide_t'(1) <<< (bits - 1)) - 1;
    wide_t low = -(wide_t'(1) <<< (bits - 1));
    if (value > high) return longint'(high);
    if (value < low) return longint'(low);
    return longint'(value);
  endfunction

  function automatic int halfband_tap(int index);
    int unique_taps[14] = '{94, 0, -393, 0, 1123, 0, -2624, 0, 5558, 0, -12047, 0, 41067, 65536};
    return index <= 13 ? unique_taps[index] : unique_taps[26-index];
  endfunction

  // Bit-exact chain with the NCO at phase 0 and the AGC held at unity
  class fe_filter_model;
    bdg_fe_prof_t prof;
    longint cic_taps[$];
    // Values before each clamp in the last run, clipped to +-2^62
    longint unclamped[STAGES][$];
    // AGC input of the last run
    longint agc_input[$];
    // Values beyond the range, exactly on the limit and exactly one past it
    int clamped[STAGES][2][2];
    int on_limit[STAGES][2][2];
    int one_past[STAGES][2][2];

    function new(bdg_fe_prof_t prof);
      longint base[$];
      this.prof = prof;
      cic_taps  = '{1};
      for (int stage = 0; stage < 5; stage++) begin
        longint next[$];
        for (int j = 0; j < cic_taps.size() + int'(prof.cic_ratio) - 1; j++) next.push_back(0);
        foreach (cic_taps[j]) begin
          for (int r = 0; r < int'(prof.cic_ratio); r++) next[j+r] += cic_taps[j];
        end
        cic_taps = next;
      end
    endfunction

    // saturate() that also records the value and tallies where it fell
    function automatic longint clamp(wide_t value, int bits, stage_e stage, int rail);
      wide_t high = (wide_t'(1) <<< (bits - 1)) - 1;
      wide_t low = -(wide_t'(1) <<< (bits - 1));
      wide_t reach = wide_t'(1) <<< 62;
      unclamped[stage].push_back(longint'(value > reach ? reach : value < -reach ? -reach : value));
      if (value > high) clamped[stage][rail][SIGN_POSITIVE]++;
      if (value < low) clamped[stage][rail][SIGN_NEGATIVE]++;
      if (value == high) on_limit[stage][rail][SIGN_POSITIVE]++;
      if (value == low) on_limit[stage][rail][SIGN_NEGATIVE]++;
      if (value == high + 1) one_past[stage][rail][SIGN_POSITIVE]++;
      if (value == low - 1) one_past[stage][rail][SIGN_NEGATIVE]++;
      return saturate(value, bits);
    endfunction

    function automatic longint mix(int x);
      return longint'(floor_shift(wide_t'(x) * 32767 + 16384, 15));
    endfunction

    function automatic longint fir_tap(int index);
      int unique_index = index <= 16 ? index : 32 - index;
      return longint'($signed(prof.fir_taps[unique_index]));
    endfunction

    // Outputs of one rail for the accepted inputs of a run
    function automatic void run(input int inputs[$], output longint outputs[$],
                                input int rail = RAIL_I);
      longint mixed[$];
      longint normalized[$];
      longint filtered[$];
      longint stage[$];
      int ratio = int'(prof.cic_ratio);
      foreach (unclamped[index]) unclamped[index].delete();
      foreach (inputs[k]) mixed.push_back(mix(inputs[k]));
      for (int n = 0; (n + 1) * ratio <= mixed.size(); n++) begin
        wide_t  sum = 0;
        wide_t  shifted;
        longint a;
        longint b;
        foreach (cic_taps[j]) begin
          int k = n * ratio + ratio - 1 - j;
          if (k >= 0) sum += wide_t'(cic_taps[j]) * wide_t'(mixed[k]);
        end
        shifted = floor_shift(sum, int'(prof.cic_shift));
        a = clamp(shifted, 18, STAGE_CIC, rail);
        b = clamp(floor_shift(wide_t'(a) * wide_t'(prof.cic_gain) + 16384, 15), 18, STAGE_GAIN,
                  rail);
        normalized.push_back(b);
      end
      foreach (normalized[n]) begin
        wide_t sum = 0;
        for (int i = 0; i < 33; i++) begin
          if (n - i >= 0) sum += wide_t'(fir_tap(i)) * wide_t'(normalized[n-i]);
        end
        filtered.push_back(clamp(floor_shift(sum + 32768, 16), 18, STAGE_FIR, rail));
      end
      if (prof.hb_enable) begin
        for (int n = 0; 2 * n + 1 < filtered.size(); n++) begin
          wide_t sum = 0;
          for (int i = 0; i < HALFBAND_TAPS; i++) begin
            if (2 * n + 1 - i >= 0) sum += wide_t'(halfband_tap(i)) * wide_t'(filtered[2*n+1-i]);
          end
          stage.push_back(clamp(floor_shift(sum + 65536, 17), 18, STAGE_HALFBAND, rail));
        end
      end else begin
        stage = filtered;
      end
      agc_input = stage;
      outputs.delete();
      foreach (stage[n]) begin
        outputs.push_back(
            clamp(floor_shift(wide_t'(stage[n]) * 65536 + 2097152, 22), 12, STAGE_OUTPUT, rail));
      end
    endfunction
  endclass

  localparam longint AGC_UNITY = 65536;
  localparam longint AGC_GAIN_MIN = 256;
  localparam longint AGC_GAIN_MAX = 1048575;
  // Clocks from an output back to the updates its step and its scaling see
  localparam longint AGC_STEP_DELAY = 6;
  localparam longint AGC_SCALE_DELAY = 14;

  // AGC of one run, bit-exact and clock-exact at the output
  class fe_agc_model;
    bdg_fe_prof_t prof;
    // gains[j] holds the updates of outputs 0 to j - 1
    longint gains[$];
    longint clocks[$];
    longint scales[$];
    int floor_clamps = 0;
    int negative_sums = 0;
    int ceiling_clamps = 0;

    function new(bdg_fe_prof_t prof);
      this.prof = prof;
      gains = '{AGC_UNITY};
    endfunction

    // Gain holding the updates of every output up to the clock
    function automatic longint gain_at(longint clock);
      int count = clocks.size();
      while (count > 0 && clocks[count-1] > clock) count--;
      return gains[count];
    endfunction

    function automatic longint scale(longint value, longint gain);
      return saturate(floor_shift(wide_t'(value) * wide_t'(gain) + 2097152, 22), 12);
    endfunction

    // Output of the AGC input pair in the clock, then its update
    function automatic void step(input longint input_i, input longint input_q, input longint clock,
                                 output longint out_i, output longint out_q);
      longint gain = gain_at(clock - AGC_SCALE_DELAY);
      longint level;
      longint change;
      longint sum;
      out_i = scale(input_i, gain);
      out_q = scale(input_q, gain);
      scales.push_back(gain);
      level = (out_i < 0 ? -out_i : out_i) + (out_q < 0 ? -out_q : out_q);
      sum   = gains[$];
      if (!prof.agc_hold) begin
        change = (gain_at(clock - AGC_STEP_DELAY) * (longint'(prof.agc_target) - level)) >>>
            (12 + int'(prof.agc_shift));
        sum += change;
        if (sum < AGC_GAIN_MIN) begin
          floor_clamps++;
          if (sum < 0) negative_sums++;
          sum = AGC_GAIN_MIN;
        end else if (sum > AGC_GAIN_MAX) begin
          ceiling_clamps++;
          sum = AGC_GAIN_MAX;
        end
      end
      clocks.push_back(clock);
      gains.push_back(sum);
    endfunction
  endclass

endpackage
