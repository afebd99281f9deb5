// Second copy of the pedestal sum and count, kept as its own module so that synthesis cannot merge it.
(* keep_hierarchy = "yes" *)
module ulm_afterglow_pedestal_copy #(
    parameter int VALUE_W = 16,
    parameter int SUM_W   = 29,
    parameter int COUNT_W = 13
) (
    input  logic                      clk,
    input  logic                      clear,  // unit idle
    input  logic                      add,
    input  logic signed [VALUE_W-1:0] value,
    output logic signed [  SUM_W-1:0] sum,
    output logic        [COUNT_W-1:0] count
);

  (* keep = "yes" *) logic signed [SUM_W-1:0] sum_q;
  (* keep = "yes" *) logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk) begin
    if (clear) begin
      sum_q   <= '0;
      count_q <= '0;
    end else if (add) begin
      sum_q   <= sum_q + SUM_W'(value);
      count_q <= count_q + 1'b1;
    end
  end

  assign sum   = sum_q;
  assign count = count_q;

endmodule
