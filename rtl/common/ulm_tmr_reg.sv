// Triplicated register whose voted value is written back to all copies every cycle.
module ulm_tmr_reg #(
    parameter int                WIDTH = 1,
    parameter logic [WIDTH-1:0]  RESET = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             we,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] q,
    output logic             mismatch
);

  logic [WIDTH-1:0] copy_q[3];
  logic [WIDTH-1:0] next;

  assign next = we ? wdata : q;

  for (genvar i = 0; i < 3; i++) begin : g_copy
    ulm_tmr_copy #(
        .WIDTH(WIDTH),
        .RESET(RESET)
    ) u_copy (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (next),
        .q    (copy_q[i])
    );
  end

  ulm_vote3 #(
      .WIDTH(WIDTH)
  ) u_vote (
      .a       (copy_q[0]),
      .b       (copy_q[1]),
      .c       (copy_q[2]),
      .y       (q),
      .mismatch(mismatch)
  );

endmodule
