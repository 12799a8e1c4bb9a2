// Tagged record stream from the output unit to the DMA
interface bdg_rec_if;
  import bdg_pkg::*;

  logic                        valid;
  logic                        ready;
  logic      [ AXI_DATA_W-1:0] data;
  bdg_ring_e                   ring;
  logic                        first;
  logic                        last;
  logic      [REC_BEATS_W-1:0] beats;

  modport src(output valid, data, ring, first, last, beats, input ready);
  modport dst(input valid, data, ring, first, last, beats, output ready);
endinterface
