// Schedule and RAM port invariants of one histogram bank, bound from the testbench.
module ulm_hist_bank_checker
  import ulm_pkg::*;
#(
    parameter int READ_PHASE = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        PHASE_W-1:0] phase,
    input logic                       xing_valid,
    input logic                       xing_discard,
    input logic [        BUNCH_W-1:0] xing_bunch,
    input logic                       write_slot,
    input logic                       ram_ce,
    input logic                       ram_we,
    input logic [$clog2(NUM_SLOTS):0] ram_addr,      // bunch slot and port
    input logic                       word_readout,
    input logic                       word_event
);

  localparam int WRITE_DELAY = 3;  // read phase to write phase
  localparam int SLOT_AW = $clog2(NUM_SLOTS);
  localparam int ADDR_W = SLOT_AW + 1;

  // SCHEDULE
  logic              read_slot;
  logic              read_port;
  logic              write_port;
  logic [ADDR_W-1:0] schedule_addr;

  assign read_slot = xing_valid && ((phase == PHASE_W'(READ_PHASE)) ||
      (phase == PHASE_W'(READ_PHASE + 1)));
  assign read_port = (phase == PHASE_W'(READ_PHASE + 1));
  assign write_port = (phase == PHASE_W'(READ_PHASE + WRITE_DELAY + 1));
  assign schedule_addr = {xing_bunch[SLOT_AW-1:0], write_slot ? write_port : read_port};

  // REGISTERED COMMAND
  // The command decoded a cycle ahead must match the schedule of the phase it is issued in.
  a_command_ce :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_ce == ((read_slot && !xing_discard) || write_slot));

  a_command_we :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we == write_slot);

  a_command_addr :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_ce || (ram_addr == schedule_addr));

  // INVARIANTS
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_slot && write_slot));

  a_write_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ram_we || (phase == PHASE_W'(READ_PHASE + WRITE_DELAY)) ||
      (phase == PHASE_W'(READ_PHASE + WRITE_DELAY + 1)));

  a_read_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_ce && !ram_we) || (phase == PHASE_W'(READ_PHASE)) ||
      (phase == PHASE_W'(READ_PHASE + 1)));

  a_word_stage_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(word_readout || word_event) || (phase == PHASE_W'(READ_PHASE + 2)) ||
      (phase == PHASE_W'(READ_PHASE + 3)));

  a_free_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_ce && (phase == PHASE_W'(FREE_PHASE))));

  // Every read of a crossing is followed by its write three phases later
  logic [WRITE_DELAY-1:0] reads_ago;

  always_ff @(posedge clk) begin
    if (!rst_n) reads_ago <= '0;
    else reads_ago <= {reads_ago[WRITE_DELAY-2:0], read_slot && !xing_discard};
  end

  a_read_then_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reads_ago[WRITE_DELAY-1] || write_slot || !xing_valid);

endmodule
