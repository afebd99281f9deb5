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
  // a new claim can overwrite the freed slot's header. A claim in that cycle leaves them to the
  // following record.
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

  logic [SUM_W-1:0] adds;
  logic             operand_err;

  always_comb begin
    adds        = SUM_W'(claim_fail_q);
    operand_err = 1'b0;
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (drop_q[s]) begin
        adds        = adds + SUM_W'(slot_skip[s]) + 1'b1;
        operand_err = operand_err ^ slot_skip_err[s];
      end
    end
    if (cut_q) begin
      adds        = adds + SUM_W'(slot_skip[cut_slot_q]) + 1'b1;
      operand_err = operand_err ^ slot_skip_err[cut_slot_q];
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

  assign parity  = changed_q ? ((^count) ^ err_q) : par_q;
  assign err_now = changed_q ? err_q : (par_q ^ (^count));

  always_comb begin
    sum        = (claim ? SUM_W'(0) : SUM_W'(count)) + adds;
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
      changed_q <= claim || (adds != '0);
      err_q     <= (claim ? 1'b0 : err_now) ^ operand_err;
    end
  end

endmodule
