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
    input  logic [ulm_pkg::NUM_REC_SLOTS-1:0]       slot_skip_par,
    output logic [                      31:0]       count,
    output logic                                    parity
);
  import ulm_pkg::*;

  localparam int SKIP_W = 32;
  localparam int ADD_W = SKIP_W + 1;
  localparam int SUM_W = SKIP_W + 2;
  localparam int NUM_LOSSES = NUM_REC_SLOTS + 2;  // failed claim, drops, cut

  // LOST NIBBLES
  // Each loss is held with the header count it gives back and its own lost nibble already added,
  // copied when the loss happens, before a new claim can overwrite the freed slot's header. The
  // losses are added one per cycle, so one adder serves them all. A claim before a loss is added
  // leaves it to the following record.
  logic [NUM_LOSSES-1:0]            pending;
  logic [NUM_LOSSES-1:0][ADD_W-1:0] value;
  logic [NUM_LOSSES-1:0]            value_par;
  logic [NUM_LOSSES-1:0]            event_now;
  logic [NUM_LOSSES-1:0]            serve;

  assign event_now = {cut, drop, claim_fail};

  always_comb begin
    serve = '0;
    for (int i = NUM_LOSSES - 1; i >= 0; i--) begin
      if (pending[i]) serve = NUM_LOSSES'(1) << i;
    end
  end

  // The pending flags are triplicated, because a flag set by an upset would add a stale count.
  logic [NUM_LOSSES-1:0] pending_next;
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  pending_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pending_next = clear ? '0 : ((pending & ~serve) | event_now);

  ulm_tmr_reg #(
      .WIDTH(NUM_LOSSES)
  ) u_pending (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (pending_next),
      .q       (pending),
      .mismatch(pending_mismatch)
  );

  // The increment and its parity bit are formed when a loss is stored, so the vote and the select of
  // the chosen loss drive no carry chain. The parity bit is predicted from the header's parity bit and
  // the run of trailing ones that the increment flips, so an upset in a stored loss or in the addend
  // fails the addend check.
  function automatic logic increment_flips_odd(input logic [SKIP_W-1:0] loss);
    logic run;  // every bit below k is 1
    logic odd;
    run = 1'b1;
    odd = 1'b0;
    for (int k = 0; k < SKIP_W; k++) begin
      if ((k % 2) == 0) odd = odd | (run & !loss[k]);
      run = run & loss[k];
    end
    return odd | run;  // all ones flips 33 bits
  endfunction

  always_ff @(posedge clk) begin
    if (claim_fail) begin
      value[0]     <= ADD_W'(1);
      value_par[0] <= 1'b1;
    end
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (drop[s]) begin
        value[1+s]     <= ADD_W'(slot_skip[s]) + ADD_W'(1);
        value_par[1+s] <= slot_skip_par[s] ^ increment_flips_odd(slot_skip[s]);
      end
    end
    if (cut) begin
      value[NUM_LOSSES-1] <= ADD_W'(slot_skip[cut_slot]) + ADD_W'(1);
      value_par[NUM_LOSSES-1] <= slot_skip_par[cut_slot] ^ increment_flips_odd(slot_skip[cut_slot]);
    end
  end

  logic             serving;
  logic [ADD_W-1:0] operand;
  logic             operand_par;
  logic             serving_q;
  logic [ADD_W-1:0] addend_q;
  logic             addend_par_q;
  logic             addend_bad;

  always_comb begin
    serving     = serve != '0;
    operand     = '0;
    operand_par = 1'b0;
    for (int i = 0; i < NUM_LOSSES; i++) begin
      if (serve[i]) begin
        operand     = value[i];
        operand_par = value_par[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      serving_q    <= 1'b0;
      addend_q     <= '0;
      addend_par_q <= 1'b0;
    end else begin
      serving_q    <= serving;
      addend_q     <= serving ? operand : '0;
      addend_par_q <= serving && operand_par;
    end
  end

  assign addend_bad = ^{addend_q, addend_par_q};

  // COUNT
  // The parity bit of a new count is formed in the cycle after the change, from the count itself and
  // the error of the addend, so no parity tree follows the adder. A second count register covers that
  // cycle. An error survives every update.
  logic [ SUM_W-1:0] sum;
  logic [SKIP_W-1:0] count_next;
  logic [SKIP_W-1:0] claim_next;
  logic [SKIP_W-1:0] count_copy;
  logic              count_differs;
  logic              par_q;
  logic              changed_q;
  logic              err_q;
  logic              err_now;

  assign count_differs = count != count_copy;
  assign parity = changed_q ? ((^count) ^ err_q ^ count_differs) : par_q;
  assign err_now = changed_q ? (err_q ^ count_differs) : (par_q ^ (^count));

  // A claim starts the count again from the loss alone, so it only selects between two results.
  always_comb begin
    sum        = SUM_W'(count) + SUM_W'(addend_q);
    claim_next = addend_q[SKIP_W] ? '1 : addend_q[SKIP_W-1:0];
    count_next = claim ? claim_next : ((sum[SUM_W-1:SKIP_W] != '0) ? '1 : sum[SKIP_W-1:0]);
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
      changed_q <= claim || serving_q || addend_bad;
      err_q     <= (claim ? 1'b0 : err_now) ^ addend_bad;
    end
  end

  ulm_fmt_copy_reg #(
      .WIDTH(SKIP_W)
  ) u_count_copy (
      .clk  (clk),
      .clear(!rst_n || clear),
      .load (1'b1),
      .d    (count_next),
      .q    (count_copy)
  );

endmodule
