// Port into one LLR bank, driven by its current owner
interface bdg_bank_if;
  import bdg_pkg::*;

  logic                   rd_en;
  logic [BANK_ADDR_W-1:0] rd_addr;
  logic [BANK_DATA_W-1:0] rd_data;
  logic                   wr_en;
  logic [BANK_ADDR_W-1:0] wr_addr;
  logic [BANK_DATA_W-1:0] wr_data;

  modport owner(output rd_en, rd_addr, wr_en, wr_addr, wr_data, input rd_data);
  modport bank(input rd_en, rd_addr, wr_en, wr_addr, wr_data, output rd_data);
endinterface
