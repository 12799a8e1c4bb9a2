// Per-window combiner result from the combiner to the output unit
interface bdg_cmb_rec_if;
  import bdg_pkg::*;

  logic                          valid;
  logic         [BURST_ID_W-1:0] burst_id;
  bdg_cmb_rec_t                  rec;

  modport src(output valid, burst_id, rec);
  modport dst(input valid, burst_id, rec);
endinterface
