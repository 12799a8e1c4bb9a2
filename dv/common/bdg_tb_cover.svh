// Cover points of the test plan seen by the host and the scoreboard

typedef class bdg_frame_rec;
typedef class bdg_status_rec;
typedef class bdg_expect;

// Decoded frames: shape is 16 for QPSK plus the shipped code number, or -1
covergroup bdg_frame_cg with function sample (int shape, bit at_cap, bit early_stop);
  code: coverpoint shape {
    bins bpsk_r12_k1024 = {0};
    bins bpsk_r12_k4096 = {1};
    bins bpsk_r12_k16384 = {2};
    bins bpsk_r23_k1024 = {3};
    bins bpsk_r23_k4096 = {4};
    bins bpsk_r23_k16384 = {5};
    bins bpsk_r45_k1024 = {6};
    bins bpsk_r45_k4096 = {7};
    bins bpsk_r45_k16384 = {8};
    bins qpsk_r12_k1024 = {16};
    bins qpsk_r12_k4096 = {17};
    bins qpsk_r12_k16384 = {18};
    bins qpsk_r23_k1024 = {19};
    bins qpsk_r23_k4096 = {20};
    bins qpsk_r23_k16384 = {21};
    bins qpsk_r45_k1024 = {22};
    bins qpsk_r45_k4096 = {23};
    bins qpsk_r45_k16384 = {24};
  }
  iterations_at_cap: coverpoint at_cap {bins yes = {1};}
  early_termination: coverpoint early_stop {bins yes = {1};}
endgroup

covergroup bdg_status_cg with function sample (
    bdg_flags_t flags, int frames, bit crc_fail, bit parity_fail, bit bin_edge, bit search_limit
);
  missed: coverpoint flags.missed {bins set = {1};}
  config_err: coverpoint flags.config_err {bins set = {1};}
  win_cut: coverpoint flags.win_cut {bins set = {1};}
  overrun: coverpoint flags.overrun {bins set = {1};}
  no_detect: coverpoint flags.no_detect {bins set = {1};}
  empty_entry: coverpoint flags.empty_entry {bins set = {1};}
  truncated: coverpoint flags.truncated {bins set = {1};}
  slip: coverpoint flags.slip {bins set = {1};}
  frames: coverpoint frames {bins none = {0}; bins one = {1}; bins several = {[2 : 63]};}
  crc_fail: coverpoint crc_fail {bins yes = {1};}
  parity_fail: coverpoint parity_fail {bins yes = {1};}
  offset_bin_edge: coverpoint bin_edge {bins yes = {1};}
  offset_search_limit: coverpoint search_limit {bins yes = {1};}
endgroup

covergroup bdg_capture_cg with function sample (bit across_wrap);
  burst_across_wrap: coverpoint across_wrap {bins yes = {1};}
endgroup

class bdg_plan_cover;

  bdg_frame_cg   frame_cov;
  bdg_status_cg  status_cov;
  bdg_capture_cg capture_cov;
  bdg_pm_cover   pm_cover;

  function new();
    frame_cov   = new();
    status_cov  = new();
    capture_cov = new();
    pm_cover    = new();
  endfunction

  function void frame(bdg_expect e, bdg_frame_rec f);
    int shape;
    shape = -1;
    if (f.crc_ok && f.parity_ok && e.burst != null && e.burst.code != null)
      foreach (bdg_codes_pkg::CODE_NAME[i])
      if (e.burst.code.name == bdg_codes_pkg::CODE_NAME[i]) shape = 16 * e.burst.code.qpsk + i;
    frame_cov.sample(shape, f.iterations == e.iter_cap, f.parity_ok && f.iterations < e.iter_cap);
  endfunction

  // An offset is on a bin edge within 10 thousandths of a half bin, and at the search limit
  // when it lies in the outermost bin searched
  function void status(bdg_expect e, bdg_status_rec s);
    int offset;
    bit edge_hit;
    bit limit_hit;
    if (e.burst != null && e.prof != null) begin
      offset = (e.burst.residual_milli_bin < 0) ? -e.burst.residual_milli_bin :
          e.burst.residual_milli_bin;
      edge_hit = (offset % 1000) inside {[490 : 510]};
      limit_hit = offset >= 1000 * e.prof.bin_limit - 500;
    end
    status_cov.sample(s.flags, s.frames, s.frames != s.frames_crc_ok,
                      s.frames != s.frames_parity_ok, edge_hit, limit_hit);
    pm_cover.status(e, s);
  endfunction

  function void capture_wrap(bit across_wrap);
    capture_cov.sample(across_wrap);
  endfunction

endclass
