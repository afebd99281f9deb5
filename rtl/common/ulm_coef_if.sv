// Voted read port of the coefficient store.
interface ulm_coef_if;
  import ulm_pkg::*;

  logic req;                        // held until ack
  logic [COEF_ADDR_W-1:0] addr;
  logic ack;                        // pulse, rdata valid
  logic [REG_DATA_W-1:0] rdata;     // word-wise majority of the three copies
  logic disagree;                   // one copy differed from the vote

  modport client(output req, output addr, input ack, input rdata, input disagree);
  modport store(input req, input addr, output ack, output rdata, output disagree);
endinterface
