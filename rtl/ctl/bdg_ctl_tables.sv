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

  function automatic logic [WORD_W-1:0] sched_word(input bdg_sched_entry_t entry,
                                                   input logic [SCHED_WORD_W-1:0] word);
    logic [WORD_W-1:0] value;
    value = '0;
    case (word)
      3'(SCHED_START_LO / 4): value = entry.start[31:0];
      3'(SCHED_START_HI / 4): value = entry.start[63:32];
      3'(SCHED_LENGTH / 4): value = entry.length;
      3'(SCHED_DOPPLER / 4): value = entry.doppler;
      3'(SCHED_DOPPLER_RATE / 4): value = entry.doppler_rate;
      3'(SCHED_MODE / 4): value[PROFILE_W-1:0] = entry.mode;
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
      3'(SCHED_START_LO / 4): next.start[31:0] = value;
      3'(SCHED_START_HI / 4): next.start[63:32] = value;
      3'(SCHED_LENGTH / 4): next.length = value;
      3'(SCHED_DOPPLER / 4): next.doppler = value;
      3'(SCHED_DOPPLER_RATE / 4): next.doppler_rate = value;
      3'(SCHED_MODE / 4): next.mode = value[PROFILE_W-1:0];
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
      6'(PROF_FE_CIC / 4): begin
        value[11:0] = prof.fe.cic_ratio;
        value[21:16] = prof.fe.cic_shift;
        value[24] = prof.fe.hb_enable;
      end
      6'(PROF_FE_CIC_GAIN / 4): value[15:0] = prof.fe.cic_gain;
      6'(PROF_FE_AGC / 4): begin
        value[11:0] = prof.fe.agc_target;
        value[19:16] = prof.fe.agc_shift;
        value[24] = prof.fe.agc_hold;
      end
      6'(PROF_SAMPLE_PERIOD / 4): value = prof.rx.sample_period;
      6'(PROF_GROUP_DELAY / 4): value[GROUP_DELAY_W-1:0] = prof.group_delay;
      6'(PROF_ACQ_GEOM / 4): begin
        value[13:0]  = prof.rx.acq.preamble_len;
        value[22:16] = prof.rx.acq.seg_len;
        value[27:24] = prof.rx.acq.fft_log2;
      end
      6'(PROF_ACQ_WIN / 4): begin
        value[10:0]  = prof.rx.acq.win_sym;
        value[25:16] = prof.rx.acq.bin_limit;
      end
      6'(PROF_ACQ_ALPHA / 4): value[15:0] = prof.rx.acq.cfar_alpha;
      6'(PROF_ACQ_FREQ_SCALE / 4): value = prof.rx.acq.freq_scale;
      6'(PROF_TIM_KP / 4): value = gain_word(prof.rx.tim.kp);
      6'(PROF_TIM_KI / 4): value = gain_word(prof.rx.tim.ki);
      6'(PROF_PLL_PRE_K1 / 4): value = gain_word(prof.rx.pll.pre_k1);
      6'(PROF_PLL_PRE_K2 / 4): value = gain_word(prof.rx.pll.pre_k2);
      6'(PROF_PLL_PRE_K3 / 4): value = gain_word(prof.rx.pll.pre_k3);
      6'(PROF_PLL_TRK_K1 / 4): value = gain_word(prof.rx.pll.trk_k1);
      6'(PROF_PLL_TRK_K2 / 4): value = gain_word(prof.rx.pll.trk_k2);
      6'(PROF_PLL_TRK_K3 / 4): value = gain_word(prof.rx.pll.trk_k3);
      6'(PROF_PLL_MODE / 4): begin
        value[0] = prof.rx.pll.dd_mode;
        value[15:8] = prof.rx.pll.lock_threshold;
      end
      6'(PROF_DMP / 4): begin
        value[3:0]  = prof.rx.dmp.m2m4_log2;
        value[15:8] = prof.rx.dmp.llr_scale;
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
      6'(PROF_FE_CIC / 4): begin
        next.fe.cic_ratio = value[11:0];
        next.fe.cic_shift = value[21:16];
        next.fe.hb_enable = value[24];
      end
      6'(PROF_FE_CIC_GAIN / 4): next.fe.cic_gain = value[15:0];
      6'(PROF_FE_AGC / 4): begin
        next.fe.agc_target = value[11:0];
        next.fe.agc_shift  = value[19:16];
        next.fe.agc_hold   = value[24];
      end
      6'(PROF_SAMPLE_PERIOD / 4): next.rx.sample_period = value;
      6'(PROF_GROUP_DELAY / 4): next.group_delay = value[GROUP_DELAY_W-1:0];
      6'(PROF_ACQ_GEOM / 4): begin
        next.rx.acq.preamble_len = value[13:0];
        next.rx.acq.seg_len = value[22:16];
        next.rx.acq.fft_log2 = value[27:24];
      end
      6'(PROF_ACQ_WIN / 4): begin
        next.rx.acq.win_sym   = value[10:0];
        next.rx.acq.bin_limit = value[25:16];
      end
      6'(PROF_ACQ_ALPHA / 4): next.rx.acq.cfar_alpha = value[15:0];
      6'(PROF_ACQ_FREQ_SCALE / 4): next.rx.acq.freq_scale = value;
      6'(PROF_TIM_KP / 4): next.rx.tim.kp = gain_field(value);
      6'(PROF_TIM_KI / 4): next.rx.tim.ki = gain_field(value);
      6'(PROF_PLL_PRE_K1 / 4): next.rx.pll.pre_k1 = gain_field(value);
      6'(PROF_PLL_PRE_K2 / 4): next.rx.pll.pre_k2 = gain_field(value);
      6'(PROF_PLL_PRE_K3 / 4): next.rx.pll.pre_k3 = gain_field(value);
      6'(PROF_PLL_TRK_K1 / 4): next.rx.pll.trk_k1 = gain_field(value);
      6'(PROF_PLL_TRK_K2 / 4): next.rx.pll.trk_k2 = gain_field(value);
      6'(PROF_PLL_TRK_K3 / 4): next.rx.pll.trk_k3 = gain_field(value);
      6'(PROF_PLL_MODE / 4): begin
        next.rx.pll.dd_mode = value[0];
        next.rx.pll.lock_threshold = value[15:8];
      end
      6'(PROF_DMP / 4): begin
        next.rx.dmp.m2m4_log2 = value[3:0];
        next.rx.dmp.llr_scale = value[15:8];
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
    logic [13:0] preamble;
    logic [ 6:0] seg;
    logic [ 3:0] fft_log2;
    logic [10:0] win;
    logic [11:0] ratio;
    logic [17:0] span;
    preamble = prof.rx.acq.preamble_len;
    seg = prof.rx.acq.seg_len;
    fft_log2 = prof.rx.acq.fft_log2;
    win = prof.rx.acq.win_sym;
    ratio = prof.fe.cic_ratio;
    span = 18'(seg) << fft_log2;
    return preamble >= 14'd256 && preamble <= 14'd8192
        && seg >= 7'd8 && seg <= 7'd64
        && fft_log2 >= 4'd6 && fft_log2 <= 4'd10
        && span >= 18'(preamble)
        && win[4:0] == 5'd0 && win >= 11'd32 && win <= 11'd1024
        && ratio >= 12'd1 && ratio <= 12'd2048;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [     ENTRY_W-1:0] wr_entry;
  logic [SCHED_WORD_W-1:0] wr_sched_word;
  logic [   PROFILE_W-1:0] wr_prof;
  logic [ PROF_WORD_W-1:0] wr_prof_word;
  logic [      WORD_W-1:0] sched_old;
  logic [      WORD_W-1:0] prof_old;

  assign wr_entry = wr_addr[5+:ENTRY_W];
  assign wr_sched_word = wr_addr[2+:SCHED_WORD_W];
  assign wr_prof = wr_addr[8+:PROFILE_W];
  assign wr_prof_word = wr_addr[2+:PROF_WORD_W];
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
  assign sched_rdata = sched_word(entries[rd_addr[5+:ENTRY_W]], rd_addr[2+:SCHED_WORD_W]);
  assign prof_rdata  = prof_word(profiles[rd_addr[8+:PROFILE_W]], rd_addr[2+:PROF_WORD_W]);

endmodule
