// Register port master, host memory, sample source and PPS

class bdg_axil_master;

  virtual bdg_tb_axil_if vif;
  bdg_rng rng;
  int writes;
  int reads;
  int errors;
  int max_delay = 2;
  semaphore lock;

  function new(virtual bdg_tb_axil_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
    lock = new(1);
  endfunction

  task automatic idle();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Address and data go out in either order, each held until accepted
  task automatic write_resp(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp);
    bit aw_done;
    bit w_done;
    int aw_delay;
    int w_delay;
    aw_delay = rng.range(0, max_delay);
    w_delay  = rng.range(0, max_delay);
    aw_done  = 0;
    w_done   = 0;
    lock.get(1);
    @(posedge vif.clk);
    vif.bready <= rng.bit1();
    while (!aw_done || !w_done) begin
      if (!aw_done && aw_delay == 0) begin
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr;
      end
      if (!w_done && w_delay == 0) begin
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= 4'hF;
      end
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1;
        vif.wvalid <= 1'b0;
      end
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
    end
    vif.bready <= 1'b1;
    while (!(vif.bvalid && vif.bready)) begin
      @(posedge vif.clk);
      vif.bready <= 1'b1;
    end
    resp = vif.bresp;
    vif.bready <= 1'b0;
    writes++;
    lock.put(1);
  endtask

  task automatic write(input bit [15:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    write_resp(addr, data, resp);
    if (resp != AXI_RESP_OKAY) begin
      errors++;
      $error("register write %04h <= %08h: response %0d, expected OKAY", addr, data, resp);
    end
  endtask

  task automatic read_resp(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int delay;
    delay = rng.range(0, max_delay);
    lock.get(1);
    @(posedge vif.clk);
    repeat (delay) @(posedge vif.clk);
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.rready  <= rng.bit1();
    do @(posedge vif.clk); while (!vif.arready);
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b1;
    while (!(vif.rvalid && vif.rready)) begin
      @(posedge vif.clk);
      vif.rready <= 1'b1;
    end
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
    reads++;
    lock.put(1);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read_resp(addr, data, resp);
    if (resp != AXI_RESP_OKAY) begin
      errors++;
      $error("register read %04h: response %0d, expected OKAY", addr, resp);
    end
  endtask

  task automatic read64(input bit [15:0] addr_lo, output bit [63:0] data);
    bit [31:0] low;
    bit [31:0] high;
    read(addr_lo, low);
    read(addr_lo + 16'd4, high);
    data = {high, low};
  endtask

endclass

// AXI4 write slave with random ready, B latency and injected error responses
class bdg_axi_mem;

  virtual bdg_tb_axi_if vif;
  bdg_rng rng;
  byte unsigned mem[longint unsigned];

  // Knobs: percent of clocks a ready is high, B latency range
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_latency_min = 1;
  int b_latency_max = 4;

  // Error injection: bursts (counted from 0) that answer with err_resp
  int error_bursts[$];
  bit [1:0] err_resp = AXI_RESP_SLVERR;

  typedef struct {
    longint unsigned addr;
    int beats;
    int id;
    int number;
  } aw_t;
  aw_t aw_queue[$];
  aw_t b_queue[$];
  longint unsigned b_due[$];

  longint unsigned burst_addr[$];
  int burst_at[longint unsigned];
  int bursts;
  int beats;
  int protocol_errors;
  int outstanding;
  int max_outstanding;
  longint unsigned cycle;
  bit enabled = 1;

  // Held in reset with the block: queues dropped, readies and BVALID low
  bit in_reset = 0;

  // No new response while set, so issued bursts stay outstanding
  bit hold_b = 0;

  // Cycle in which each accepted AW was first presented, and of each B handshake
  longint unsigned aw_first_cycle[$];
  longint unsigned b_cycle[$];
  longint unsigned aw_since;
  bit aw_waiting;

  function new(virtual bdg_tb_axi_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
  endfunction

  task automatic idle();
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
  endtask

  function void protocol_error(string text);
    protocol_errors++;
    $error("AXI write master: %s", text);
  endfunction

  function bit [31:0] read32(longint unsigned addr);
    bit [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'h00;
    return value;
  endfunction

  // Number of the last burst written at an address, -1 if none: records leave in order, so
  // the burst that starts a record tells where the record stands across both rings
  function int burst_number_at(longint unsigned addr);
    return burst_at.exists(addr) ? burst_at[addr] : -1;
  endfunction

  function void clear(longint unsigned addr, int bytes, byte unsigned fill);
    for (int b = 0; b < bytes; b++) mem[addr+b] = fill;
  endfunction

  task automatic run();
    aw_t aw;
    aw_t wr;
    aw_t done;
    int beat;
    bit in_burst;
    bit [1:0] resp;
    in_burst = 0;
    beat = 0;
    idle();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (in_reset) begin
        aw_queue.delete();
        b_queue.delete();
        b_due.delete();
        in_burst = 0;
        outstanding = 0;
        aw_waiting = 0;
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.bvalid  <= 1'b0;
        continue;
      end
      if (vif.awvalid && !aw_waiting) begin
        aw_waiting = 1;
        aw_since   = cycle;
      end

      // Address channel
      if (vif.awvalid && vif.awready) begin
        aw_first_cycle.push_back(aw_since);
        aw_waiting = 0;
        aw.addr = vif.awaddr;
        aw.beats = vif.awlen + 1;
        aw.id = vif.awid;
        aw.number = bursts;
        burst_addr.push_back(aw.addr);
        burst_at[aw.addr] = bursts;
        bursts++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (vif.awburst != 2'b01)
          protocol_error($sformatf("AWBURST %0d, INCR expected", vif.awburst));
        if (vif.awsize != 3'd4)
          protocol_error($sformatf("AWSIZE %0d, 16 bytes expected", vif.awsize));
        if (vif.awlen > 15) protocol_error($sformatf("AWLEN %0d beyond 16 beats", vif.awlen));
        if (vif.awaddr[3:0] != 0)
          protocol_error($sformatf("AWADDR %h not beat aligned", vif.awaddr));
        if ((aw.addr >> 12) != ((aw.addr + 16 * aw.beats - 1) >> 12))
          protocol_error($sformatf("burst at %h of %0d beats crosses 4 KB", aw.addr, aw.beats));
        aw_queue.push_back(aw);
      end

      // Data channel, in address order
      if (vif.wvalid && vif.wready) begin
        if (!in_burst) begin
          if (aw_queue.size() == 0) begin
            protocol_error("W beat ahead of its address");
            aw.addr   = 0;
            aw.beats  = 1;
            aw.number = -1;
          end else aw = aw_queue[0];
          wr = aw;
          in_burst = 1;
          beat = 0;
        end
        for (int b = 0; b < AXI_STRB_W; b++)
        if (vif.wstrb[b]) mem[wr.addr+16*beat+b] = vif.wdata[8*b+:8];
        beats++;
        beat++;
        if (vif.wlast != (beat == wr.beats))
          protocol_error($sformatf(
                         "WLAST %0d on beat %0d of %0d (AW %0d at %0h, %0d AWs queued)",
                         vif.wlast,
                         beat,
                         wr.beats,
                         wr.number,
                         wr.addr,
                         aw_queue.size()
                         ));
        if (vif.wlast || beat == wr.beats) begin
          in_burst = 0;
          if (aw_queue.size() > 0) void'(aw_queue.pop_front());
          b_queue.push_back(wr);
          b_due.push_back(cycle + rng.range(b_latency_min, b_latency_max));
        end
      end

      // Response channel
      if (vif.bvalid && vif.bready) begin
        vif.bvalid <= 1'b0;
        outstanding--;
        b_cycle.push_back(cycle);
      end else if (vif.bvalid) begin
        // held until accepted
      end
      if ((!vif.bvalid || vif.bready) && !hold_b && b_queue.size() > 0 && b_due[0] <= cycle) begin
        // A response must not disturb the W burst still being received
        done = b_queue.pop_front();
        void'(b_due.pop_front());
        resp = AXI_RESP_OKAY;
        foreach (error_bursts[i]) if (error_bursts[i] == done.number) resp = err_resp;
        vif.bvalid <= 1'b1;
        vif.bid <= AXI_ID_W'(done.id);
        vif.bresp <= resp;
      end

      vif.awready <= enabled && (rng.range(1, 100) <= aw_ready_pct);
      vif.wready  <= enabled && (rng.range(1, 100) <= w_ready_pct);
    end
  endtask

endclass

// Sample source: noise floor plus every burst on its input sample grid. Sample values are a
// pure function of the sample index, so the model can rebuild any stretch of the input.
class bdg_iq_driver;

  virtual bdg_tb_iq_if vif;
  bdg_air_cfg air;
  bdg_burst_gen gen;
  bdg_rng rng;
  longint unsigned noise_seed;

  // Sample n is due at time t0 + n Ts, in clocks of the block's time counter
  real t0;
  longint next_sample;
  int jitter_max = 0;
  bit running;

  bdg_burst bursts[$];
  longint span_first[$];
  int span_count[$];
  real span_re[$][];
  real span_im[$][];

  int samples_sent;
  int samples_refused;
  int saturated;

  // While set the test drives tvalid and tdata itself, and samples falling due are skipped
  bit manual = 0;

  // Input valid gaps: from sample gap_at on, nothing is sent for gap_clocks clocks, and the
  // samples behind it then come one per clock until they are back on the grid
  longint gap_at[$];
  int gap_clocks[$];

  function new(virtual bdg_tb_iq_if vif, bdg_air_cfg air, bdg_burst_gen gen, longint unsigned seed);
    this.vif = vif;
    this.air = air;
    this.gen = gen;
    rng = new(seed);
    noise_seed = seed * 3 + 7;
    running = 0;
  endfunction

  // Start the grid at a time of the block's counter
  function void start(real t_start);
    t0 = t_start;
    next_sample = 0;
    running = 1;
  endfunction

  // First sample taken in the clock at or after time t
  virtual function longint first_sample_at(real t);
    longint n;
    n = longint'($floor((t - t0) / air.clocks_per_sample)) - 1;
    if (n < 0) n = 0;
    while (real'(accept_clock(n)) < t) n++;
    return n;
  endfunction

  // New grid after a reset of the time counter, with no bursts or gaps
  function void restart(real t_start);
    bursts.delete();
    span_first.delete();
    span_count.delete();
    span_re.delete();
    span_im.delete();
    gap_at.delete();
    gap_clocks.delete();
    start(t_start);
  endfunction

  virtual function void add_burst(bdg_burst b);
    longint first;
    int count;
    real re[];
    real im[];
    gen.extent(b, t0, air.clocks_per_sample, first, count);
    if (first < next_sample)
      $error(
          "burst %0d starts at sample %0d, already sent up to %0d", b.burst_id, first, next_sample
      );
    gen.waveform(b, t0, air.clocks_per_sample, first, count, re, im);
    bursts.push_back(b);
    span_first.push_back(first);
    span_count.push_back(count);
    span_re.push_back(re);
    span_im.push_back(im);
  endfunction

  function int quantize(real value);
    int q;
    q = int'(value);
    if (q > 32767) q = 32767;
    if (q < -32768) q = -32768;
    return q;
  endfunction

  // Input sample n as the port sees it
  virtual function void sample_value(longint n, output int re_q, output int im_q);
    real re;
    real im;
    if (air.noise_on) begin
      re = air.noise_rms * bdg_rng::gauss_at(noise_seed, n, 0);
      im = air.noise_rms * bdg_rng::gauss_at(noise_seed, n, 1);
    end else begin
      re = 0.0;
      im = 0.0;
    end
    foreach (span_first[s])
    if (n >= span_first[s] && n < span_first[s] + span_count[s]) begin
      re += span_re[s][n-span_first[s]];
      im += span_im[s][n-span_first[s]];
    end
    re_q = quantize(re);
    im_q = quantize(im);
  endfunction

  virtual function void samples(longint first, int count, bdg_cvec x);
    int re_q;
    int im_q;
    x.re = new[count];
    x.im = new[count];
    for (int n = 0; n < count; n++) begin
      sample_value(first + n, re_q, im_q);
      x.re[n] = real'(re_q);
      x.im[n] = real'(im_q);
    end
  endfunction

  // Clock in which sample n is taken: its grid instant rounded up, delayed by a jitter that is
  // a pure function of n and short enough to keep the order
  virtual function longint unsigned grid_clock(longint n);
    longint unsigned base;
    longint unsigned mix;
    int jitter;
    int limit;
    base   = longint'($ceil(t0 + real'(n) * air.clocks_per_sample));
    limit  = int'($floor(air.clocks_per_sample)) - 1;
    jitter = (jitter_max < limit) ? jitter_max : limit;
    if (jitter <= 0) return base;
    mix = (64'(n) + noise_seed) * 64'h9E37_79B9_7F4A_7C15;
    return base + (mix >> 40) % longint'(jitter + 1);
  endfunction

  // Gaps must lie far enough apart that each one is caught up before the next
  virtual function longint unsigned accept_clock(longint n);
    longint unsigned clock;
    longint unsigned late;
    clock = grid_clock(n);
    foreach (gap_at[g])
    if (n >= gap_at[g]) begin
      late = grid_clock(gap_at[g]) + longint'(gap_clocks[g]) + longint'(n - gap_at[g]);
      if (late > clock) clock = late;
    end
    return clock;
  endfunction

  function void add_gap(longint at, int clocks);
    gap_at.push_back(at);
    gap_clocks.push_back(clocks);
  endfunction

  task automatic run();
    int re_q;
    int im_q;
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    forever begin
      @(posedge vif.clk);
      if (vif.tvalid && !vif.tready) samples_refused++;
      if (manual) begin
        while (running && vif.time_now + 1 >= accept_clock(next_sample)) next_sample++;
        continue;
      end
      vif.tvalid <= 1'b0;
      if (!running) continue;

      // The sample driven now is taken in the clock after the one that just ended
      if (vif.time_now + 1 >= accept_clock(next_sample)) begin
        sample_value(next_sample, re_q, im_q);
        if (re_q == 32767 || re_q == -32768 || im_q == 32767 || im_q == -32768) saturated++;
        vif.tvalid <= 1'b1;
        vif.tdata  <= {16'(im_q), 16'(re_q)};
        next_sample++;
        samples_sent++;
      end
    end
  endtask

endclass
