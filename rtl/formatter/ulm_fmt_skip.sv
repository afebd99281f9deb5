// Skip counter of the record slots, with a parity bit that follows the count.
module ulm_fmt_skip #(
    parameter int SLOT_W = 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,          // soft reset
    input  logic                                    claim,          // a claim takes the count
    input  logic                                    claim_fail,     // a nibble found no slot
    input  logic [ulm_pkg::NUM_REC_SLOTS-1:0]       drop,           // held slot dropped at reinit
    input  logic                                    cut,            // held slot of a cut record
    input  logic [                SLOT_W-1:0]       cut_slot,
    input  logic [ulm_pkg::NUM_REC_SLOTS-1:0][31:0] slot_skip,      // skip counts in the headers
    input  logic [ulm_pkg::NUM_REC_SLOTS-1:0]       slot_skip_err,
    output logic [                      31:0]       count,
    output logic                                    parity
);
  import ulm_pkg::*;

  localparam int SKIP_W = 32;
  localparam int SUM_W = SKIP_W + 2;

  // LOST NIBBLES
  // The events are registered, and the header counts they give back are read one cycle later, before
  // a new claim can overwrite the freed slot's header. A claim in the two cycles after a loss leaves
  // it to the following record.
  logic                     claim_fail_q;
  logic [NUM_REC_SLOTS-1:0] drop_q;
  logic                     cut_q;
  logic [       SLOT_W-1:0] cut_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      claim_fail_q <= 1'b0;
      drop_q       <= '0;
      cut_q        <= 1'b0;
      cut_slot_q   <= '0;
    end else begin
      claim_fail_q <= claim_fail;
      drop_q       <= drop;
      cut_q        <= cut;
      cut_slot_q   <= cut_slot;
    end
  end

  // The header counts of the lost nibbles are summed in a second stage and added to the count in a
  // third, so no stage holds more than one wide adder. The sum is used only with its valid bit, which
  // is set only after a loss, so an upset in the idle sum register adds nothing.
  logic [SUM_W-1:0] adds;
  logic             operand_err;
  logic [SUM_W-1:0] adds_q;
  logic             adds_valid_q;
  logic             adds_err_q;

  always_comb begin
    logic [SUM_W-1:0] first;
    logic [SUM_W-1:0] second;
    logic [SUM_W-1:0] third;
    logic [      2:0] events;
    first = drop_q[0] ? SUM_W'(slot_skip[0]) : '0;
    second = drop_q[1] ? SUM_W'(slot_skip[1]) : '0;
    third = cut_q ? SUM_W'(slot_skip[cut_slot_q]) : '0;
    events = 3'(claim_fail_q) + 3'(drop_q[0]) + 3'(drop_q[1]) + 3'(cut_q);
    adds = first + second + third + SUM_W'(events);
    operand_err = (drop_q[0] && slot_skip_err[0]) ^ (drop_q[1] && slot_skip_err[1]) ^
        (cut_q && slot_skip_err[cut_slot_q]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      adds_q       <= '0;
      adds_valid_q <= 1'b0;
      adds_err_q   <= 1'b0;
    end else begin
      adds_q       <= adds;
      adds_valid_q <= claim_fail_q || (drop_q != '0) || cut_q;
      adds_err_q   <= operand_err;
    end
  end

  // COUNT
  // The parity bit of a new count is formed in the cycle after the change, from the count itself and
  // the errors of the operands, so no parity tree follows the adder. An error survives every update.
  logic [ SUM_W-1:0] sum;
  logic [SKIP_W-1:0] count_next;
  logic              par_q;
  logic              changed_q;
  logic              err_q;
  logic              err_now;
  logic [ SUM_W-1:0] adds_used;

  assign parity = changed_q ? ((^count) ^ err_q) : par_q;
  assign err_now = changed_q ? err_q : (par_q ^ (^count));
  assign adds_used = adds_valid_q ? adds_q : '0;

  always_comb begin
    sum        = (claim ? SUM_W'(0) : SUM_W'(count)) + adds_used;
    count_next = (sum[SUM_W-1:SKIP_W] != '0) ? '1 : sum[SKIP_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count     <= '0;
      par_q     <= 1'b0;
      changed_q <= 1'b0;
      err_q     <= 1'b0;
    end else begin
      count     <= count_next;
      par_q     <= parity;
      changed_q <= claim || adds_valid_q;
      err_q     <= (claim ? 1'b0 : err_now) ^ (adds_valid_q && adds_err_q);
    end
  end

endmodule
