// Schedule, RAM port and readout invariants of the auxiliary histogram, bound from the testbench.
module ulm_aux_hist_checker
  import ulm_pkg::*;
#(
    parameter int READ_PHASE = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               xing,
    input logic [PHASE_W-1:0] phase,
    input logic               sec_aux,
    input logic               act_valid,
    input logic               act_restart,
    input logic               act_discard,
    input logic               ram_ce,
    input logic               ram_we,
    input logic               rdo_valid,
    input logic               err_valid,
    input logic               aux_idle
);

  localparam int READOUT_PHASE = READ_PHASE + 2;
  localparam int XFER_PHASE = 10;
  localparam int CLAIM_PHASE = 5;  // earliest phase after the slot claim of the readout

  logic ram_read;
  logic ram_write;
  logic owed;

  assign ram_read = ram_ce && !ram_we;
  assign ram_write = ram_ce && ram_we;
  assign owed = act_valid && act_restart && !act_discard && sec_aux;

  logic rdo_valid_q;
  logic sec_aux_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdo_valid_q <= 1'b0;
      sec_aux_q   <= 1'b0;
    end else begin
      rdo_valid_q <= rdo_valid;
      sec_aux_q   <= sec_aux;
    end
  end

  // PER-CROSSING TALLY
  // Each flag covers the cycles from the crossing strobe up to the cycle before.
  logic read_seen;
  logic write_seen;
  logic rdo_seen;
  logic event_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen  <= 1'b0;
      write_seen <= 1'b0;
      rdo_seen   <= 1'b0;
      event_seen <= 1'b0;
    end else if (xing) begin
      read_seen  <= ram_read;
      write_seen <= ram_write;
      rdo_seen   <= rdo_valid;
      event_seen <= err_valid;
    end else begin
      read_seen  <= read_seen || ram_read;
      write_seen <= write_seen || ram_write;
      rdo_seen   <= rdo_seen || rdo_valid;
      event_seen <= event_seen || err_valid;
    end
  end

  // ONE ACCESS PER CROSSING
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && !xing && read_seen));

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && !xing && write_seen));

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(err_valid && !xing && event_seen));

  a_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) !(rdo_valid && !xing && rdo_seen));

  a_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ram_read || (phase == PHASE_W'(READ_PHASE)));

  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ram_write || (phase == PHASE_W'(READ_PHASE + 4)));

  // READOUT
  a_word_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rdo_valid || (act_valid && act_restart && !act_discard));

  a_word_after_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rdo_valid || ((phase >= PHASE_W'(CLAIM_PHASE)) && (phase < PHASE_W'(XFER_PHASE))));

  a_word_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(rdo_valid && rdo_valid_q));

  a_word_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(owed && (phase == PHASE_W'(XFER_PHASE))) || rdo_seen);

  a_word_at_readout_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(owed && (phase == PHASE_W'(READOUT_PHASE))) || rdo_valid);

  // SECTION OFF
  a_no_ram_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) sec_aux || !ram_ce);

  a_no_word_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) sec_aux || !rdo_valid);

  a_no_event_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) sec_aux || sec_aux_q || !err_valid);

  // Two crossings after the section is switched off nothing is left in flight.
  localparam int DRAIN_CYCLES = 2 * NUM_PHASES;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic [DRAIN_W-1:0] off_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || sec_aux) off_cycles <= '0;
    else if (off_cycles != DRAIN_W'(DRAIN_CYCLES)) off_cycles <= off_cycles + DRAIN_W'(1);
  end

  a_idle_while_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      (off_cycles != DRAIN_W'(DRAIN_CYCLES)) || aux_idle);

endmodule
