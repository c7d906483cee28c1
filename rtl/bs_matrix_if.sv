// Register-side port of the matrix RAM, used only while the engine is idle.
interface bs_matrix_if;
  import bs_pkg::*;

  logic          en;
  logic          we;
  logic [EDGE_W-1:0] addr;
  matrix_entry_t wdata;
  matrix_entry_t rdata;  // MATRIX_RD_LAT cycles after a read

  modport master(output en, output we, output addr, output wdata, input rdata);
  modport ram(input en, input we, input addr, input wdata, output rdata);
endinterface
