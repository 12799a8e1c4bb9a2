// Header result from the demapper to the carrier loop
interface bdg_hdr_if;
  import bdg_pkg::*;

  logic                         valid;
  logic                         ready;
  logic [       BURST_ID_W-1:0] burst_id;
  logic                         abort_burst;
  logic                         qpsk;
  logic [       CW_INDEX_W-1:0] codewords;
  logic [PAYLOAD_SYMBOLS_W-1:0] payload_symbols;

  modport dmp(output valid, burst_id, abort_burst, qpsk, codewords, payload_symbols, input ready);
  modport pll(input valid, burst_id, abort_burst, qpsk, codewords, payload_symbols, output ready);
endinterface
