// Register bus and command error pulses from the command receiver to the register file.
interface ulm_reg_if;
  import ulm_pkg::*;

  logic wr;                        // pulse
  logic rd;                        // pulse
  logic [REG_ADDR_W-1:0] addr;
  logic [REG_DATA_W-1:0] wdata;
  logic rvalid;                    // pulse, at most 8 cycles after rd
  logic [REG_DATA_W-1:0] rdata;
  logic err_opcode;                // pulses, counted by the register file
  logic err_parity;
  logic err_release;
  logic err_guard;
  logic err_busy;
  logic step_seen;                 // pulse, well-formed SCAN_STEP, counted with scan mode off

  modport master(output wr, output rd, output addr, output wdata, input rvalid, input rdata,
                 output err_opcode, output err_parity, output err_release, output err_guard,
                 output err_busy, output step_seen);
  modport slave(input wr, input rd, input addr, input wdata, output rvalid, output rdata,
                input err_opcode, input err_parity, input err_release, input err_guard,
                input err_busy, input step_seen);
endinterface
