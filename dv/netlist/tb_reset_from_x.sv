// Reset from an unknown state: every output low in reset and every control output known after it.
module tb_reset_from_x;
  timeunit 1ns; timeprecision 1ps;

  localparam int PORTS = 8;
  localparam int HIT_W = 128;
  localparam int TAG_W = 12;
  localparam int RESET_CYCLES = 24;
  localparam int CHECK_CYCLES = 2000;

  logic                   clk;
  logic                   rst_n;
  logic                   bx_strobe;
  logic [4:0]             chip_id;
  logic                   cmd_in;
  logic                   rdbk_out;
  logic                   rdbk_oe;
  logic [PORTS*HIT_W-1:0] port_hits;
  logic [PORTS*TAG_W-1:0] port_tag;
  logic [PORTS-1:0]       port_parity;
  logic [31:0]            m_axis_tdata;
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic                   m_axis_tlast;

  ulm_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bx_strobe    (bx_strobe),
      .chip_id      (chip_id),
      .cmd_in       (cmd_in),
      .rdbk_out     (rdbk_out),
      .rdbk_oe      (rdbk_oe),
      .port_hits    (port_hits),
      .port_tag     (port_tag),
      .port_parity  (port_parity),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #1.0415 clk = ~clk;
  end

  // STIMULUS
  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle     <= cycle + 1;
    bx_strobe <= (cycle % 12) == 11;
  end

  task automatic check_low(string when);
    if (rdbk_out !== 1'b0 || rdbk_oe !== 1'b0 || m_axis_tvalid !== 1'b0 || m_axis_tlast !== 1'b0) begin
      errors++;
      $display("ERROR %s: outputs rdbk_out %b rdbk_oe %b tvalid %b tlast %b, expected low", when, rdbk_out,
               rdbk_oe, m_axis_tvalid, m_axis_tlast);
    end
  endtask

  task automatic check_known(string when);
    if ($isunknown({rdbk_out, rdbk_oe, m_axis_tvalid, m_axis_tlast})) begin
      errors++;
      $display("ERROR %s: control outputs rdbk_out %b rdbk_oe %b tvalid %b tlast %b", when, rdbk_out, rdbk_oe,
               m_axis_tvalid, m_axis_tlast);
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    bx_strobe = 1'b0;
    chip_id = 5'd3;
    cmd_in = 1'b0;
    port_hits = '0;
    port_tag = '0;
    port_parity = '0;
    m_axis_tready = 1'b1;

    // reset from an unknown state
    #0.5 $display("control outputs before the first edge: rdbk_out %b rdbk_oe %b tvalid %b tlast %b", rdbk_out,
                  rdbk_oe, m_axis_tvalid, m_axis_tlast);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.1 check_low("in reset");
    rst_n = 1'b1;
    @(posedge clk);
    #0.1 check_low("first cycle after reset");

    // every control output known
    for (int i = 0; i < CHECK_CYCLES && errors < 10; i++) begin
      @(posedge clk);
      #0.1 check_known($sformatf("cycle %0d after reset", i + 1));
    end

    if (errors == 0) $display("RESULT: PASS tb_reset_from_x");
    else begin
      $display("RESULT: FAIL tb_reset_from_x (%0d errors)", errors);
      $error("outputs not known after reset");
    end
    $finish;
  end

endmodule
