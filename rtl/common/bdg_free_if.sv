// Bank release from the output unit back to the bank owner
interface bdg_free_if;
  import bdg_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [BANK_ID_W-1:0] bank;

  modport src(output valid, bank, input ready);
  modport dst(input valid, bank, output ready);
endinterface
