// Floating-point model of the carrier unit's chip-grouping search over a PM preamble
`ifndef BDG_ACQ_GROUPING_SV
`define BDG_ACQ_GROUPING_SV

class bdg_acq_grouping;

  int sc_cycles;
  int preamble_len;
  bit bits[];

  // On-time chips after ideal timing and carrier loops: data arm on the imaginary axis
  real chip_i[];
  real chip_q[];

  int searches;
  int wrong;

  function new();
    searches = 0;
    wrong = 0;
  endfunction

  function int widest_offset();
    return (sc_cycles == 1) ? 1 : 2;
  endfunction

  // The unit's beats are the chips of a second window with the same settings and noise, built
  // with the first chip on sample 0 and no carrier offset, so that every even sample is a
  // chip centre. The pll's own input shares its noise with the acquisition window, which
  // this model does not reproduce.
  function void load(bdg_acq_gen gen, int preamble_len);
    int length;
    bit [23:0] state;
    this.sc_cycles = gen.sc_cycles;
    this.preamble_len = preamble_len;
    bits = new[preamble_len];
    state = gen.seed;
    foreach (bits[k]) begin
      bits[k] = state[0];
      state   = (state >> 1) ^ (state[0] ? gen.poly : 24'h0);
    end
    length = 4 * sc_cycles * preamble_len + 16;
    gen.start = 0.0;
    gen.freq = 0.0;
    gen.phase = 0.0;
    gen.make(length);
    chip_i = new[2 * sc_cycles * preamble_len];
    chip_q = new[2 * sc_cycles * preamble_len];
    foreach (chip_i[n]) begin
      chip_i[n] = real'(gen.window_i[2*n]);
      chip_q[n] = real'(gen.window_q[2*n]);
    end
  endfunction

  // Offset chosen by the preamble search when beat n is chip n + shift: the largest
  // |Re M_r| + |Im M_r| over preamble symbols 1 to P - 3, ties to the earlier of 0, -1, +1,
  // -2, +2
  function int search(int shift);
    int  order  [5];
    int  offset;
    int  first;
    real sum_i;
    real sum_q;
    real data_i;
    real data_q;
    real metric;
    real best;
    int  chosen;
    order  = '{0, -1, 1, -2, 2};
    best   = -1.0;
    chosen = 0;
    foreach (order[o]) begin
      offset = order[o];
      if (offset > widest_offset() || -offset > widest_offset()) continue;
      sum_i = 0.0;
      sum_q = 0.0;
      for (int k = 1; k <= preamble_len - 3; k++) begin
        first  = 2 * sc_cycles * k + offset + shift;
        data_i = 0.0;
        data_q = 0.0;
        for (int c = 0; c < 2 * sc_cycles; c++) begin
          data_i += (c % 2 == 1) ? -chip_i[first+c] : chip_i[first+c];
          data_q += (c % 2 == 1) ? -chip_q[first+c] : chip_q[first+c];
        end
        sum_i += bits[k] ? -data_i : data_i;
        sum_q += bits[k] ? -data_q : data_q;
      end
      metric = ((sum_i < 0.0) ? -sum_i : sum_i) + ((sum_q < 0.0) ? -sum_q : sum_q);
      if (metric > best) begin
        best   = metric;
        chosen = offset;
      end
    end
    return chosen;
  endfunction

  // Whether the grouping ends right for a burst whose beat 0 is chip shift
  function bit corrects(int shift);
    int chosen;
    if (shift > widest_offset() || -shift > widest_offset()) begin
      searches++;
      wrong++;
      return 0;
    end
    chosen = search(shift);
    searches++;
    if (chosen != -shift) wrong++;
    return chosen == -shift;
  endfunction

endclass

`endif
