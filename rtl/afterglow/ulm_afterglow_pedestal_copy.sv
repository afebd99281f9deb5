// Second copy of the pedestal sum and count, kept as its own module so that synthesis cannot merge it.
(* keep_hierarchy = "yes" *)
module ulm_afterglow_pedestal_copy #(
    parameter int VALUE_W = 16,
    parameter int SUM_W   = 29,
    parameter int COUNT_W = 13
) (
    input  logic                      clk,
    input  logic                      reset,       // reset or flush
    input  logic                      clear,       // unit idle
    input  logic                      load,        // result written
    input  logic                      add_next,    // result of an empty bunch
    input  logic signed [VALUE_W-1:0] value_next,
    output logic signed [  SUM_W-1:0] sum,
    output logic        [COUNT_W-1:0] count
);

  (* keep = "yes" *) logic add_q;
  (* keep = "yes" *) logic signed [VALUE_W-1:0] value_q;
  (* keep = "yes" *) logic signed [SUM_W-1:0] sum_q;
  (* keep = "yes" *) logic [COUNT_W-1:0] count_q;

  // OWN ADD FLAG AND VALUE
  always_ff @(posedge clk) begin
    if (reset) begin
      add_q <= 1'b0;
    end else begin
      add_q <= add_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      value_q <= value_next;
    end
  end

  // SUM AND COUNT
  always_ff @(posedge clk) begin
    if (clear) begin
      sum_q   <= '0;
      count_q <= '0;
    end else if (add_q) begin
      sum_q   <= sum_q + SUM_W'(value_q);
      count_q <= count_q + 1'b1;
    end
  end

  assign sum   = sum_q;
  assign count = count_q;

endmodule
