// Checks of the acquisition model's PM results: the CORDIC bounds of the specification and,
// for a detected preamble, the estimates against the stimulus
`ifndef BDG_ACQ_PM_CHECK_SV
`define BDG_ACQ_PM_CHECK_SV

class bdg_acq_pm_check;

  bdg_acq_model model;
  bdg_acq_gen gen;

  // Timing in samples, phase in 2^-16 cycle
  real timing_tolerance;
  int phase_tolerance;
  bit check_phase;
  bit check_cordic;

  int checked;
  real timing_worst;
  int phase_worst;
  int checks;
  int errors;

  function new(bdg_acq_model model, bdg_acq_gen gen);
    this.model = model;
    this.gen = gen;
    timing_tolerance = 0.125;
    phase_tolerance = 182;
    check_phase = 0;
    check_cordic = 1;
  endfunction

  function void fail(string text);
    errors++;
    $error("acq sanity: %s", text);
  endfunction

  // The model's CORDIC results within the bounds that the specification states for them
  function void check_bounds(bdg_pkg::bdg_desc_t want);
    int difference;
    checks++;
    if (model.timing_float_valid &&
        (real'(model.timing_r) > model.timing_r_float + model.timing_r_tolerance ||
         real'(model.timing_r) < model.timing_r_float - model.timing_r_tolerance))
      fail($sformatf(
           "chip timing: CORDIC gives r = %0d, the arctangent %0.2f (y %0d x %0d shift %0d)",
           model.timing_r,
           model.timing_r_float,
           model.timing_y,
           model.timing_x,
           model.timing_shift
           ));
    if (model.centre_l1() >= 64) begin
      difference =
          int'($signed(16'(int'(want.acq.phase) - int'($floor(model.centre_angle_float() + 0.5)))));
      checks++;
      if (difference > cordic_tolerance(
              model.centre_l1()
          ) || difference < -cordic_tolerance(
              model.centre_l1()
          ))
        fail($sformatf(
             "phase %0d is %0d units from the angle of the centre cell", want.acq.phase, difference
             ));
    end
  endfunction

  // PM arithmetic of the model within the specification's bounds, and, for a detected preamble,
  // the model's estimates against the stimulus
  function void check_job(bdg_pkg::bdg_desc_t want, bit truth, real start);
    real position;
    real error_bins;
    real offset_bins;
    real expected;
    real tau;
    int  difference;

    if (check_cordic) check_bounds(want);
    if (!truth || !want.acq.detect) return;

    position   = real'(want.acq.index) + real'(want.acq.index_frac) / 256.0;
    error_bins = (real'(want.acq.freq) / 4294967296.0 - gen.freq) * model.fft_size * model.seg_len;
    checked++;
    if (position - start > timing_worst) timing_worst = position - start;
    if (start - position > timing_worst) timing_worst = start - position;
    checks += 2;
    if (position > start + timing_tolerance || position < start - timing_tolerance)
      fail($sformatf(
           "PM timing: first chip at %0.4f samples for %0.4f (tolerance %0.3f)",
           position,
           start,
           timing_tolerance
           ));
    if (error_bins > 0.5 || error_bins < -0.5)
      fail($sformatf("PM frequency %0.3f bins off", error_bins));
    if (!check_phase) return;

    // Data arm's phase at the centre cell: the carrier at the cell's timing, the quarter turn,
    // and the phase that the segment sums and the transform add for an offset between bins
    tau = (real'(model.centre_hyp) - start) / 2.0;
    offset_bins = gen.freq * model.fft_size * model.seg_len -
        real'(model.signed_bin(model.peak_bin));
    expected = gen.phase + 3.141592653589793 / 2.0 + 2.0 * 3.141592653589793 * gen.freq * tau +
        3.141592653589793 * gen.freq * real'(model.seg_len - 1) +
        3.141592653589793 * offset_bins * real'(model.segments - 1) / real'(model.fft_size);
    difference = int'($signed(
        16'(int'(want.acq.phase) - int'($floor(
            expected / (2.0 * 3.141592653589793) * 65536.0 + 0.5
        )))
    ));
    if (difference > phase_worst) phase_worst = difference;
    if (-difference > phase_worst) phase_worst = -difference;
    checks++;
    if (difference > phase_tolerance || difference < -phase_tolerance)
      fail($sformatf(
           "PM phase %0d is %0d units from the data arm's (tolerance %0d)",
           want.acq.phase,
           difference,
           phase_tolerance
           ));
  endfunction

  // CORDIC angle error bound by the size of its input, abs(x) + abs(y)
  function int cordic_tolerance(int l1);
    if (l1 >= 2624) return 24;
    if (l1 >= 1024) return 55;
    if (l1 >= 256) return 176;
    return 573;
  endfunction

endclass

`endif
