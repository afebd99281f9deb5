// Pipeline and RAM port invariants of one histogram bank, bound from the testbench.
module ulm_hist_bank_checker
  import ulm_pkg::*;
#(
    parameter int READ_PHASE = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        PHASE_W-1:0] phase,
    input logic                       read_ce,
    input logic [$clog2(NUM_SLOTS):0] read_addr,
    input logic                       s1_valid,
    input logic [        BUNCH_W-1:0] s1_bunch,
    input logic                       s1_port,
    input logic                       s2_valid,
    input logic [        BUNCH_W-1:0] s2_bunch,
    input logic                       s2_port,
    input logic                       s3_valid,
    input logic [$clog2(NUM_SLOTS):0] s3_addr,
    input logic                       ram_ce,
    input logic                       word_readout,
    input logic                       word_event
);

  localparam int SLOT_AW = $clog2(NUM_SLOTS);
  localparam int ADDR_W = SLOT_AW + 1;
  localparam int WRITE_DELAY = 3;  // read phase to write phase

  logic [ADDR_W-1:0] s1_addr;
  logic [ADDR_W-1:0] s2_addr;
  logic              pending_same_word;

  assign s1_addr = {s1_bunch[SLOT_AW-1:0], s1_port};
  assign s2_addr = {s2_bunch[SLOT_AW-1:0], s2_port};
  assign pending_same_word = (s1_valid && (s1_addr == read_addr)) ||
      (s2_valid && (s2_addr == read_addr)) || (s3_valid && (s3_addr == read_addr));

  // INVARIANTS
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_ce && s3_valid));

  a_no_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_ce && pending_same_word));

  a_write_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s3_valid || (phase == PHASE_W'(READ_PHASE + WRITE_DELAY)) ||
      (phase == PHASE_W'(READ_PHASE + WRITE_DELAY + 1)));

  a_read_stage_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s1_valid || (phase == PHASE_W'(READ_PHASE + 1)) || (phase == PHASE_W'(READ_PHASE + 2)));

  a_word_stage_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s2_valid || word_readout || word_event) || (phase == PHASE_W'(READ_PHASE + 2)) ||
      (phase == PHASE_W'(READ_PHASE + 3)));

  a_free_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_ce && (phase == PHASE_W'(FREE_PHASE))));

endmodule
