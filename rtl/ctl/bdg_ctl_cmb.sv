// Combiner registers. The settings go to the combiner as written, while the
// delay and fringe model reaches it only through a copy taken by a model
// load, which waits for the open window to end. Reading CMB_R0_I also copies
// the other last-block sums, so software reads one consistent set.
module bdg_ctl_cmb
  import bdg_pkg::*;
  import bdg_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access, decoded by the register file
    input  logic                   wr_en,
    input  logic [AXIL_ADDR_W-1:0] wr_word,
    input  logic [     WORD_W-1:0] wr_data,
    input  logic [     WORD_W-1:0] wr_mask,
    input  logic [AXIL_ADDR_W-1:0] rd_word,
    input  logic                   rd_take,
    output logic [     WORD_W-1:0] rd_data,

    input  logic                       window_open_next,
    output logic [CMB_WIN_DELAY_W-1:0] win_delay,

    bdg_cmb_ctl_if.ctl cmb
);

  bdg_cmb_cfg_t                         cfg;
  logic           [CMB_WIN_DELAY_W-1:0] win_delay_q;
  bdg_cmb_model_t                       model_regs;
  bdg_cmb_model_t                       model_copy;
  logic                                 load_pending;
  logic                                 load_pulse;
  logic           [         WORD_W-1:0] r0_q_copy;
  logic           [         WORD_W-1:0] power_a_copy;
  logic           [         WORD_W-1:0] power_b_copy;
  logic           [         WORD_W-1:0] blocks_copy;

  logic           [         WORD_W-1:0] wr_old;
  logic           [         WORD_W-1:0] wr_value;
  logic                                 load_write;
  logic                                 load_now;

  // Settings and model registers as read back
  function automatic logic [WORD_W-1:0] setting_word(
      input logic [AXIL_ADDR_W-1:0] word, input bdg_cmb_cfg_t settings,
      input logic [CMB_WIN_DELAY_W-1:0] delay, input bdg_cmb_model_t model);
    logic [WORD_W-1:0] value;
    value = '0;
    case (word)
      REG_CMB_CTRL: value[CMB_CTRL_ENABLE] = settings.enable;
      REG_CMB_DREF: value[CMB_DREF_W-1:0] = settings.d_ref;
      REG_CMB_WIN_DELAY: value[CMB_WIN_DELAY_W-1:0] = delay;
      REG_CMB_BLOCK: begin
        value[CMB_BLOCK_KS+:4] = settings.ks_log2;
        value[CMB_BLOCK_KB+:4] = settings.kb_log2;
      end
      REG_CMB_PHASE_KP: value = gain_word(settings.phase_kp);
      REG_CMB_PHASE_KI: value = gain_word(settings.phase_ki);
      REG_CMB_DELAY_K: value = gain_word(settings.delay_k);
      REG_CMB_FREQ_K: value = gain_word(settings.freq_k);
      REG_CMB_LOCK: value = {settings.lock_phase, settings.lock_mag};
      REG_CMB_LOCK_COUNT: value[CMB_HALF-1:0] = {settings.unlock_count, settings.lock_count};
      REG_CMB_WEIGHTS: value = {settings.w_b, settings.w_a};
      REG_CMB_TAU0: value = model.tau0;
      REG_CMB_TAU_RATE: value = model.tau_rate;
      REG_CMB_THETA0: value = model.theta0;
      REG_CMB_FRINGE: value = model.fringe;
      REG_CMB_T0_LO: value = model.t0[0+:WORD_W];
      REG_CMB_T0_HI: value = model.t0[WORD_W+:WORD_W];
      default: value = '0;
    endcase
    return value;
  endfunction

  // Byte strobes merge into the old word
  assign wr_old   = setting_word(wr_word, cfg, win_delay_q, model_regs);
  assign wr_value = (wr_old & ~wr_mask) | (wr_data & wr_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '0;
      win_delay_q <= '0;
      model_regs <= '0;
    end else if (wr_en) begin
      case (wr_word)
        REG_CMB_CTRL: cfg.enable <= wr_value[CMB_CTRL_ENABLE];
        REG_CMB_DREF: cfg.d_ref <= wr_value[CMB_DREF_W-1:0];
        REG_CMB_WIN_DELAY: win_delay_q <= wr_value[CMB_WIN_DELAY_W-1:0];
        REG_CMB_BLOCK: begin
          cfg.ks_log2 <= wr_value[CMB_BLOCK_KS+:4];
          cfg.kb_log2 <= wr_value[CMB_BLOCK_KB+:4];
        end
        REG_CMB_PHASE_KP: cfg.phase_kp <= gain_field(wr_value);
        REG_CMB_PHASE_KI: cfg.phase_ki <= gain_field(wr_value);
        REG_CMB_DELAY_K: cfg.delay_k <= gain_field(wr_value);
        REG_CMB_FREQ_K: cfg.freq_k <= gain_field(wr_value);
        REG_CMB_LOCK: {cfg.lock_phase, cfg.lock_mag} <= wr_value;
        REG_CMB_LOCK_COUNT: {cfg.unlock_count, cfg.lock_count} <= wr_value[CMB_HALF-1:0];
        REG_CMB_WEIGHTS: {cfg.w_b, cfg.w_a} <= wr_value;
        REG_CMB_TAU0: model_regs.tau0 <= wr_value;
        REG_CMB_TAU_RATE: model_regs.tau_rate <= wr_value;
        REG_CMB_THETA0: model_regs.theta0 <= wr_value;
        REG_CMB_FRINGE: model_regs.fringe <= wr_value;
        REG_CMB_T0_LO: model_regs.t0[0+:WORD_W] <= wr_value;
        REG_CMB_T0_HI: model_regs.t0[WORD_W+:WORD_W] <= wr_value;
        default: ;
      endcase
    end
  end

  // Model load: pending from the write, done in the first clock with no
  // window open. A write of 1 at the edge of the load is taken by that load.
  assign load_write = wr_en && wr_word == REG_CMB_CTRL && wr_mask[CMB_CTRL_MODEL_LOAD]
      && wr_data[CMB_CTRL_MODEL_LOAD];
  assign load_now = load_pending && !window_open_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_pending <= 1'b0;
      load_pulse   <= 1'b0;
      model_copy   <= '0;
    end else begin
      load_pulse <= load_now;
      if (load_now) begin
        load_pending <= 1'b0;
        model_copy   <= model_regs;
      end else if (load_write) begin
        load_pending <= 1'b1;
      end
    end
  end

  // Last-block sums copied by a CMB_R0_I read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r0_q_copy <= '0;
      power_a_copy <= '0;
      power_b_copy <= '0;
      blocks_copy <= '0;
    end else if (rd_take && rd_word == REG_CMB_R0_I) begin
      r0_q_copy <= cmb.status.r0_q;
      power_a_copy <= cmb.status.power_a;
      power_b_copy <= cmb.status.power_b;
      blocks_copy <= cmb.status.blocks;
    end
  end

  // Read-back
  always_comb begin
    rd_data = setting_word(rd_word, cfg, win_delay_q, model_regs);
    case (rd_word)
      REG_CMB_CTRL: rd_data[CMB_CTRL_MODEL_LOAD] = load_pending;
      REG_CMB_STATUS: begin
        rd_data[CMB_STATUS_ALIGNED] = cmb.status.aligned;
        rd_data[CMB_STATUS_LOCKED] = cmb.status.locked;
        rd_data[CMB_STATUS_LOAD_PENDING] = load_pending;
      end
      REG_CMB_TAU: rd_data = cmb.status.tau;
      REG_CMB_THETA: rd_data = cmb.status.theta;
      REG_CMB_FREQ_CORR: rd_data = cmb.status.freq_corr;
      REG_CMB_R0_I: rd_data = cmb.status.r0_i;
      REG_CMB_R0_Q: rd_data = r0_q_copy;
      REG_CMB_POWER_A: rd_data = power_a_copy;
      REG_CMB_POWER_B: rd_data = power_b_copy;
      REG_CMB_BLOCKS: rd_data = blocks_copy;
      default: ;
    endcase
  end

  // Outputs
  assign win_delay = win_delay_q;
  assign cmb.cfg = cfg;
  assign cmb.model = model_copy;
  assign cmb.model_load = load_pulse;

endmodule
