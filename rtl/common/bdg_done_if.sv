// Burst done from the demapper to the capture ring
interface bdg_done_if;
  import bdg_pkg::*;

  logic                  valid;
  logic                  ready;
  logic [BURST_ID_W-1:0] burst_id;

  modport dmp(output valid, burst_id, input ready);
  modport cap(input valid, burst_id, output ready);
endinterface
