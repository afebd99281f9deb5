// Bound assertions on the mu unit's input buffer and its slot hand-over.
module ulm_mu_checker #(
    parameter int INPUT_DEPTH  = 16,
    parameter int DONE_TIMEOUT = 4096  // cycles from readout end to fill done
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic                             fault,
    input logic                             reinit,
    input logic                             rdo_start,
    input logic [     ulm_pkg::BUNCH_W-1:0] rdo_bunch,
    input logic                             rdo_valid,
    input logic                             rdo_done,
    input logic                             fill_claim,
    input logic                             fill_avail,
    input logic                             fill_int_wr,
    input logic                             fill_done,
    input logic                             slot_req,
    input logic                             input_push,
    input logic                             input_pop,
    input logic                             input_full,
    input logic [$clog2(INPUT_DEPTH+1)-1:0] input_level
);

  // CYCLES SINCE RESET
  logic [1:0] since_reset;

  ulm_reset_age #(.LIMIT(3)) u_since_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .count(since_reset)
  );

  // Disable conditions are read with current values, so an attempt that starts at the edge ending a
  // reset is not disabled. Checks that look forward take the sampled rst_n into their antecedent.

  // READOUT ORDER
  // The unit closes a bunch after its eighth word, so the words of one bunch must be contiguous.
  logic [$clog2(ulm_pkg::NUM_PORTS)-1:0] word_count;
  logic [ulm_pkg::BUNCH_W-1:0] open_bunch;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || reinit || rdo_start) word_count <= '0;
    else if (rdo_valid) word_count <= word_count + 1'b1;
    if (rdo_valid) open_bunch <= rdo_bunch;
  end

  a_bunch_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      rdo_valid && word_count != '0 |-> rdo_bunch == open_bunch)
  else $error("readout word of bunch %0d inside bunch %0d", rdo_bunch, open_bunch);

  // CLAIM TRACKING
  logic claim_held;
  logic done_due;
  int   done_wait;
  int   worst_level;

  // A faulted nibble is never handed over, and the reinit drops it.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || fault || reinit) begin
      claim_held <= 1'b0;
      done_due   <= 1'b0;
      done_wait  <= 0;
    end else begin
      if (fill_claim && fill_avail) claim_held <= 1'b1;
      else if (fill_done) claim_held <= 1'b0;
      if (rdo_done && claim_held) done_due <= 1'b1;
      else if (fill_done) done_due <= 1'b0;
      done_wait <= done_due ? done_wait + 1 : 0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) worst_level <= 0;
    else if (int'(input_level) > worst_level) worst_level <= int'(input_level);
  end

  // INPUT BUFFER
  a_input_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) input_push |-> !input_full || input_pop)
  else $error("mu input buffer overflow");

  a_input_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(input_level) <= INPUT_DEPTH)
  else $error("mu input level %0d above depth", input_level);

  // SLOT HAND-OVER
  a_slot_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) slot_req |-> claim_held)
  else $error("slot write without a claimed slot");

  a_int_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fill_int_wr |-> claim_held)
  else $error("integral write without a claimed slot");

  a_done_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fill_done |-> claim_held)
  else $error("fill done without a claimed slot");

  a_claim_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fill_claim |-> !claim_held)
  else $error("new claim before the previous nibble's fill done");

  a_start_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rdo_start |-> !done_due)
  else $error("readout start before the previous nibble's fill done");

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || flush) done_wait < DONE_TIMEOUT)
  else $error("no fill done %0d cycles after readout end", done_wait);

  // FAULT
  a_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fault && !reinit |=> fault)
  else $error("fault dropped without a reinit");

  a_reinit_clears :
  assert property (@(posedge clk) disable iff (!rst_n) reinit |=> !fault)
  else $error("fault still raised after the reinit");

  a_quiet_when_faulted :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault |-> !slot_req && !fill_int_wr && !fill_done)
  else $error("slot or fill write from a faulted unit");

  // Only the claim of a readout that started just before the fault may still go out.
  a_claim_when_faulted :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault && fill_claim |-> since_reset >= 1 && $past(rdo_start))
  else $error("claim from a faulted unit without a readout start");

endmodule

// Class values of the mu unit, from the slot claim to the last slot write of a readout.
module ulm_mu_cls_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic fault,
    input logic reinit,
    input logic rdo_start,
    input logic fill_claim,
    input logic fill_avail,
    input logic slot_req,
    input logic cls_start,
    input logic cls_we
);

  logic started;  // the class values of this readout have started

  always_ff @(posedge clk) begin
    if (!rst_n || flush || reinit || rdo_start) started <= 1'b0;
    else if (cls_start) started <= 1'b1;
  end

  a_class_start_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_start |-> fill_claim && fill_avail && !flush)
  else $error("class start without a successful slot claim");

  a_one_class_start :
  assert property (@(posedge clk) disable iff (!rst_n) cls_start |-> !started)
  else $error("second class start in one readout");

  a_class_write_started :
  assert property (@(posedge clk) disable iff (!rst_n || flush) cls_we |-> started)
  else $error("class write before the class start of its readout");

  a_class_write_beside_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cls_we |-> slot_req)
  else $error("class write without a slot write");

  a_class_quiet_when_faulted :
  assert property (@(posedge clk) disable iff (!rst_n) fault |-> !cls_start && !cls_we)
  else $error("class start or write from a faulted unit");

endmodule
