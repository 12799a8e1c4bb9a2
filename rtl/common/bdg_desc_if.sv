// Descriptor channel, valid/ready
interface bdg_desc_if;
  import bdg_pkg::*;

  logic      valid;
  logic      ready;
  bdg_desc_t desc;

  modport src(output valid, desc, input ready);
  modport dst(input valid, desc, output ready);
endinterface
