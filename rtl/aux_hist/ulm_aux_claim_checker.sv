// Order of the slot claim and the auxiliary words of a readout, bound at the top level.
module ulm_aux_claim_checker
  import ulm_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              rdo_start,
    input logic [NTAG_W-1:0] rdo_tag,
    input logic              claim,
    input logic [NTAG_W-1:0] claim_tag,
    input logic              ardo_valid,
    input logic [NTAG_W-1:0] ardo_tag
);

  // CLAIM TRACKING
  // A readout start opens the nibble and the slot claim follows it. A claim of the nibble after
  // one of its auxiliary words would leave the formatter without a slot for that word. A nibble
  // that gets no claim at all loses its words, as a nibble dropped for lack of a slot.
  logic              started;
  logic              word_seen;
  logic [NTAG_W-1:0] started_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started   <= 1'b0;
      word_seen <= 1'b0;
    end else if (rdo_start) begin
      started     <= 1'b1;
      started_tag <= rdo_tag;
      word_seen   <= 1'b0;
    end else if (ardo_valid) begin
      word_seen <= 1'b1;
    end
  end

  a_word_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ardo_valid |-> started && !rdo_start && (started_tag == ardo_tag));

  a_claim_before_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim && (claim_tag == started_tag) |-> !word_seen && !ardo_valid);

endmodule
