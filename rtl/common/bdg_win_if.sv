// Front-end output to the capture ring, real time, no ready
interface bdg_win_if;
  import bdg_pkg::*;

  logic                         valid;
  bdg_sample_t                  sample;
  logic                         sow;
  logic                         in_win;
  logic        [BURST_ID_W-1:0] burst_id;

  // End of window, one clock after its last sample; cut when closed early
  logic                         eow;
  logic                         cut;

  modport src(output valid, sample, sow, in_win, burst_id, eow, cut);
  modport dst(input valid, sample, sow, in_win, burst_id, eow, cut);
endinterface
