// Capture ring testbench: burst plan and window model
package bdg_cap_tb_pkg;
  import bdg_pkg::*;

  // One planned burst
  class cap_burst;
    int unsigned id;
    bit skip;
    bit empty;
    int length;
    bit cut;
    int gap;
    int valid_percent;
    bit detect;
    int index;
    int done_after;
    bit stray_done;
    bdg_flags_t skip_flags;

    function new(int unsigned id);
      this.id = id;
      skip = 0;
      empty = 0;
      length = 100;
      cut = 0;
      gap = 5;
      valid_percent = 50;
      detect = 1;
      index = 20;
      done_after = -1;
      stray_done = 0;
      skip_flags = '0;
    endfunction

    // Sample i of this window. Q always has its top bit set, so a stored
    // sample is never zero and zeros mark samples past the stored end.
    function bdg_sample_t sample (int i);
      bdg_sample_t value;
      value.i = 12'(i);
      value.q = {1'b1, 7'(id), 4'(i >> 12)};
      return value;
    endfunction

    function bdg_desc_t start_desc();
      bdg_desc_t desc;
      desc = '0;
      desc.kind = DESC_START;
      desc.burst_id = 8'(id);
      desc.entry = 4'(id);
      desc.profile = 2'(id >> 1);
      desc.page = id[0];
      desc.win_time = 64'(id) * 64'd1000 + 64'd7;
      desc.skip = skip;
      desc.flags = skip ? skip_flags : '0;
      desc.prof.sample_period = 32'h0002_0000 + 32'(id);
      desc.prof.acq.preamble_len = 14'(256 + id);
      return desc;
    endfunction
  endclass

  // What the testbench learns about one window from the data it reads
  class cap_window;
    cap_burst burst;
    int first_zero;
    int last_stored;
    int sent;
    bit closed_before_end;
    bit ended;
    bit done_sent;
    int beats;
    int end_overrun_count;
    bit end_overrun;

    function new(cap_burst burst);
      this.burst = burst;
      first_zero = 1 << 30;
      last_stored = -1;
      sent = 0;
      closed_before_end = 0;
      ended = 0;
      done_sent = 0;
      beats = 0;
      end_overrun_count = 0;
      end_overrun = 0;
    endfunction

    // Returns an error text, or "" when the sample fits the window
    function string observe(int i, bdg_sample_t seen);
      if (i < 0) begin
        if (seen != '0) return $sformatf("index %0d before the window gave %h", i, seen);
        return "";
      end
      if (seen == '0) begin
        if (i < first_zero) first_zero = i;
        if (i <= last_stored) begin
          return $sformatf("index %0d zero but index %0d was stored", i, last_stored);
        end
        return "";
      end
      if (i >= burst.length || seen != burst.sample(i)) begin
        return $sformatf("index %0d expected %h seen %h", i, burst.sample(i), seen);
      end
      if (i > last_stored) last_stored = i;
      if (i >= first_zero)
        return $sformatf("index %0d stored but index %0d was zero", i, first_zero);
      return "";
    endfunction
  endclass

endpackage
