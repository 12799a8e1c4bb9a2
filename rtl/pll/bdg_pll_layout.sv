// Burst layout of the carrier loop. It counts the symbols taken through the
// preamble and header, and after the header result through each codeword's
// unique word and payload, and tags every symbol with its kind, its known
// preamble or unique-word bit and the marks of the correlation windows. In
// PM mode it also counts the chips of each symbol, marks the carrier check and
// the symbols of the grouping searches, lengthens or shortens the regrouped
// symbol by the chosen offset, and takes up the data sign at that symbol.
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
    input logic                  pm,
    input logic [CHIP_POS_W-1:0] two_n,

    // Burst progress
    input logic start,
    input logic fixed_part,
    input logic accept,

    // Header result
    input logic                  header_load,
    input logic                  header_qpsk,
    input logic [CW_INDEX_W-1:0] header_codewords,
    input logic [     PAY_W-1:0] header_payload_symbols,

    // Carrier check and grouping search results
    input logic                        check_decided,
    input logic        [QUARTER_W-1:0] pm_measured,
    input logic signed [ OFFSET_W-1:0] group_offset,
    input logic                        data_negative,

    // Symbol being taken
    input  logic  [QUARTER_W-1:0] nco_quarters,
    output side_t                 side_in,
    output logic                  last_header,
    output logic                  last_payload,
    output logic                  regroup_next,
    output logic                  check_wait
);

  logic [PRE_W-1:0] pre_count;
  logic [HDR_COUNT_W-1:0] hdr_count;
  logic [LFSR_W-1:0] lfsr;
  logic [CW_INDEX_W-1:0] cw_left;
  logic [UW_COUNT_W-1:0] uw_left;
  logic [PAY_W-1:0] pay_left;
  logic [PAY_W-1:0] pay_symbols;
  logic burst_qpsk;
  logic [CHIP_POS_W-1:0] chip_pos;
  logic data_sign;

  // Chips of the symbol being taken, the preamble regrouped at P2-1 and P-1
  logic [PRE_W-1:0] half_len;
  logic half_regroup;
  logic pre_regroup;
  logic uw_regroup;
  logic regroup_symbol;
  logic [CHIP_POS_W:0] symbol_chips;
  logic chip_last;
  assign half_len = preamble_len >> 1;
  assign half_regroup = fixed_part && (pre_count == half_len - PRE_W'(1));
  assign pre_regroup = fixed_part && (pre_count == preamble_len - PRE_W'(1));
  assign uw_regroup = !fixed_part && (uw_left == UW_COUNT_W'(1));
  assign regroup_symbol = pm && (half_regroup || pre_regroup || uw_regroup);
  assign symbol_chips = (CHIP_POS_W + 1)'(two_n)
      + (regroup_symbol ? (CHIP_POS_W + 1)'(group_offset) : '0);
  assign chip_last = !pm || ((CHIP_POS_W + 1)'(chip_pos) == symbol_chips - (CHIP_POS_W + 1)'(1));
  assign regroup_next = regroup_symbol && (chip_pos == '0);

  // Carrier check over preamble symbols 0 to 63, its half turn carried by 64
  logic check_symbol;
  logic turn_symbol;
  assign check_symbol = fixed_part && (pre_count < PRE_W'(CHECK_SYMBOLS));
  assign turn_symbol  = fixed_part && (pre_count == PRE_W'(CHECK_SYMBOLS));
  assign check_wait   = pm && turn_symbol && (chip_pos == '0) && !check_decided;

  // PM lock windows: the first 64 header symbols and first 64 payload symbols
  logic [PAY_W-1:0] pay_taken;
  logic header_window;
  logic payload_window;
  assign pay_taken = pay_symbols - pay_left;
  assign header_window = fixed_part && (pre_count == preamble_len)
      && (hdr_count < HDR_COUNT_W'(UW_SYMBOLS));
  assign payload_window = !fixed_part && (uw_left == '0) && (pay_taken < PAY_W'(UW_SYMBOLS));

  // Search symbols: preamble 1 to P2-3 and P2+1 to P-3, unique word 0 to 61
  logic first_search;
  logic second_search;
  logic uw_search;
  assign first_search = fixed_part && (pre_count != '0) && (pre_count <= half_len - PRE_W'(3));
  assign second_search = fixed_part && (pre_count > half_len) && (pre_count <= preamble_len - PRE_W'(3));
  assign uw_search = !fixed_part && (uw_left >= UW_COUNT_W'(3));

  // Symbol classification
  always_comb begin
    side_in = '0;
    side_in.tag = nco_quarters;
    side_in.qpsk = burst_qpsk;
    if (pm) begin
      side_in.pm = 1'b1;
      side_in.chip_first = (chip_pos == '0);
      side_in.chip_odd = chip_pos[0];
      side_in.flip = (pm_measured - nco_quarters) == 2'd2;
      side_in.data_flip = regroup_next ? data_negative : data_sign;
      side_in.check = check_symbol;
      side_in.check_last = check_symbol && (pre_count == PRE_W'(CHECK_SYMBOLS - 1));
      side_in.rot = turn_symbol ? pm_measured : QUARTER_W'(0);
      side_in.search_negate = fixed_part && (pre_count != preamble_len) && (nco_quarters == 2'd2);
      side_in.search = first_search || second_search || uw_search;
      side_in.search_last = (first_search && (pre_count == half_len - PRE_W'(3)))
          || (second_search && (pre_count == preamble_len - PRE_W'(3)))
          || (uw_search && (uw_left == UW_COUNT_W'(3)));
      side_in.search_half = first_search;
      side_in.search_uw = uw_search;
    end
    side_in.chip_last = chip_last;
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

    // PM lock windows replace those of the preamble and the unique words
    if (pm) begin
      side_in.corr_first = (header_window && hdr_count == '0)
          || (payload_window && pay_taken == '0);
      side_in.corr_last = (header_window && hdr_count == HDR_COUNT_W'(UW_SYMBOLS - 1))
          || (payload_window && pay_taken == PAY_W'(UW_SYMBOLS - 1));
      side_in.corr_uw = 1'b0;
      side_in.corr_window = header_window || payload_window;
    end
  end

  assign last_header = (pre_count == preamble_len) && (hdr_count == HDR_COUNT_W'(HEADER_SYMBOLS - 1))
      && chip_last;
  assign last_payload = (uw_left == '0) && (pay_left == PAY_W'(1)) && (cw_left == CW_INDEX_W'(1))
      && chip_last;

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
      chip_pos <= '0;
    end else if (start) begin
      pre_count <= '0;
      hdr_count <= '0;
      lfsr <= pre_seed;
      cw_left <= '0;
      uw_left <= '0;
      pay_left <= '0;
      burst_qpsk <= 1'b0;
      chip_pos <= '0;
    end else if (header_load) begin
      burst_qpsk <= header_qpsk;
      cw_left <= header_codewords;
      uw_left <= UW_COUNT_W'(UW_SYMBOLS);
      pay_left <= header_payload_symbols;
      pay_symbols <= header_payload_symbols;
    end else if (accept && !chip_last) begin
      chip_pos <= chip_pos + CHIP_POS_W'(1);
    end else if (accept) begin
      chip_pos <= '0;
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

  // Data sign of the last search, from its regrouped symbol on
  always_ff @(posedge clk) begin
    if (!rst_n || start) data_sign <= 1'b0;
    else if (accept && regroup_next) data_sign <= data_negative;
  end

endmodule
