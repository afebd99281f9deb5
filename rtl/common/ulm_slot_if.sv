// Access to one record slot's bunch words, served by the formatter.
interface ulm_slot_if;
  import ulm_pkg::*;

  logic req;
  logic we;
  logic [$clog2(NUM_REC_SLOTS)-1:0] slot;
  logic [BUNCH_W-1:0] addr;
  logic [SLOT_DATA_W-1:0] wdata;   // {corrected, raw}
  logic wflag;                     // untrusted bunch, with a write
  logic rvalid;                    // SLOT_RD_LAT cycles after a read request
  logic [SLOT_DATA_W-1:0] rdata;   // corrected data
  logic rsbe;                      // single-bit error corrected
  logic rdbe;                      // uncorrectable

  modport client(output req, output we, output slot, output addr, output wdata, output wflag,
                 input rvalid, input rdata, input rsbe, input rdbe);
  modport server(input req, input we, input slot, input addr, input wdata, input wflag,
                 output rvalid, output rdata, output rsbe, output rdbe);
endinterface
