// Cover points of PM bursts seen in the status records

typedef class bdg_status_rec;
typedef class bdg_expect;
typedef class bdg_pm_burst;

covergroup bdg_pm_status_cg with function sample (
    int sc_decoded, bit regroup, bit pm_qpsk, bit carrier_pm
);
  sc_cycles: coverpoint sc_decoded {
    bins one = {1};
    bins two_to_four = {[2 : 4]};
    bins five_to_eight = {[5 : 8]};
    bins nine_to_sixteen = {[9 : 16]};
  }
  chip_regroup: coverpoint regroup {bins yes = {1};}
  qpsk_in_pm: coverpoint pm_qpsk {bins set = {1};}
  carrier_mode: coverpoint carrier_pm {bins psk = {0}; bins pm = {1};}
endgroup

class bdg_pm_cover;

  bdg_pm_status_cg status_cov;

  function new();
    status_cov = new();
  endfunction

  // N counts once a PM burst sent by the test has a frame with parity ok, and a regrouping is
  // a slip in such a burst; the carrier-mode bin follows the record's own bit
  function void status(bdg_expect e, bdg_status_rec s);
    bdg_pm_burst pb;
    int sc_decoded;
    bit pm_sent;
    sc_decoded = 0;
    pm_sent = e.carrier_pm && e.burst != null && $cast(pb, e.burst);
    if (pm_sent && s.frames_parity_ok > 0) sc_decoded = pb.sc_cycles;
    status_cov.sample(sc_decoded, pm_sent && s.slips > 0, s.flags.pm_qpsk, s.carrier_pm);
  endfunction

endclass
