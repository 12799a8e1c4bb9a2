// Bank handoff tokens in codeword order, with the burst descriptors in line
interface bdg_tok_if;
  import bdg_pkg::*;

  logic          valid;
  logic          ready;
  bdg_tok_kind_e kind;
  bdg_desc_t     desc;
  bdg_cw_t       cw;

  modport src(output valid, kind, desc, cw, input ready);
  modport dst(input valid, kind, desc, cw, output ready);
endinterface
