// Burst layout of the carrier loop. It counts the symbols taken through the
// preamble and header, and after the header result through each codeword's
// unique word and payload, and tags every symbol with its kind, its known
// preamble or unique-word bit and the marks of the correlation windows.
module bdg_pll_layout
  import bdg_pkg::*;
  import bdg_pll_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [     PRE_W-1:0] preamble_len,
    input logic [    LFSR_W-1:0] pre_seed,
    input logic [    LFSR_W-1:0] pre_poly,
    input logic [UW_SYMBOLS-1:0] unique_word,

    // Burst progress
    input logic start,
    input logic fixed_part,
    input logic accept,

    // Header result
    input logic                  header_load,
    input logic                  header_qpsk,
    input logic [CW_INDEX_W-1:0] header_codewords,
    input logic [     PAY_W-1:0] header_payload_symbols,

    // Symbol being taken
    input  logic  [QUARTER_W-1:0] nco_quarters,
    output side_t                 side_in,
    output logic                  last_header,
    output logic                  last_payload
);

  logic [PRE_W-1:0] pre_count;
  logic [HDR_COUNT_W-1:0] hdr_count;
  logic [LFSR_W-1:0] lfsr;
  logic [CW_INDEX_W-1:0] cw_left;
  logic [UW_COUNT_W-1:0] uw_left;
  logic [PAY_W-1:0] pay_left;
  logic [PAY_W-1:0] pay_symbols;
  logic burst_qpsk;

  // Symbol classification
  always_comb begin
    side_in = '0;
    side_in.tag = nco_quarters;
    side_in.qpsk = burst_qpsk;
    if (fixed_part && pre_count != preamble_len) begin
      side_in.kind = KIND_PRE;
      side_in.known = lfsr[0];
      side_in.pre_gain = 1'b1;
      side_in.corr_first = (pre_count == preamble_len - PRE_W'(UW_SYMBOLS));
      side_in.corr_last = (pre_count == preamble_len - PRE_W'(1));
      side_in.qpsk = 1'b0;
    end else if (fixed_part) begin
      side_in.kind = KIND_HDR;
      side_in.qpsk = 1'b0;
    end else if (uw_left != '0) begin
      side_in.kind = KIND_UW;
      side_in.known = unique_word[6'(UW_COUNT_W'(UW_SYMBOLS)-uw_left)];
      side_in.corr_first = (uw_left == UW_COUNT_W'(UW_SYMBOLS));
      side_in.corr_last = (uw_left == UW_COUNT_W'(1));
      side_in.corr_uw = 1'b1;
    end else begin
      side_in.kind = KIND_PAY;
    end
  end

  assign last_header = (pre_count == preamble_len) && (hdr_count == HDR_COUNT_W'(HEADER_SYMBOLS - 1));
  assign last_payload = (uw_left == '0) && (pay_left == PAY_W'(1)) && (cw_left == CW_INDEX_W'(1));

  // Counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_count <= '0;
      hdr_count <= '0;
      lfsr <= '0;
      cw_left <= '0;
      uw_left <= '0;
      pay_left <= '0;
      pay_symbols <= '0;
      burst_qpsk <= 1'b0;
    end else if (start) begin
      pre_count <= '0;
      hdr_count <= '0;
      lfsr <= pre_seed;
      cw_left <= '0;
      uw_left <= '0;
      pay_left <= '0;
      burst_qpsk <= 1'b0;
    end else if (header_load) begin
      burst_qpsk <= header_qpsk;
      cw_left <= header_codewords;
      uw_left <= UW_COUNT_W'(UW_SYMBOLS);
      pay_left <= header_payload_symbols;
      pay_symbols <= header_payload_symbols;
    end else if (accept) begin
      if (fixed_part) begin
        if (pre_count != preamble_len) begin
          pre_count <= pre_count + PRE_W'(1);
          lfsr <= (lfsr >> 1) ^ (lfsr[0] ? pre_poly : LFSR_W'(0));
        end else begin
          hdr_count <= hdr_count + HDR_COUNT_W'(1);
        end
      end else if (uw_left != '0) begin
        uw_left <= uw_left - UW_COUNT_W'(1);
      end else if (pay_left == PAY_W'(1)) begin
        cw_left  <= cw_left - CW_INDEX_W'(1);
        uw_left  <= UW_COUNT_W'(UW_SYMBOLS);
        pay_left <= pay_symbols;
      end else begin
        pay_left <= pay_left - PAY_W'(1);
      end
    end
  end

endmodule
