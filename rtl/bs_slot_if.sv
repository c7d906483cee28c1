// Client port of the slot buffer.
interface bs_slot_if;
  import bs_pkg::*;

  logic                                  en;
  logic                                  we;
  logic [SLOT_W-1:0]                     slot;
  logic [NUM_PLANES-1:0]                 planes;  // one bit per plane_e
  logic [COL_W-1:0]                      addr;
  logic [NUM_PLANES-1:0][Z-1:0]          wdata;
  logic [NUM_PLANES-1:0][Z-1:0]          rdata;  // SLOT_RD_LAT cycles after a read

  modport client(
      output en,
      output we,
      output slot,
      output planes,
      output addr,
      output wdata,
      input rdata
  );
  modport buffer(
      input en,
      input we,
      input slot,
      input planes,
      input addr,
      input wdata,
      output rdata
  );
endinterface
