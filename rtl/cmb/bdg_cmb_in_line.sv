// Delay line of one combiner port. Samples are written by the port's own
// beat count into a 32-sample history in flops and, four to a word, into a
// single-port RAM. A read asks for TAPS consecutive samples from a first
// index and gets them two clocks later: recent samples come from the
// history, older ones from four cached words that follow the read point and
// are fetched from the RAM ahead of use. A completed word is written at
// once, and fetches take the other clocks, at least three in four.
module bdg_cmb_in_line #(
    parameter int LINE_SAMPLES = 16384,
    parameter int WIDTH = 32,
    parameter int TAPS = 4,
    parameter int INDEX_W = 32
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
  localparam int HISTORY = 32;
  localparam int HISTORY_W = $clog2(HISTORY);
  localparam int SLOTS = 4;
  localparam int SLOT_W = $clog2(SLOTS);

  // Write side
  logic [WIDTH-1:0] history[HISTORY];
  logic [WORD_W-1:0] words_written;
  logic [WORD_W-1:0] words_done;
  logic write_due;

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

  // Cached words: slot k holds word base + k
  logic [WORD_W-1:0] base;
  logic [SLOTS-1:0] slot_valid;
  logic [LANES*WIDTH-1:0] slot_data[SLOTS];
  logic [WORD_W-1:0] new_base;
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

  // Fetch engine: the lowest empty slot whose word is in the RAM and not yet
  // overwritten, unless that word is already on its way
  logic wanted;
  logic fetch;
  logic [SLOT_W-1:0] fetch_slot;
  logic [WORD_W-1:0] fetch_word;
  logic returning;
  logic [WORD_W-1:0] return_word;

  // Until the RAM has been filled once, a word before the first one (a
  // negative index) is not in it either
  logic lapped;

  function automatic logic in_ram(logic [WORD_W-1:0] word, logic [WORD_W-1:0] written, logic full);
    logic [WORD_W-1:0] behind;
    behind = written - word;
    return behind != '0 && behind <= WORD_W'(WORDS) &&
        (full || behind[ADDR_W:0] <= written[ADDR_W:0]);
  endfunction

  always_comb begin
    wanted = 1'b0;
    fetch_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_valid[slot] && in_ram(
              base + WORD_W'(slot), words_written, lapped
          ) && !(returning && return_word == base + WORD_W'(slot))) begin
        wanted = 1'b1;
        fetch_slot = SLOT_W'(slot);
      end
    end
    fetch_word = base + WORD_W'(fetch_slot);
    fetch = wanted && !write_due;
  end

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [LANES*WIDTH-1:0] ram_wdata;
  logic [LANES*WIDTH-1:0] ram_rdata;

  always_comb begin
    ram_we   = !fetch && write_due;
    ram_en   = fetch || write_due;
    ram_addr = fetch ? fetch_word[ADDR_W-1:0] : words_written[ADDR_W-1:0];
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
      returning <= 1'b0;
    end else begin
      if (ram_we) begin
        words_written <= words_written + 1'b1;
        if (words_written[ADDR_W-1:0] == '1) begin
          lapped <= 1'b1;
        end
      end
      returning <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      return_word <= fetch_word;
    end
  end

  // Slot update: a returning word lands where its word sits after this
  // clock's shift, and a jump empties every slot
  logic [WORD_W-1:0] next_base;
  logic [WORD_W-1:0] return_offset;

  always_comb begin
    next_base = jump ? new_base : shift ? base + 1'b1 : base;
    return_offset = return_word - next_base;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base <= '0;
      slot_valid <= '0;
    end else begin
      base <= next_base;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (jump) begin
          slot_valid[slot] <= 1'b0;
        end else if (returning && !jump && return_offset == WORD_W'(slot)) begin
          slot_valid[slot] <= 1'b1;
        end else if (shift) begin
          slot_valid[slot] <= slot < SLOTS - 1 ? slot_valid[slot+1] : 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (returning && return_offset == WORD_W'(slot)) begin
        slot_data[slot] <= ram_rdata;
      end else if (shift && slot < SLOTS - 1) begin
        slot_data[slot] <= slot_data[(slot+1)%SLOTS];
      end
    end
  end

  // Serve the taps one clock after the request, from the state the request
  // left behind
  logic serve;
  logic [INDEX_W-1:0] serve_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serve <= 1'b0;
    end else begin
      serve <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      serve_first <= rd_first;
    end
  end

  logic [INDEX_W-1:0] tap_index[TAPS];
  logic [INDEX_W-1:0] tap_age[TAPS];
  logic [WORD_W-1:0] tap_slot[TAPS];
  logic [TAPS-1:0] from_history;
  logic [TAPS-1:0] from_slot;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      tap_index[tap] = serve_first + INDEX_W'(tap);
      tap_age[tap] = count - tap_index[tap];
      tap_slot[tap] = tap_index[tap][INDEX_W-1:2] - base;
      from_history[tap] = tap_age[tap] != '0 && tap_age[tap] <= INDEX_W'(HISTORY);
      from_slot[tap] = tap_slot[tap] < WORD_W'(SLOTS) && slot_valid[tap_slot[tap][SLOT_W-1:0]];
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
        tap_data[tap] <= from_history[tap] ? history[tap_index[tap][HISTORY_W-1:0]] :
            slot_data[tap_slot[tap][SLOT_W-1:0]][tap_index[tap][1:0]*WIDTH+:WIDTH];
      end
    end
  end

endmodule
