// Acquisition corner cases at the top level, included in the environment class

// Reference mode with P = 512, so the 64 segments fill the 64-point FFT without padding. A
// carrier on a bin edge then loses the full 3.9 dB and falls between two equal cells, and a
// carrier on a bin centre leaves every other bin on a null of the segment spectrum.
function void unpadded_profile();
  reference_profile();
  prof.preamble_len = 512;
  air.preamble_len  = prof.preamble_len;
endfunction

// One burst per residual carrier (thousandths of a bin, no residual rate). A carrier within
// the bin limit must be detected and decoded, and one past it must give no detection. The
// model's CFAR statistic must be clear of the threshold, so that the small differences
// between its front end and the block's cannot decide the outcome.
task automatic run_offsets(int offsets[$]);
  bdg_burst b[$];
  bdg_expect e;
  bdg_expect planned[$];
  bdg_status_rec record;
  longint unsigned s;
  longint unsigned n;
  int limit;
  int detectable;
  int signed_bin;
  real design_bins;
  real model_bins;

  unpadded_profile();
  codes.push_back(shipped_code(0, 1, 2));
  gen.add_code(codes[0], 5);
  iq.start(1000.0);
  limit = 1000 * prof.bin_limit;
  detectable = 0;
  s = 40_000;
  foreach (offsets[i]) begin
    b.push_back(new_burst(600, 1));
    b[i].residual_milli_bin = offsets[i];
    b[i].rate_residual_ppm = 0;
    n = window_clocks(b[i]);
    plan(b[i], s, n, 0, e);
    iq.add_burst(b[i]);
    predict(e);
    $display("%s, residual %.3f bins, model CFAR statistic %.2f times the threshold",
             b[i].sprint(), real'(offsets[i]) / 1000.0, e.model_cfar_ratio);
    if (offsets[i] <= limit && offsets[i] >= -limit) begin
      check_model(e);
      sb.check(e.model_cfar_ratio >= 2.0, $sformatf(
               "model: burst %0d at %.3f bins only %.2f times the CFAR threshold",
               e.burst_id,
               real'(offsets[i]) / 1000.0,
               e.model_cfar_ratio
               ));
      detectable++;
    end else begin
      e.expect_frames = 0;
      e.no_detect = 1;
      sb.check(!e.model_detect && e.model_cfar_ratio <= 0.8, $sformatf(
               "model: burst %0d at %.3f bins, past the limit, detect %0d at %.2f times the CFAR threshold",
               e.burst_id,
               real'(offsets[i]) / 1000.0,
               e.model_detect,
               e.model_cfar_ratio
               ));
    end
    sb.add(e);
    planned.push_back(e);
    s += n + 64'(int'(256.0 * air.clocks_per_symbol()));
  end
  directed_program(b);
  commit_schedule();
  enable();
  wait_records(offsets.size(), s + 400_000 - iq_vif.time_now);
  expect_reg(REG_CNT_OPENED, 32'hFFFF_FFFF, 32'(offsets.size()), "CNT_OPENED");
  expect_reg(REG_CNT_DETECTED, 32'hFFFF_FFFF, 32'(detectable), "CNT_DETECTED");

  // Every search keeps its peak within the bin limit, detected or not. The frequency is held
  // to the model's search on the same samples, because the scoreboard's 0.5 bin passes a
  // carrier on a bin edge without any interpolation.
  for (int i = 0; i < sb.status_seen && i < planned.size(); i++) begin
    record = host.parse_status(64 * i);
    signed_bin = (record.peak_bin < prof.fft_size() / 2) ? record.peak_bin :
          record.peak_bin - prof.fft_size();
    design_bins = real'(record.freq) / 4294967296.0 / prof.bin_cycles_per_symbol();
    model_bins = planned[i].model_freq / prof.bin_cycles_per_symbol();
    sb.check(bdg_dsp::abs_real(design_bins - model_bins) <= 0.05, $sformatf(
             "burst %0d: acquisition frequency %.4f bins, model %.4f bins within 0.05",
             record.burst_id,
             design_bins,
             model_bins
             ));
    sb.check(signed_bin <= prof.bin_limit && signed_bin >= -prof.bin_limit, $sformatf(
             "burst %0d: peak bin %0d beyond the bin limit %0d",
             record.burst_id,
             signed_bin,
             prof.bin_limit
             ));
  end
endtask

// Carriers on bin edges, on both sides of zero
task automatic test_acq_bin_edge();
  int offsets[$];
  offsets.push_back(4500);
  offsets.push_back(-2500);
  run_offsets(offsets);
endtask

// Carriers 0.3 bin inside the bin limit, which must be detected, and one bin past it, which
// must not. One bin past, the last searched bin lies on the first null of the carrier's
// spectrum, so nothing of the preamble reaches the searched cells.
task automatic test_acq_search_limit();
  int offsets[$];
  offsets.push_back(7700);
  offsets.push_back(9000);
  offsets.push_back(-7700);
  offsets.push_back(-9000);
  run_offsets(offsets);
endtask
