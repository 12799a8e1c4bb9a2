// Burst link between units: data beats bracketed by START and END descriptors
interface bdg_link_if #(
    parameter int DATA_W = 24
);
  import bdg_pkg::*;

  // Data
  logic                       valid;
  logic                       ready;
  logic      [    DATA_W-1:0] data;
  logic      [BURST_ID_W-1:0] burst_id;

  // Descriptors
  logic                       desc_valid;
  logic                       desc_ready;
  bdg_desc_t                  desc;

  modport src(output valid, data, burst_id, desc_valid, desc, input ready, desc_ready);
  modport dst(input valid, data, burst_id, desc_valid, desc, output ready, desc_ready);
endinterface
