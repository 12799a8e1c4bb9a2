// Magnitude and pair-cell stage on its own, over the whole rail range
module bdg_acq_mag_tb;

  localparam int MaxLog2 = 10;
  localparam int RailWidth = 18;
  localparam int MagWidth = 2 * RailWidth;
  localparam int WordWidth = 2 * RailWidth;
  localparam real ClockPeriod = 2.353;
  localparam longint RailMin = -(longint'(1) << (RailWidth - 1));
  localparam longint RailMax = (longint'(1) << (RailWidth - 1)) - 1;
  localparam longint PairMax = (longint'(1) << MagWidth) - 1;
  localparam int WatchdogClocks = 4000;

  typedef enum int {
    GRID_LOW,
    GRID_HIGH,
    FLOOR,
    MIXED,
    RANDOM
  } pattern_t;

  typedef struct packed {
    logic [15:0]          hyp;
    logic [MaxLog2-1:0]   bin;
    logic                 searched;
    logic [MagWidth-1:0]  mag;
    logic [WordWidth-1:0] data;
    logic [WordWidth-1:0] late;
    logic                 early_larger;
    logic                 pair;
    logic                 last;
  } cell_t;

  logic                 clk;
  logic                 rst_n;
  logic                 clear;
  logic                 pm_mode;
  logic [          3:0] fft_log2;
  logic [          9:0] bin_limit;
  logic                 in_valid;
  logic [WordWidth-1:0] in_data;
  logic                 cell_valid;
  logic                 cell_end;
  logic [  MaxLog2-1:0] cell_bin;
  logic                 cell_searched;
  logic [ MagWidth-1:0] cell_mag;
  logic [WordWidth-1:0] cell_data;
  logic [WordWidth-1:0] cell_data_late;
  logic                 cell_early_larger;
  logic                 busy;

  bdg_acq_mag #(
      .MAX_LOG2(MaxLog2),
      .RAIL_W  (RailWidth),
      .MAG_W   (MagWidth)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .pm_mode          (pm_mode),
      .fft_log2         (fft_log2),
      .bin_limit        (bin_limit),
      .in_valid         (in_valid),
      .in_data          (in_data),
      .cell_valid       (cell_valid),
      .cell_end         (cell_end),
      .cell_bin         (cell_bin),
      .cell_searched    (cell_searched),
      .cell_mag         (cell_mag),
      .cell_data        (cell_data),
      .cell_data_late   (cell_data_late),
      .cell_early_larger(cell_early_larger),
      .busy             (busy)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  int checks;
  int errors;

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("acq mag: %s", text);
    end
  endfunction

  // Reference from the specification
  function automatic logic [WordWidth-1:0] pack(longint re, longint im);
    return {RailWidth'(im), RailWidth'(re)};
  endfunction

  function automatic longint magnitude(logic [WordWidth-1:0] word);
    longint re;
    longint im;
    re = longint'($signed(word[RailWidth-1:0]));
    im = longint'($signed(word[WordWidth-1:RailWidth]));
    return re * re + im * im;
  endfunction

  function automatic int bit_reverse(int value, int width);
    int result = 0;
    for (int i = 0; i < width; i++) result |= ((value >> i) & 1) << (width - 1 - i);
    return result;
  endfunction

  function automatic bit in_bin_limit(int bin, int size, int limit);
    int signed_bin;
    signed_bin = (bin < size / 2) ? bin : bin - size;
    if (signed_bin < 0) signed_bin = -signed_bin;
    return signed_bin <= limit;
  endfunction

  // Model state, restarted by clear
  int position;
  int frame;
  logic [WordWidth-1:0] held[1 << MaxLog2];
  cell_t expected[$];
  int idle_clocks;

  function automatic void take_word(logic [WordWidth-1:0] word);
    int size;
    cell_t entry;
    longint early;
    longint late;
    longint sum;

    size = 1 << fft_log2;
    entry = '0;
    entry.hyp = 16'(pm_mode ? frame - 1 : frame);
    entry.bin = MaxLog2'(bit_reverse(position, int'(fft_log2)));
    entry.searched = in_bin_limit(int'(entry.bin), size, int'(bin_limit));
    entry.last = (position == size - 1);
    if (!pm_mode) begin
      entry.mag  = MagWidth'(magnitude(word));
      entry.data = word;
      expected.push_back(entry);
    end else begin
      if (frame > 0) begin
        early = magnitude(held[position]);
        late = magnitude(word);
        sum = early + late;
        entry.pair = 1'b1;
        entry.mag = MagWidth'((sum > PairMax) ? PairMax : sum);
        entry.data = held[position];
        entry.late = word;
        entry.early_larger = (early >= late);
        expected.push_back(entry);
      end
      held[position] = word;
    end

    if (position == size - 1) begin
      position = 0;
      frame++;
    end else begin
      position++;
    end
  endfunction

  function automatic void compare_cell();
    cell_t want;
    string where;

    if (expected.size() == 0) begin
      check(1'b0, $sformatf("cell out with none expected (bin %0d)", cell_bin));
      return;
    end
    want  = expected.pop_front();
    where = $sformatf("%s cell (%0d, %0d)", want.pair ? "pair" : "single", want.hyp, want.bin);
    check(cell_bin == want.bin, $sformatf("%s: cell_bin %0d", where, cell_bin));
    check(cell_searched == want.searched, $sformatf("%s: cell_searched %0b", where, cell_searched));
    check(cell_end == want.last, $sformatf("%s: cell_end %0b", where, cell_end));
    check(cell_mag == want.mag, $sformatf("%s: cell_mag %0d, want %0d", where, cell_mag, want.mag));
    check(cell_data == want.data, $sformatf("%s: cell_data %h", where, cell_data));

    // The specification gives the late word and the flag only for pair cells
    if (want.pair) begin
      check(cell_data_late == want.late, $sformatf("%s: cell_data_late %h", where, cell_data_late));
      check(cell_early_larger == want.early_larger, $sformatf(
            "%s: cell_early_larger %0b", where, cell_early_larger));
    end
  endfunction

  // Monitor and watchdog
  always @(posedge clk) begin
    int pending;
    pending = expected.size();
    if (!rst_n) begin
      expected.delete();
      idle_clocks = 0;
    end else begin
      if (clear) begin
        check(pending == 0 && !cell_valid, "clear while cells are still due");
        position = 0;
        frame = 0;
      end
      if (in_valid) take_word(in_data);
      if (cell_valid) compare_cell();

      // A cell still due after this clock must show as busy
      if (pending > 1 || (pending == 1 && !cell_valid)) check(busy, "busy low with cells due");

      if (pending > 0 && !cell_valid) idle_clocks++;
      else idle_clocks = 0;
      if (idle_clocks > WatchdogClocks)
        $fatal(1, "watchdog: %0d clocks without a cell, %0d due", idle_clocks, pending);
    end
  end

  // Stimulus
  logic [WordWidth-1:0] corners[8];

  initial begin
    corners[0] = pack(RailMin, RailMin);
    corners[1] = pack(RailMax, RailMax);
    corners[2] = pack(0, 0);
    corners[3] = pack(RailMin, 0);
    corners[4] = pack(0, RailMin);
    corners[5] = pack(RailMax, RailMin);
    corners[6] = pack(RailMin, RailMax);
    corners[7] = pack(1, -1);
  end

  function automatic longint random_rail();
    return longint'($signed(RailWidth'($urandom)));
  endfunction

  function automatic logic [WordWidth-1:0] mixed_word();
    int kind;
    kind = $urandom_range(0, 7);
    case (kind)
      0: return corners[$urandom_range(0, 7)];
      1: return pack(RailMin, random_rail());
      2: return pack(random_rail(), RailMin);
      3: return pack(RailMax, random_rail());
      4: return pack(longint'($urandom_range(0, 8)) - 4, longint'($urandom_range(0, 8)) - 4);
      default: return pack(random_rail(), random_rail());
    endcase
  endfunction

  // GRID_LOW followed by GRID_HIGH pairs every corner with every corner at N = 64
  function automatic logic [WordWidth-1:0] pattern_word(pattern_t pattern, int index);
    case (pattern)
      GRID_LOW: return corners[index%8];
      GRID_HIGH: return corners[(index/8)%8];
      FLOOR: return corners[0];
      MIXED: return mixed_word();
      default: return pack(random_rail(), random_rail());
    endcase
  endfunction

  task automatic idle(int clocks);
    repeat (clocks) begin
      in_valid <= 1'b0;
      in_data  <= WordWidth'({$urandom, $urandom});
      @(posedge clk);
    end
  endtask

  task automatic drain();
    int waited = 0;
    while (expected.size() != 0) begin
      idle(1);
      waited++;
      if (waited > 2 * WatchdogClocks)
        $fatal(1, "watchdog: %0d cells never came out", expected.size());
    end
    idle(8);
    check(!busy, "busy still high after the last cell");
  endtask

  // The stream pauses after every pass_frames frames and the stage empties, as between passes
  task automatic run_job(bit pm, int log2, int limit, pattern_t patterns[], int pass_frames,
                         int gap_percent);
    int size;
    size = 1 << log2;
    pm_mode   <= pm;
    fft_log2  <= 4'(log2);
    bin_limit <= 10'(limit);
    idle(2);
    clear <= 1'b1;
    idle(1);
    clear <= 1'b0;
    idle($urandom_range(1, 6));

    foreach (patterns[f]) begin
      if (f > 0 && f % pass_frames == 0) idle($urandom_range(20, 80));
      for (int t = 0; t < size; t++) begin
        if ($urandom_range(0, 99) < gap_percent) idle($urandom_range(1, 3));
        in_valid <= 1'b1;
        in_data  <= pattern_word(patterns[f], t);
        @(posedge clk);
      end
    end
    drain();
  endtask

  int random_jobs;

  initial begin
    pattern_t patterns[];

    checks = 0;
    errors = 0;
    position = 0;
    frame = 0;
    idle_clocks = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    pm_mode = 1'b0;
    fft_log2 = 4'd6;
    bin_limit = '0;
    in_valid = 1'b0;
    in_data = '0;
    if (!$value$plusargs("random_jobs=%d", random_jobs)) random_jobs = 8;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    idle(2);

    // PSK cells
    patterns = '{GRID_LOW, GRID_HIGH, FLOOR, MIXED};
    run_job(1'b0, 6, 1023, patterns, 2, 0);
    patterns = '{MIXED, RANDOM, MIXED};
    run_job(1'b0, 7, 5, patterns, 2, 20);

    // PM pair cells with every corner as the earlier and the later cell
    patterns = '{GRID_LOW, GRID_HIGH, FLOOR, FLOOR, GRID_LOW, MIXED, FLOOR, GRID_HIGH};
    run_job(1'b1, 6, 1023, patterns, 3, 0);
    patterns = '{MIXED, MIXED, MIXED, MIXED, MIXED};
    run_job(1'b1, 6, 0, patterns, 2, 25);
    patterns = '{RANDOM, GRID_LOW, FLOOR, MIXED, GRID_HIGH, MIXED};
    run_job(1'b1, 7, 20, patterns, 4, 10);
    patterns = '{MIXED, FLOOR, MIXED, FLOOR};
    run_job(1'b1, 10, 300, patterns, 2, 0);
    patterns = '{FLOOR, GRID_LOW, MIXED};
    run_job(1'b1, 8, 1023, patterns, 1, 0);

    // PSK after PM, then PM again with the old frame still held
    patterns = '{FLOOR, MIXED};
    run_job(1'b0, 6, 31, patterns, 2, 0);
    patterns = '{MIXED, MIXED, MIXED};
    run_job(1'b1, 6, 32, patterns, 3, 5);

    // Random jobs
    for (int job = 0; job < random_jobs; job++) begin
      int frames;
      int log2;
      log2 = $urandom_range(6, MaxLog2);
      frames = $urandom_range(1, log2 > 8 ? 3 : 6);
      patterns = new[frames];
      foreach (patterns[f]) patterns[f] = pattern_t'($urandom_range(0, 4));
      run_job(1'($urandom_range(0, 1)), log2, $urandom_range(0, 1023), patterns, $urandom_range(1, 3
              ), $urandom_range(0, 1) * $urandom_range(0, 30));
    end

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
