// Modcod table, two pages of 64 entries. Each used byte of the four entry
// words is its own small RAM, so byte strobes need no read-modify-write, and
// the valid bits sit in flops so the table reads empty after reset. The
// demapper's lookups have priority on the read port and answer two clocks
// after the request; a register read waits for a free clock.
module bdg_ctl_modcod
  import bdg_pkg::*;
  import bdg_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   wr_en,
    // Only the offset bits inside the window are decoded here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXIL_ADDR_W-1:0] wr_addr,
    input logic [     WORD_W-1:0] wr_data,
    input logic [     STRB_W-1:0] wr_strb,

    input  logic                   rd_req,
    input  logic [AXIL_ADDR_W-1:0] rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   rd_done,
    output logic [     WORD_W-1:0] rd_data,

    bdg_mem_if.slave lookup
);

  localparam int ENTRIES = MODCOD_PAGES * MODCOD_ENTRIES;
  localparam int WORD_SEL_W = $clog2(MODCOD_WORDS);
  localparam int ENTRY_LSB = $clog2(MODCOD_STRIDE);
  localparam logic [MODCOD_WORDS-1:0][WORD_W-1:0] WORD_MASK = {
    MC_WORD3_MASK, MC_WORD2_MASK, MC_WORD1_MASK, MC_WORD0_MASK
  };

  logic        [      ENTRIES-1:0]             valid_bits;

  logic        [MODCOD_ADDR_W-1:0]             wr_entry;
  logic        [   WORD_SEL_W-1:0]             wr_word;
  logic        [MODCOD_ADDR_W-1:0]             rd_entry;
  logic        [   WORD_SEL_W-1:0]             rd_word;

  logic                                        lookup_take;
  logic                                        reg_issue;
  logic                                        reg_waiting;
  logic        [   WORD_SEL_W-1:0]             reg_word;
  logic                                        lookup_stage;
  logic                                        read_valid;
  logic                                        ram_rd_en;
  logic        [MODCOD_ADDR_W-1:0]             ram_rd_addr;
  logic        [ MODCOD_WORDS-1:0][WORD_W-1:0] ram_rdata;
  logic        [ MODCOD_WORDS-1:0][WORD_W-1:0] entry_words;
  bdg_modcod_t                                 entry;

  assign wr_entry = wr_addr[ENTRY_LSB+:MODCOD_ADDR_W];
  assign wr_word = wr_addr[WORD_LSB+:WORD_SEL_W];
  assign rd_entry = rd_addr[ENTRY_LSB+:MODCOD_ADDR_W];
  assign rd_word = rd_addr[WORD_LSB+:WORD_SEL_W];

  // Read port arbitration
  assign lookup.req_ready = rst_n;
  assign lookup_take = lookup.req_valid && lookup.req_ready;
  assign reg_issue = rd_req && !reg_waiting && !lookup_take;
  assign ram_rd_en = lookup_take || reg_issue;
  assign ram_rd_addr = lookup_take ? lookup.req_addr : rd_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_waiting <= 1'b0;
      lookup_stage <= 1'b0;
      lookup.rsp_valid <= 1'b0;
    end else begin
      reg_waiting <= reg_issue;
      lookup_stage <= lookup_take;
      lookup.rsp_valid <= lookup_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_issue) begin
      reg_word <= rd_word;
    end
    if (ram_rd_en) begin
      read_valid <= valid_bits[ram_rd_addr];
    end
  end

  // Byte lanes
  for (genvar w = 0; w < MODCOD_WORDS; w++) begin : g_word
    for (genvar b = 0; b < STRB_W; b++) begin : g_byte
      if (WORD_MASK[w][8*b+:8] != 8'h00) begin : g_lane
        bdg_ram_1r1w #(
            .DEPTH(ENTRIES),
            .WIDTH(8)
        ) u_lane (
            .clk    (clk),
            .rd_en  (ram_rd_en),
            .rd_addr(ram_rd_addr),
            .rd_data(ram_rdata[w][8*b+:8]),
            .wr_en  (wr_en && wr_word == WORD_SEL_W'(w) && wr_strb[b]),
            .wr_addr(wr_entry),
            .wr_data(wr_data[8*b+:8])
        );
      end else begin : g_empty
        assign ram_rdata[w][8*b+:8] = 8'h00;
      end
    end
  end

  // Valid bits live in word 0 bit 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_bits <= '0;
    end else if (wr_en && wr_word == '0 && wr_strb[0]) begin
      valid_bits[wr_entry] <= wr_data[MC_VALID];
    end
  end

  always_comb begin
    for (int w = 0; w < MODCOD_WORDS; w++) begin
      entry_words[w] = ram_rdata[w] & WORD_MASK[w];
    end
    entry_words[0][MC_VALID] = read_valid;
  end

  // Register reads
  assign rd_done = rd_req && reg_waiting;
  assign rd_data = entry_words[reg_word];

  // Lookup response
  always_comb begin
    entry.valid = entry_words[0][MC_VALID];
    entry.qpsk = entry_words[0][MC_QPSK];
    entry.codewords = entry_words[0][MC_CODEWORDS+:CW_INDEX_W];
    entry.lift_m = entry_words[0][MC_LIFT_M+:LIFT_W];
    entry.rows = entry_words[0][MC_ROWS+:ROWS_W];
    entry.cols = entry_words[0][MC_COLS+:COLS_W];
    entry.code_base = entry_words[1][MC_CODE_BASE+:CODE_ADDR_W];
    entry.code_len = entry_words[1][MC_CODE_LEN+:CODE_LEN_W];
    entry.punct_mask = {entry_words[3][MC_PUNCT_HI+:MC_PUNCT_HI_W], entry_words[2]};
    entry.info_cols = entry_words[3][MC_INFO_COLS+:COLS_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup.rsp_rdata <= '0;
    end else if (lookup_stage) begin
      lookup.rsp_rdata <= entry.valid ? entry : '0;
    end
  end

endmodule
