// Schedule entries and receive profiles, kept in flops because the sequencer
// reads the head entry and any profile in the same clock. Each profile's
// validity is checked here and registered, so the sequencer sees it one clock
// after a write.
module bdg_ctl_tables
  import bdg_pkg::*;
  import bdg_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   sched_wr,
    input logic                   prof_wr,
    // Only the offset bits inside the window are decoded here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXIL_ADDR_W-1:0] wr_addr,
    input logic [     WORD_W-1:0] wr_data,
    input logic [     WORD_W-1:0] wr_mask,

    input  logic [AXIL_ADDR_W-1:0] rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [     WORD_W-1:0] sched_rdata,
    output logic [     WORD_W-1:0] prof_rdata,

    output bdg_sched_entry_t                entries [SCHED_ENTRIES],
    output bdg_prof_t                       profiles[     PROFILES],
    output logic             [PROFILES-1:0] prof_ok
);

  localparam int SCHED_WORD_W = 3;
  localparam int PROF_WORD_W = 6;
  localparam int TAP_INDEX_W = 5;
  localparam int SCHED_SLOT_LSB = $clog2(SCHED_STRIDE);
  localparam int PROF_SLOT_LSB = $clog2(PROF_STRIDE);

  function automatic logic [WORD_W-1:0] sched_word(input bdg_sched_entry_t entry,
                                                   input logic [SCHED_WORD_W-1:0] word);
    logic [WORD_W-1:0] value;
    value = '0;
    case (word)
      SCHED_WORD_W'(SCHED_START_LO / 4): value = entry.start[0+:WORD_W];
      SCHED_WORD_W'(SCHED_START_HI / 4): value = entry.start[WORD_W+:WORD_W];
      SCHED_WORD_W'(SCHED_LENGTH / 4): value = entry.length;
      SCHED_WORD_W'(SCHED_DOPPLER / 4): value = entry.doppler;
      SCHED_WORD_W'(SCHED_DOPPLER_RATE / 4): value = entry.doppler_rate;
      SCHED_WORD_W'(SCHED_MODE / 4): value[PROFILE_W-1:0] = entry.mode;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic bdg_sched_entry_t sched_update(input bdg_sched_entry_t entry,
                                                    input logic [SCHED_WORD_W-1:0] word,
                                                    input logic [WORD_W-1:0] value);
    bdg_sched_entry_t next;
    next = entry;
    case (word)
      SCHED_WORD_W'(SCHED_START_LO / 4): next.start[0+:WORD_W] = value;
      SCHED_WORD_W'(SCHED_START_HI / 4): next.start[WORD_W+:WORD_W] = value;
      SCHED_WORD_W'(SCHED_LENGTH / 4): next.length = value;
      SCHED_WORD_W'(SCHED_DOPPLER / 4): next.doppler = value;
      SCHED_WORD_W'(SCHED_DOPPLER_RATE / 4): next.doppler_rate = value;
      SCHED_WORD_W'(SCHED_MODE / 4): next.mode = value[PROFILE_W-1:0];
      default: next = entry;
    endcase
    return next;
  endfunction

  function automatic logic [WORD_W-1:0] prof_word(input bdg_prof_t prof,
                                                  input logic [PROF_WORD_W-1:0] word);
    logic [WORD_W-1:0] value;
    logic [TAP_INDEX_W-1:0] tap;
    value = '0;
    tap   = TAP_INDEX_W'(word - PROF_WORD_W'(PROF_FIR_TAPS / 4));
    case (word)
      PROF_WORD_W'(PROF_FE_CIC / 4): begin
        value[PF_CIC_RATIO+:$bits(prof.fe.cic_ratio)] = prof.fe.cic_ratio;
        value[PF_CIC_SHIFT+:$bits(prof.fe.cic_shift)] = prof.fe.cic_shift;
        value[PF_HB_ENABLE] = prof.fe.hb_enable;
      end
      PROF_WORD_W'(PROF_FE_CIC_GAIN / 4):
      value[PF_CIC_GAIN+:$bits(prof.fe.cic_gain)] = prof.fe.cic_gain;
      PROF_WORD_W'(PROF_FE_AGC / 4): begin
        value[PF_AGC_TARGET+:$bits(prof.fe.agc_target)] = prof.fe.agc_target;
        value[PF_AGC_SHIFT+:$bits(prof.fe.agc_shift)] = prof.fe.agc_shift;
        value[PF_AGC_HOLD] = prof.fe.agc_hold;
      end
      PROF_WORD_W'(PROF_SAMPLE_PERIOD / 4): value = prof.rx.sample_period;
      PROF_WORD_W'(PROF_GROUP_DELAY / 4): value[GROUP_DELAY_W-1:0] = prof.group_delay;
      PROF_WORD_W'(PROF_ACQ_GEOM / 4): begin
        value[PF_PREAMBLE_LEN+:$bits(prof.rx.acq.preamble_len)] = prof.rx.acq.preamble_len;
        value[PF_SEG_LEN+:$bits(prof.rx.acq.seg_len)] = prof.rx.acq.seg_len;
        value[PF_FFT_LOG2+:$bits(prof.rx.acq.fft_log2)] = prof.rx.acq.fft_log2;
      end
      PROF_WORD_W'(PROF_ACQ_WIN / 4): begin
        value[PF_WIN_SYM+:$bits(prof.rx.acq.win_sym)] = prof.rx.acq.win_sym;
        value[PF_BIN_LIMIT+:$bits(prof.rx.acq.bin_limit)] = prof.rx.acq.bin_limit;
      end
      PROF_WORD_W'(PROF_ACQ_ALPHA / 4):
      value[PF_CFAR_ALPHA+:$bits(prof.rx.acq.cfar_alpha)] = prof.rx.acq.cfar_alpha;
      PROF_WORD_W'(PROF_ACQ_FREQ_SCALE / 4): value = prof.rx.acq.freq_scale;
      PROF_WORD_W'(PROF_TIM_KP / 4): value = gain_word(prof.rx.tim.kp);
      PROF_WORD_W'(PROF_TIM_KI / 4): value = gain_word(prof.rx.tim.ki);
      PROF_WORD_W'(PROF_PLL_PRE_K1 / 4): value = gain_word(prof.rx.pll.pre_k1);
      PROF_WORD_W'(PROF_PLL_PRE_K2 / 4): value = gain_word(prof.rx.pll.pre_k2);
      PROF_WORD_W'(PROF_PLL_PRE_K3 / 4): value = gain_word(prof.rx.pll.pre_k3);
      PROF_WORD_W'(PROF_PLL_TRK_K1 / 4): value = gain_word(prof.rx.pll.trk_k1);
      PROF_WORD_W'(PROF_PLL_TRK_K2 / 4): value = gain_word(prof.rx.pll.trk_k2);
      PROF_WORD_W'(PROF_PLL_TRK_K3 / 4): value = gain_word(prof.rx.pll.trk_k3);
      PROF_WORD_W'(PROF_PLL_MODE / 4): begin
        value[PF_DD_MODE] = prof.rx.pll.dd_mode;
        value[PF_LOCK_THRESHOLD+:$bits(prof.rx.pll.lock_threshold)] = prof.rx.pll.lock_threshold;
      end
      PROF_WORD_W'(PROF_DMP / 4): begin
        value[PF_M2M4_LOG2+:$bits(prof.rx.dmp.m2m4_log2)] = prof.rx.dmp.m2m4_log2;
        value[PF_LLR_SCALE+:$bits(prof.rx.dmp.llr_scale)] = prof.rx.dmp.llr_scale;
      end
      PROF_WORD_W'(PROF_CARRIER / 4): begin
        value[PF_CARRIER_MODE] = prof.rx.carrier.mode;
        value[PF_SC_CYCLES+:SC_CYCLES_W] = prof.rx.carrier.sc_cycles;
      end
      PROF_WORD_W'(PROF_CMB / 4): begin
        value[PF_CMB_SOURCE+:$bits(prof.cmb.source)] = prof.cmb.source;
        value[PF_CMB_FREQ_SCALE+:CMB_SCALE_W] = prof.cmb.freq_scale;
      end
      default: begin
        for (int k = 0; k < FIR_HALF_TAPS; k++) begin
          if (word >= PROF_WORD_W'(PROF_FIR_TAPS / 4) && tap == TAP_INDEX_W'(k)) begin
            value[FIR_COEF_W-1:0] = prof.fe.fir_taps[k];
          end
        end
      end
    endcase
    return value;
  endfunction

  function automatic bdg_prof_t prof_update(
      input bdg_prof_t prof, input logic [PROF_WORD_W-1:0] word, input logic [WORD_W-1:0] value);
    bdg_prof_t next;
    logic [TAP_INDEX_W-1:0] tap;
    next = prof;
    tap  = TAP_INDEX_W'(word - PROF_WORD_W'(PROF_FIR_TAPS / 4));
    case (word)
      PROF_WORD_W'(PROF_FE_CIC / 4): begin
        next.fe.cic_ratio = value[PF_CIC_RATIO+:$bits(next.fe.cic_ratio)];
        next.fe.cic_shift = value[PF_CIC_SHIFT+:$bits(next.fe.cic_shift)];
        next.fe.hb_enable = value[PF_HB_ENABLE];
      end
      PROF_WORD_W'(PROF_FE_CIC_GAIN / 4):
      next.fe.cic_gain = value[PF_CIC_GAIN+:$bits(next.fe.cic_gain)];
      PROF_WORD_W'(PROF_FE_AGC / 4): begin
        next.fe.agc_target = value[PF_AGC_TARGET+:$bits(next.fe.agc_target)];
        next.fe.agc_shift  = value[PF_AGC_SHIFT+:$bits(next.fe.agc_shift)];
        next.fe.agc_hold   = value[PF_AGC_HOLD];
      end
      PROF_WORD_W'(PROF_SAMPLE_PERIOD / 4): next.rx.sample_period = value;
      PROF_WORD_W'(PROF_GROUP_DELAY / 4): next.group_delay = value[GROUP_DELAY_W-1:0];
      PROF_WORD_W'(PROF_ACQ_GEOM / 4): begin
        next.rx.acq.preamble_len = value[PF_PREAMBLE_LEN+:$bits(next.rx.acq.preamble_len)];
        next.rx.acq.seg_len = value[PF_SEG_LEN+:$bits(next.rx.acq.seg_len)];
        next.rx.acq.fft_log2 = value[PF_FFT_LOG2+:$bits(next.rx.acq.fft_log2)];
      end
      PROF_WORD_W'(PROF_ACQ_WIN / 4): begin
        next.rx.acq.win_sym   = value[PF_WIN_SYM+:$bits(next.rx.acq.win_sym)];
        next.rx.acq.bin_limit = value[PF_BIN_LIMIT+:$bits(next.rx.acq.bin_limit)];
      end
      PROF_WORD_W'(PROF_ACQ_ALPHA / 4):
      next.rx.acq.cfar_alpha = value[PF_CFAR_ALPHA+:$bits(next.rx.acq.cfar_alpha)];
      PROF_WORD_W'(PROF_ACQ_FREQ_SCALE / 4): next.rx.acq.freq_scale = value;
      PROF_WORD_W'(PROF_TIM_KP / 4): next.rx.tim.kp = gain_field(value);
      PROF_WORD_W'(PROF_TIM_KI / 4): next.rx.tim.ki = gain_field(value);
      PROF_WORD_W'(PROF_PLL_PRE_K1 / 4): next.rx.pll.pre_k1 = gain_field(value);
      PROF_WORD_W'(PROF_PLL_PRE_K2 / 4): next.rx.pll.pre_k2 = gain_field(value);
      PROF_WORD_W'(PROF_PLL_PRE_K3 / 4): next.rx.pll.pre_k3 = gain_field(value);
      PROF_WORD_W'(PROF_PLL_TRK_K1 / 4): next.rx.pll.trk_k1 = gain_field(value);
      PROF_WORD_W'(PROF_PLL_TRK_K2 / 4): next.rx.pll.trk_k2 = gain_field(value);
      PROF_WORD_W'(PROF_PLL_TRK_K3 / 4): next.rx.pll.trk_k3 = gain_field(value);
      PROF_WORD_W'(PROF_PLL_MODE / 4): begin
        next.rx.pll.dd_mode = value[PF_DD_MODE];
        next.rx.pll.lock_threshold = value[PF_LOCK_THRESHOLD+:$bits(next.rx.pll.lock_threshold)];
      end
      PROF_WORD_W'(PROF_DMP / 4): begin
        next.rx.dmp.m2m4_log2 = value[PF_M2M4_LOG2+:$bits(next.rx.dmp.m2m4_log2)];
        next.rx.dmp.llr_scale = value[PF_LLR_SCALE+:$bits(next.rx.dmp.llr_scale)];
      end
      PROF_WORD_W'(PROF_CARRIER / 4): begin
        next.rx.carrier.mode = bdg_carrier_e'(value[PF_CARRIER_MODE]);
        next.rx.carrier.sc_cycles = value[PF_SC_CYCLES+:SC_CYCLES_W];
      end
      PROF_WORD_W'(PROF_CMB / 4): begin
        next.cmb.source = value[PF_CMB_SOURCE+:$bits(next.cmb.source)];
        next.cmb.freq_scale = value[PF_CMB_FREQ_SCALE+:CMB_SCALE_W];
      end
      default: begin
        for (int k = 0; k < FIR_HALF_TAPS; k++) begin
          if (word >= PROF_WORD_W'(PROF_FIR_TAPS / 4) && tap == TAP_INDEX_W'(k)) begin
            next.fe.fir_taps[k] = value[FIR_COEF_W-1:0];
          end
        end
      end
    endcase
    return next;
  endfunction

  // Limits of a usable profile, the group delay takes no part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic prof_valid(input bdg_prof_t prof);
    int   preamble;
    int   seg;
    int   fft_log2;
    int   win;
    int   ratio;
    int   cycles;
    int   chips;
    logic psk_ok;
    logic pm_ok;
    preamble = int'(prof.rx.acq.preamble_len);
    seg = int'(prof.rx.acq.seg_len);
    fft_log2 = int'(prof.rx.acq.fft_log2);
    win = int'(prof.rx.acq.win_sym);
    ratio = int'(prof.fe.cic_ratio);
    cycles = int'(prof.rx.carrier.sc_cycles);
    chips = 2 * cycles * preamble;
    psk_ok = preamble >= PREAMBLE_MIN && preamble <= PREAMBLE_MAX
        && seg >= SEG_MIN && seg <= SEG_MAX
        && fft_log2 >= FFT_LOG2_MIN && fft_log2 <= FFT_LOG2_MAX
        && (seg << fft_log2) >= preamble
        && prof.rx.acq.win_sym[$clog2(WIN_STEP)-1:0] == '0 && win >= WIN_STEP && win <= WIN_MAX &&
        ratio >= 1 && ratio <= CIC_RATIO_MAX && prof.cmb.source != CMB_SOURCE_INVALID;

    // PM counts the preamble in chips
    pm_ok = cycles >= SC_CYCLES_MIN && cycles <= SC_CYCLES_MAX
        && chips <= PM_CHIPS_MAX && (seg << fft_log2) >= chips
        && win >= PM_WIN_PER_CYCLE * cycles;
    return psk_ok && (prof.rx.carrier.mode == CARRIER_PSK || pm_ok);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [     ENTRY_W-1:0] wr_entry;
  logic [SCHED_WORD_W-1:0] wr_sched_word;
  logic [   PROFILE_W-1:0] wr_prof;
  logic [ PROF_WORD_W-1:0] wr_prof_word;
  logic [      WORD_W-1:0] sched_old;
  logic [      WORD_W-1:0] prof_old;

  assign wr_entry = wr_addr[SCHED_SLOT_LSB+:ENTRY_W];
  assign wr_sched_word = wr_addr[WORD_LSB+:SCHED_WORD_W];
  assign wr_prof = wr_addr[PROF_SLOT_LSB+:PROFILE_W];
  assign wr_prof_word = wr_addr[WORD_LSB+:PROF_WORD_W];
  assign sched_old = sched_word(entries[wr_entry], wr_sched_word);
  assign prof_old = prof_word(profiles[wr_prof], wr_prof_word);

  // Writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SCHED_ENTRIES; i++) begin
        entries[i] <= '0;
      end
    end else if (sched_wr) begin
      entries[wr_entry] <= sched_update(entries[wr_entry], wr_sched_word,
                                        (sched_old & ~wr_mask) | (wr_data & wr_mask));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PROFILES; p++) begin
        profiles[p] <= '0;
      end
    end else if (prof_wr) begin
      profiles[wr_prof] <=
          prof_update(profiles[wr_prof], wr_prof_word, (prof_old & ~wr_mask) | (wr_data & wr_mask));
    end
  end

  // Validity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prof_ok <= '0;
    end else begin
      for (int p = 0; p < PROFILES; p++) begin
        prof_ok[p] <= prof_valid(profiles[p]);
      end
    end
  end

  // Reads
  assign sched_rdata = sched_word(
      entries[rd_addr[SCHED_SLOT_LSB+:ENTRY_W]], rd_addr[WORD_LSB+:SCHED_WORD_W]
  );
  assign prof_rdata = prof_word(
      profiles[rd_addr[PROF_SLOT_LSB+:PROFILE_W]], rd_addr[WORD_LSB+:PROF_WORD_W]
  );

endmodule
