// Bound assertions on the group reducer's input rate, counts, auxiliary values and out-of-time counts.
module ulm_group_reduce_checker
  import ulm_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   in_valid,
    input logic                                   out_valid,
    input logic [   NUM_GROUPS-1:0][HITCNT_W-1:0] out_hits,
    input logic [   NUM_GROUPS-1:0]               out_zero,
    input logic                                   aux_valid,
    input logic [     NUM_BINS-1:0][ LECNT_W-1:0] aux_le_count,
    input logic [    NUM_COINC-1:0]               aux_coinc,
    input logic [      LECNT_W-1:0]               aux_oot_count,
    input logic [AUX_CHECK_NUM-1:0]               aux_check,
    input logic                                   bkg_valid,
    input logic [   NUM_GROUPS-1:0][HITCNT_W-1:0] bkg_oot,
    input logic [   NUM_GROUPS-1:0]               bkg_check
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

  // INPUT RATE
  a_one_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("port data valid on consecutive cycles");

  // GROUP COUNTS
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
        ((out_hits[g] <= HITCNT_W'(PORT_CHANNELS)) && (out_zero[g] == (out_hits[g] == '0))))
    else $error("group %0d count out of range", g);
  end

  // AUXILIARY VALUES
  localparam int ALL_CHANNELS = NUM_PORTS * PORT_CHANNELS;
  localparam int TOTAL_W = LECNT_W + $clog2(NUM_BINS);

  logic [AUX_CHECK_NUM-1:0] aux_parity;
  logic [TOTAL_W-1:0] le_total;

  always_comb begin
    le_total = '0;
    for (int k = 0; k < NUM_BINS; k++) begin
      aux_parity[k] = ^aux_le_count[k];
      le_total += TOTAL_W'(aux_le_count[k]);
    end
    aux_parity[NUM_BINS]   = ^aux_coinc;
    aux_parity[NUM_BINS+1] = ^aux_oot_count;
  end

  a_aux_follows_out :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_valid |=> aux_valid)
  else $error("no auxiliary values one cycle after the group counts");

  a_aux_after_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_valid |-> since_reset >= 1 && $past(out_valid))
  else $error("auxiliary values without group counts one cycle before");

  a_aux_one_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) aux_valid |=> !aux_valid)
  else $error("auxiliary values valid on consecutive cycles");

  a_aux_parity :
  assert property (@(posedge clk) disable iff (!rst_n) aux_valid |-> (aux_check == aux_parity))
  else $error("auxiliary check bits %b, values give %b", aux_check, aux_parity);

  a_aux_range :
  assert property (@(posedge clk) disable iff (!rst_n) aux_valid |->
      ((le_total <= TOTAL_W'(ALL_CHANNELS)) && (aux_oot_count <= LECNT_W'(ALL_CHANNELS))))
  else
    $error(
        "auxiliary counts out of range: bins add up to %0d, out of time %0d",
        le_total,
        aux_oot_count
    );

  // OUT-OF-TIME COUNTS
  logic [NUM_GROUPS-1:0] bkg_parity;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) bkg_parity[g] = ^bkg_oot[g];
  end

  a_bkg_with_out :
  assert property (@(posedge clk) disable iff (!rst_n) bkg_valid == out_valid)
  else $error("out-of-time counts not valid with the group counts");

  a_bkg_parity :
  assert property (@(posedge clk) disable iff (!rst_n) bkg_valid |-> (bkg_check == bkg_parity))
  else $error("out-of-time check bits %b, counts give %b", bkg_check, bkg_parity);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_bkg
    a_bkg_range :
    assert property (@(posedge clk) disable iff (!rst_n) bkg_valid |->
        (bkg_oot[g] <= HITCNT_W'(PORT_CHANNELS)))
    else $error("group %0d out-of-time count %0d out of range", g, bkg_oot[g]);
  end

endmodule
