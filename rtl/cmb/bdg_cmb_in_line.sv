// Delay line of one combiner port. Samples are written by the port's own
// beat count into a history of the last HISTORY samples in flops and, four
// to a word, into a single-port RAM. A read asks for TAPS consecutive samples
// from a first index and gets them two clocks later: recent samples come
// from the history, older ones from four cached words that start at the
// read's first word and are fetched from the RAM ahead of use. A completed
// word is written at once, and fetches take the other clocks, at least three
// in four.
module bdg_cmb_in_line #(
    parameter int LINE_SAMPLES = 16384,
    parameter int WIDTH = 32,
    parameter int TAPS = 4,
    parameter int INDEX_W = 32,
    parameter int HISTORY = 32
) (
    input logic clk,
    input logic rst_n,

    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,

    input logic               rd_valid,
    input logic [INDEX_W-1:0] rd_first,

    output logic [   TAPS-1:0][WIDTH-1:0] tap_data,
    output logic [   TAPS-1:0]            tap_served,
    output logic [INDEX_W-1:0]            count
);

  localparam int LANES = 4;
  localparam int WORDS = LINE_SAMPLES / LANES;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int WORD_W = INDEX_W - 2;
  localparam int HISTORY_W = $clog2(HISTORY);
  localparam int SLOTS = 4;
  localparam int SLOT_W = $clog2(SLOTS);

  // Write side
  logic [WIDTH-1:0] history[HISTORY];
  logic [WORD_W-1:0] words_written;
  logic [WORD_W-1:0] words_done;
  logic write_due;
  logic lapped;

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      history[count[HISTORY_W-1:0]] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (wr_valid) begin
      count <= count + 1'b1;
    end
  end

  assign words_done = count[INDEX_W-1:2];
  assign write_due  = words_written != words_done;

  // Cached words: slot k holds word base + k. Every read moves the base to
  // its first word, by one word (a shift) or anywhere (a jump).
  logic [WORD_W-1:0] base;
  logic [WORD_W-1:0] new_base;
  logic [SLOTS-1:0] slot_valid;
  logic [LANES*WIDTH-1:0] slot_data[SLOTS];
  logic shift;
  logic jump;

  assign new_base = rd_first[INDEX_W-1:2];

  always_comb begin
    shift = 1'b0;
    jump  = 1'b0;
    if (rd_valid && new_base != base) begin
      shift = new_base == base + 1'b1;
      jump  = !shift;
    end
  end

  // Words written ahead of the base, kept as a register so that the fetch
  // test compares with constants
  logic [WORD_W-1:0] lead;
  logic base_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead <= '0;
    end else if (jump) begin
      lead <= words_written + WORD_W'(write_due) - new_base;
    end else begin
      lead <= lead + WORD_W'(write_due) - WORD_W'(shift);
    end
  end

  // Word base + k is in the RAM and not yet overwritten when 1 <= lead - k <=
  // WORDS. Until the RAM has been filled once, a word before the first one
  // is not in it either.
  logic [SLOTS-1:0] in_ram;

  always_comb begin
    base_low = &base[WORD_W-1:2];
    for (int slot = 0; slot < SLOTS; slot++) begin
      in_ram[slot] = lead >= WORD_W'(slot + 1) && lead <= WORD_W'(slot + WORDS) &&
          (lapped || !base[WORD_W-1] || (base_low && 32'(base[1:0]) + slot >= SLOTS));
    end
  end

  // Fetch engine: the lowest empty slot whose word is in the RAM, unless that
  // word is already returning
  logic returning;
  logic [SLOT_W-1:0] return_slot;
  logic wanted;
  logic fetch;
  logic [SLOT_W-1:0] fetch_slot;

  always_comb begin
    wanted = 1'b0;
    fetch_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_valid[slot] && in_ram[slot] && !(returning && return_slot == SLOT_W'(slot))) begin
        wanted = 1'b1;
        fetch_slot = SLOT_W'(slot);
      end
    end
    fetch = wanted && !write_due;
  end

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [LANES*WIDTH-1:0] ram_wdata;
  logic [LANES*WIDTH-1:0] ram_rdata;

  always_comb begin
    ram_we   = write_due;
    ram_en   = fetch || write_due;
    ram_addr = write_due ? words_written[ADDR_W-1:0] : base[ADDR_W-1:0] + ADDR_W'(fetch_slot);
    for (int lane = 0; lane < LANES; lane++) begin
      ram_wdata[lane*WIDTH+:WIDTH] = history[{words_written[HISTORY_W-3:0], 2'(lane)}];
    end
  end

  bdg_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(LANES * WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_written <= '0;
      lapped <= 1'b0;
    end else if (ram_we) begin
      words_written <= words_written + 1'b1;
      if (words_written[ADDR_W-1:0] == '1) begin
        lapped <= 1'b1;
      end
    end
  end

  // A fetched word returns in the next clock to the slot its word has moved
  // to; a jump or a shift past slot 0 drops it
  logic [SLOT_W-1:0] landing;
  logic lands;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returning <= 1'b0;
    end else begin
      returning <= fetch && !jump && !(shift && fetch_slot == '0);
    end
    return_slot <= fetch_slot - SLOT_W'(shift);
  end

  always_comb begin
    lands   = returning && !jump && !(shift && return_slot == '0);
    landing = return_slot - SLOT_W'(shift);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base <= '0;
      slot_valid <= '0;
    end else begin
      if (rd_valid) begin
        base <= new_base;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (jump) begin
          slot_valid[slot] <= 1'b0;
        end else if (lands && landing == SLOT_W'(slot)) begin
          slot_valid[slot] <= 1'b1;
        end else if (shift) begin
          slot_valid[slot] <= slot < SLOTS - 1 ? slot_valid[(slot+1)%SLOTS] : 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (lands && landing == SLOT_W'(slot)) begin
        slot_data[slot] <= ram_rdata;
      end else if (shift && slot < SLOTS - 1) begin
        slot_data[slot] <= slot_data[(slot+1)%SLOTS];
      end
    end
  end

  // Serve the taps one clock after the read, when the base is the read's
  // first word. The first tap's age at that clock is taken at the read.
  logic serve;
  logic [HISTORY_W-1:0] serve_first;
  logic [INDEX_W-1:0] serve_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serve <= 1'b0;
    end else begin
      serve <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      serve_first <= rd_first[HISTORY_W-1:0];
      serve_age   <= count + INDEX_W'(wr_valid) - rd_first;
    end
  end

  logic [INDEX_W-1:0] tap_age[TAPS];
  logic [2:0] tap_lane[TAPS];
  logic [TAPS-1:0] from_history;
  logic [TAPS-1:0] from_slot;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      tap_age[tap] = serve_age - INDEX_W'(tap);
      tap_lane[tap] = 3'(serve_first[1:0]) + 3'(tap);
      from_history[tap] = tap_age[tap] != '0 && tap_age[tap] <= INDEX_W'(HISTORY);
      from_slot[tap] = slot_valid[SLOT_W'(tap_lane[tap][2])];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_served <= '0;
    end else begin
      for (int tap = 0; tap < TAPS; tap++) begin
        tap_served[tap] <= serve && (from_history[tap] || from_slot[tap]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (serve) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        tap_data[tap] <= from_history[tap] ?
            history[serve_first+HISTORY_W'(tap)] :
            slot_data[SLOT_W'(tap_lane[tap][2])][tap_lane[tap][1:0]*WIDTH+:WIDTH];
      end
    end
  end

endmodule
