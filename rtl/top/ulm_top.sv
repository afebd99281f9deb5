// Luminosity and pile-up processor, top level with flat ports.
module ulm_top
  import ulm_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 bx_strobe,
    input  logic [CHIP_ID_W-1:0]                 chip_id,
    input  logic                                 cmd_in,
    output logic                                 rdbk_out,
    output logic                                 rdbk_oe,
    input  logic [NUM_PORTS-1:0][PORT_HIT_W-1:0] port_hits,
    input  logic [NUM_PORTS-1:0][PORT_TAG_W-1:0] port_tag,
    input  logic [NUM_PORTS-1:0]                 port_parity,
    output logic [         31:0]                 m_axis_tdata,
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    output logic                                 m_axis_tlast
);

  // UNIT BOUNDARIES
  ulm_fast_if fast ();
  ulm_reg_if reg_bus ();
  ulm_cfg_if cfg_bus ();
  ulm_ctx_if ctx_bus ();
  ulm_pdat_if pdat ();
  ulm_grp_if grp ();
  ulm_aux_if aux ();
  ulm_rdo_if rdo ();
  ulm_ardo_if ardo ();
  ulm_bkg_if bkg ();
  ulm_brdo_if brdo ();
  ulm_coef_if coef_mu ();
  ulm_coef_if coef_ag ();
  ulm_fill_if fill ();
  ulm_slot_if slot_mu ();
  ulm_slot_if slot_ag ();
  ulm_job_if job ();
  ulm_cls_if cls ();
  ulm_map_if map_bus ();
  ulm_stat_if stat ();
  ulm_err_if err_seq ();
  ulm_err_if err_prx ();
  ulm_err_if err_acc ();
  ulm_err_if err_aux ();
  ulm_err_if err_bkg ();
  ulm_err_if err_mu ();
  ulm_err_if err_ag ();
  ulm_err_if err_fmt ();
  ulm_rcv_if rcv_mu ();
  ulm_rcv_if rcv_ag ();
  ulm_rcv_if rcv_fmt ();
  logic recovery_pending;
  logic [NUM_MAPS-1:0] tag_held;
  ulm_bist_if #(.NUM_RAMS(NUM_PORTS)) bist_prx ();
  ulm_bist_if #(.NUM_RAMS(NUM_BANKS)) bist_acc ();
  ulm_bist_if #(.NUM_RAMS(1)) bist_aux ();
  ulm_bist_if #(.NUM_RAMS(2 * NUM_REC_SLOTS)) bist_fmt ();  // slot RAMs, then their auxiliary RAMs
  ulm_bist_if #(.NUM_RAMS(3)) bist_rf ();
  ulm_bist_if #(.NUM_RAMS(1)) bist_ag ();  // afterglow class RAM

  // CONTROL PATH
  ulm_cmd_rx u_cmd_rx (
      .clk     (clk),
      .rst_n   (rst_n),
      .chip_id (chip_id),
      .cmd_in  (cmd_in),
      .ctx     (ctx_bus),
      .rdbk_out(rdbk_out),
      .rdbk_oe (rdbk_oe),
      .fast    (fast),
      .reg_bus (reg_bus)
  );

  ulm_regfile u_regfile (
      .clk    (clk),
      .rst_n  (rst_n),
      .reg_bus(reg_bus),
      .cfg    (cfg_bus),
      .coef_mu(coef_mu),
      .coef_ag(coef_ag),
      .stat   (stat),
      .bist   (bist_rf)
  );

  ulm_orbit_seq u_orbit_seq (
      .clk      (clk),
      .rst_n    (rst_n),
      .bx_strobe(bx_strobe),
      .tag_held (tag_held),
      .fast     (fast),
      .cfg      (cfg_bus),
      .ctx      (ctx_bus),
      .err      (err_seq),
      .stat     (stat)
  );

  // ACCUMULATION PATH
  ulm_port_rx u_port_rx (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_hits  (port_hits),
      .port_tag   (port_tag),
      .port_parity(port_parity),
      .ctx        (ctx_bus),
      .cfg        (cfg_bus),
      .out        (pdat),
      .err        (err_prx),
      .bist       (bist_prx)
  );

  ulm_group_reduce u_group_reduce (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .in   (pdat),
      .out  (grp),
      .aux  (aux),
      .bkg  (bkg)
  );

  ulm_hist_acc u_hist_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .in   (grp),
      .rdo  (rdo),
      .err  (err_acc),
      .stat (stat),
      .bist (bist_acc)
  );

  ulm_aux_hist u_aux_hist (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .in   (aux),
      .rdo  (ardo),
      .err  (err_aux),
      .stat (stat),
      .bist (bist_aux)
  );

  ulm_bkg_count u_bkg_count (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .in   (bkg),
      .rdo  (brdo),
      .err  (err_bkg),
      .stat (stat)
  );

  // PROCESSING PATH
  ulm_mu u_mu (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .rdo  (rdo),
      .coef (coef_mu),
      .fill (fill),
      .slot (slot_mu),
      .cls  (cls),
      .err  (err_mu),
      .stat (stat),
      .rcv  (rcv_mu)
  );

  ulm_afterglow u_afterglow (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx_bus),
      .cfg  (cfg_bus),
      .job  (job),
      .coef (coef_ag),
      .slot (slot_ag),
      .cls  (cls),
      .bist (bist_ag),
      .err  (err_ag),
      .stat (stat),
      .rcv  (rcv_ag)
  );

  ulm_formatter u_formatter (
      .clk          (clk),
      .rst_n        (rst_n),
      .chip_id      (chip_id),
      .ctx          (ctx_bus),
      .cfg          (cfg_bus),
      .fill         (fill),
      .slot_mu      (slot_mu),
      .slot_ag      (slot_ag),
      .ardo         (ardo),
      .brdo         (brdo),
      .job          (job),
      .map          (map_bus),
      .err          (err_fmt),
      .stat         (stat),
      .bist         (bist_fmt),
      .rcv          (rcv_fmt),
      .rcv_hold     (recovery_pending),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

  ulm_err_mgr u_err_mgr (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx             (ctx_bus),
      .cfg             (cfg_bus),
      .err_seq         (err_seq),
      .err_prx         (err_prx),
      .err_acc         (err_acc),
      .err_aux         (err_aux),
      .err_bkg         (err_bkg),
      .err_mu          (err_mu),
      .err_ag          (err_ag),
      .err_fmt         (err_fmt),
      .rcv_mu          (rcv_mu),
      .rcv_ag          (rcv_ag),
      .rcv_fmt         (rcv_fmt),
      .recovery_pending(recovery_pending),
      .tag_held        (tag_held),
      .map             (map_bus),
      .stat            (stat),
      .bist_prx        (bist_prx),
      .bist_acc        (bist_acc),
      .bist_aux        (bist_aux),
      .bist_fmt        (bist_fmt),
      .bist_rf         (bist_rf),
      .bist_ag         (bist_ag)
  );

endmodule
