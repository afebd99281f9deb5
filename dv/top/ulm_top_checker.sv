module ulm_top_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        bx_strobe,
    input logic        rdbk_out,
    input logic        rdbk_oe,
    input logic [31:0] m_axis_tdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast
);

  timeunit 1ns; timeprecision 1ps;

  localparam int RDBK_CROSSINGS = 35;

  // RESET TRACKING
  logic reset_done;
  logic [1:0] settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_done <= 1'b1;
      settle <= '0;
    end else if (settle != 2'd3) begin
      settle <= settle + 2'd1;
    end
  end

  wire checking = reset_done === 1'b1 && settle == 2'd3 && rst_n;

  // READ-BACK WINDOW LENGTH
  int unsigned oe_strobes;

  always_ff @(posedge clk) begin
    if (!rst_n || !rdbk_oe) oe_strobes <= 0;
    else if (bx_strobe) oe_strobes <= oe_strobes + 1;
  end

  // The window opens after one sampling edge, so it spans 35 strobes and ends on the 36th
  a_rdbk_window_length :
  assert property (@(posedge clk) disable iff (!checking) $fell(rdbk_oe) |-> oe_strobes == RDBK_CROSSINGS)
  else $error("rdbk_oe was high for %0d crossings", oe_strobes);

  a_rdbk_window_bound :
  assert property (@(posedge clk) disable iff (!checking) rdbk_oe |-> oe_strobes <= RDBK_CROSSINGS)
  else $error("rdbk_oe high past %0d crossings", RDBK_CROSSINGS);

  a_rdbk_quiet :
  assert property (@(posedge clk) disable iff (!checking) !rdbk_oe |-> !rdbk_out)
  else $error("rdbk_out high without rdbk_oe");

  // AXI4-STREAM STABILITY
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!checking)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) && $stable(m_axis_tlast))
  else $error("AXI4-Stream word changed before TREADY");

  // OUTPUTS KNOWN AFTER RESET
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!checking)
                   !$isunknown({rdbk_out, rdbk_oe, m_axis_tvalid, m_axis_tlast}))
  else $error("control output unknown after reset");

  a_tdata_known :
  assert property (@(posedge clk) disable iff (!checking) m_axis_tvalid |-> !$isunknown(m_axis_tdata))
  else $error("TDATA unknown while TVALID");

  a_outputs_low_in_reset :
  assert property (@(posedge clk) disable iff (reset_done !== 1'b1) !rst_n |=> !m_axis_tvalid && !rdbk_oe)
  else $error("output high in the cycle after a reset cycle");

endmodule

bind ulm_top ulm_top_checker u_top_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .bx_strobe    (bx_strobe),
    .rdbk_out     (rdbk_out),
    .rdbk_oe      (rdbk_oe),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);
