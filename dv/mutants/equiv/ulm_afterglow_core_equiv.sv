// Afterglow unit over submodule stand-ins, with the inputs of every stand-in compared as well.
module ulm_afterglow_core_equiv
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int RING_W = $clog2(K_MAX / 4);
  localparam int H_COUNT_W = $clog2(H_WORDS + 1);
  localparam int FILL_W = $clog2(FILL_WORDS + 1);
  localparam int SUM_W = MUC_W + BUNCH_W + 1;
  localparam int COUNT_W = BUNCH_W + 1;

  ulm_ctx_if ctx ();
  ulm_cfg_if cfg ();
  ulm_job_if job ();
  ulm_coef_if coef ();
  ulm_slot_if slot ();
  ulm_err_if err ();
  ulm_stat_if stat ();
  ulm_rcv_if rcv ();
  ulm_cls_if cls ();
  ulm_bist_if #(.NUM_RAMS(1)) bist ();

  ulm_afterglow dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx),
      .cfg  (cfg),
      .job  (job),
      .coef (coef),
      .slot (slot),
      .cls  (cls),
      .bist (bist),
      .err  (err),
      .stat (stat),
      .rcv  (rcv)
  );

  // DATAPATH INPUTS
  logic [NUM_TEMPLATES-1:0] datapath_flush;
  logic [NUM_TEMPLATES-1:0] datapath_clear;
  logic [NUM_TEMPLATES-1:0] datapath_load;
  logic [NUM_TEMPLATES-1:0] datapath_load_odd;
  logic [NUM_TEMPLATES-1:0][RING_W-1:0] datapath_load_pos;
  logic [NUM_TEMPLATES-1:0][H_W-1:0] datapath_load_low;
  logic [NUM_TEMPLATES-1:0][H_W-1:0] datapath_load_high;
  logic [NUM_TEMPLATES-1:0][RING_W-1:0] datapath_ring_last;
  logic [NUM_TEMPLATES-1:0] datapath_issue;
  logic [NUM_TEMPLATES-1:0] datapath_issue_first;
  logic [NUM_TEMPLATES-1:0] datapath_issue_last;
  logic [NUM_TEMPLATES-1:0][RING_W-1:0] datapath_group;
  logic [NUM_TEMPLATES-1:0][MU_W-1:0] datapath_x;

  for (genvar t = 0; t < NUM_TEMPLATES; t++) begin : g_series
    assign datapath_flush[t] = dut.g_series[t].u_datapath.flush;
    assign datapath_clear[t] = dut.g_series[t].u_datapath.clear;
    assign datapath_load[t] = dut.g_series[t].u_datapath.load;
    assign datapath_load_odd[t] = dut.g_series[t].u_datapath.load_odd;
    assign datapath_load_pos[t] = dut.g_series[t].u_datapath.load_pos;
    assign datapath_load_low[t] = dut.g_series[t].u_datapath.load_low;
    assign datapath_load_high[t] = dut.g_series[t].u_datapath.load_high;
    assign datapath_ring_last[t] = dut.g_series[t].u_datapath.ring_last;
    assign datapath_issue[t] = dut.g_series[t].u_datapath.issue;
    assign datapath_issue_first[t] = dut.g_series[t].u_datapath.issue_first;
    assign datapath_issue_last[t] = dut.g_series[t].u_datapath.issue_last;
    assign datapath_group[t] = dut.g_series[t].u_datapath.group;
    assign datapath_x[t] = dut.g_series[t].u_datapath.x;
  end

  // FETCH INPUTS
  logic fetch_flush;
  logic fetch_idle;
  logic fetch_loading;
  logic fetch_fetching;
  logic [K_W-1:0] fetch_k;
  logic [RING_W-1:0] fetch_ring_last;
  logic [LEN_W-1:0] fetch_len;
  logic [H_COUNT_W-1:0] fetch_h_words;
  logic [FILL_W-1:0] fetch_fill_words;
  logic fetch_result_write;
  logic [BUNCH_W-1:0] fetch_result_bunch;

  assign fetch_flush = dut.u_fetch.flush;
  assign fetch_idle = dut.u_fetch.idle;
  assign fetch_loading = dut.u_fetch.loading;
  assign fetch_fetching = dut.u_fetch.fetching;
  assign fetch_k = dut.u_fetch.k;
  assign fetch_ring_last = dut.u_fetch.ring_last;
  assign fetch_len = dut.u_fetch.len;
  assign fetch_h_words = dut.u_fetch.h_words;
  assign fetch_fill_words = dut.u_fetch.fill_words;
  assign fetch_result_write = dut.u_fetch.result_write;
  assign fetch_result_bunch = dut.u_fetch.result_bunch;

  // CLASS RAM INPUTS
  logic class_flush;
  logic class_read;
  logic [BUNCH_W-1:0] class_read_bunch;

  assign class_flush = dut.u_class.flush;
  assign class_read = dut.u_class.read;
  assign class_read_bunch = dut.u_class.read_bunch;

  // COMBINATION INPUTS
  logic combine_reset;
  logic combine_in_valid;
  logic [NUM_TEMPLATES-1:0][Y_W-1:0] combine_y;
  logic [NUM_TEMPLATES-1:0][CLS_N_W-1:0] combine_n;
  logic combine_dbe;
  logic combine_n_parity;
  logic combine_check_reset;
  logic combine_check_in_valid;
  logic [NUM_TEMPLATES-1:0][Y_W-1:0] combine_check_y;
  logic [NUM_TEMPLATES-1:0][CLS_N_W-1:0] combine_check_n;
  logic combine_check_dbe;
  logic combine_check_n_parity;

  assign combine_reset = dut.u_combine.reset;
  assign combine_in_valid = dut.u_combine.in_valid;
  assign combine_n = dut.u_combine.n;
  assign combine_dbe = dut.u_combine.dbe;
  assign combine_n_parity = dut.u_combine.n_parity;
  assign combine_check_reset = dut.u_combine_check.reset;
  assign combine_check_in_valid = dut.u_combine_check.in_valid;
  assign combine_check_n = dut.u_combine_check.n;
  assign combine_check_dbe = dut.u_combine_check.dbe;
  assign combine_check_n_parity = dut.u_combine_check.n_parity;

  for (genvar t = 0; t < NUM_TEMPLATES; t++) begin : g_combine_y
    assign combine_y[t] = dut.u_combine.y[t];
    assign combine_check_y[t] = dut.u_combine_check.y[t];
  end

  // PEDESTAL COPY INPUTS
  logic copy_reset;
  logic copy_clear;
  logic copy_load;
  logic copy_add_next;
  logic signed [MUC_W-1:0] copy_value_next;

  assign copy_reset = dut.u_pedestal_copy.reset;
  assign copy_clear = dut.u_pedestal_copy.clear;
  assign copy_load = dut.u_pedestal_copy.load;
  assign copy_add_next = dut.u_pedestal_copy.add_next;
  assign copy_value_next = dut.u_pedestal_copy.value_next;

  // DIVIDER INPUTS
  // Both dividers are wired to the same signals.
  logic divider_flush;
  logic divider_start;
  logic signed [SUM_W-1:0] divider_sum;
  logic [COUNT_W-1:0] divider_count;
  logic check_flush;
  logic check_start;
  logic signed [SUM_W-1:0] check_sum;
  logic [COUNT_W-1:0] check_count;

  assign divider_flush = dut.u_divider.flush;
  assign divider_start = dut.u_divider.start;
  assign divider_sum = dut.u_divider.sum;
  assign divider_count = dut.u_divider.count;
  assign check_flush = dut.u_divider_check.flush;
  assign check_start = dut.u_divider_check.start;
  assign check_sum = dut.u_divider_check.sum;
  assign check_count = dut.u_divider_check.count;

  // GUARD INPUTS
  logic guard_flush;
  logic guard_start;
  logic guard_active;
  logic [LEN_W-1:0] guard_len;
  logic [RING_W-1:0] guard_ring_last;
  logic [K_W-1:0] guard_k;
  logic [NTAG_W-1:0] guard_tag;
  logic [BUNCH_W-1:0] guard_bunch;
  logic guard_slot_event;
  logic guard_slot_rdbe;
  logic guard_coef_event;
  logic [COEF_ADDR_W-1:0] guard_coef_addr;
  logic guard_parity_fail;
  logic [3:0] guard_parity_field;
  logic [NUM_TEMPLATES-1:0] guard_series_fail;

  assign guard_flush = dut.u_guard.flush;
  assign guard_start = dut.u_guard.start;
  assign guard_active = dut.u_guard.active;
  assign guard_len = dut.u_guard.len;
  assign guard_ring_last = dut.u_guard.ring_last;
  assign guard_k = dut.u_guard.k;
  assign guard_tag = dut.u_guard.tag;
  assign guard_bunch = dut.u_guard.bunch;
  assign guard_slot_event = dut.u_guard.slot_event;
  assign guard_slot_rdbe = dut.u_guard.slot_rdbe;
  assign guard_coef_event = dut.u_guard.coef_event;
  assign guard_coef_addr = dut.u_guard.coef_addr;
  assign guard_parity_fail = dut.u_guard.parity_fail;
  assign guard_parity_field = dut.u_guard.parity_field;
  assign guard_series_fail = dut.u_guard.series_fail;

endmodule
