// Record slots, record assembly, CRC-32 and the AXI4-Stream master.
module ulm_formatter (
    input  logic clk,
    input  logic rst_n,
    input  logic [ulm_pkg::CHIP_ID_W-1:0] chip_id,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_fill_if.fmt fill,
    ulm_slot_if.server slot_mu,
    ulm_slot_if.server slot_ag,
    ulm_job_if.fmt job,
    ulm_map_if.fmt map,
    ulm_err_if.src err,
    ulm_stat_if.fmt stat,
    ulm_bist_if.ram bist,
    output logic [31:0] m_axis_tdata,
    output logic m_axis_tvalid,
    input  logic m_axis_tready,
    output logic m_axis_tlast
);

  assign fill.avail = 1'b0;
  assign fill.free_slot = '0;
  assign slot_mu.rvalid = 1'b0;
  assign slot_mu.rdata = '0;
  assign slot_mu.rsbe = 1'b0;
  assign slot_mu.rdbe = 1'b0;
  assign slot_ag.rvalid = 1'b0;
  assign slot_ag.rdata = '0;
  assign slot_ag.rsbe = 1'b0;
  assign slot_ag.rdbe = 1'b0;
  assign job.start = 1'b0;
  assign job.slot = '0;
  assign job.tag = '0;
  assign map.req = 1'b0;
  assign map.tag = '0;
  assign err.valid = 1'b0;
  assign err.ev = '0;
  assign stat.fmt_idle = 1'b1;
  assign stat.fmt_slot_state = '0;
  assign bist.fail = '0;
  assign m_axis_tdata = '0;
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tlast = 1'b0;

endmodule
