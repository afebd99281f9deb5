// Background counters over register stand-ins, with the inputs of every stand-in compared as well.
module ulm_bkg_count_core_equiv
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Widths of the unit's own register types
  localparam int GROUP_W = $clog2(NUM_GROUPS);
  localparam int TRACK_W = 1 + NTAG_W;
  localparam int CONTROL_W = 1 + 2 * NTAG_W + 2;
  localparam int HANDOVER_W = 3 + NTAG_W + GROUP_W;
  localparam int SENT_W = 1 + NTAG_W + GROUP_W;
  localparam int EVENT_W = 2 + NTAG_W + GROUP_W;

  ulm_ctx_if ctx ();
  ulm_cfg_if cfg ();
  ulm_bkg_if in ();
  ulm_brdo_if rdo ();
  ulm_err_if err ();
  ulm_stat_if stat ();

  ulm_bkg_count dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx),
      .cfg  (cfg),
      .in   (in),
      .rdo  (rdo),
      .err  (err),
      .stat (stat)
  );

  // REGISTER INPUTS
  logic drop_we;
  logic drop_wdata;
  logic track_we;
  logic [TRACK_W-1:0] track_wdata;
  logic pend_we;
  logic [CONTROL_W-1:0] pend_wdata;
  logic act_we;
  logic [CONTROL_W-1:0] act_wdata;
  logic handover_we;
  logic [HANDOVER_W-1:0] handover_wdata;
  logic sent_we;
  logic [SENT_W-1:0] sent_wdata;
  logic event_we;
  logic [EVENT_W-1:0] event_wdata;

  assign drop_we = dut.u_drop.we;
  assign drop_wdata = dut.u_drop.wdata;
  assign track_we = dut.u_track.we;
  assign track_wdata = dut.u_track.wdata;
  assign pend_we = dut.u_pend.we;
  assign pend_wdata = dut.u_pend.wdata;
  assign act_we = dut.u_act.we;
  assign act_wdata = dut.u_act.wdata;
  assign handover_we = dut.u_handover.we;
  assign handover_wdata = dut.u_handover.wdata;
  assign sent_we = dut.u_sent.we;
  assign sent_wdata = dut.u_sent.wdata;
  assign event_we = dut.u_event.we;
  assign event_wdata = dut.u_event.wdata;

endmodule
