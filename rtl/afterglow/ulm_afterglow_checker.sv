// Bound assertions on the afterglow unit's job, slot, class and coefficient ports.
module ulm_afterglow_checker
  import ulm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      soft_reset,       // soft reset or reinit
    input logic                      reinit,
    input logic                      fault,
    input logic                      fetch_upset,      // fetch state failed its check
    input logic                      write_skip,       // result failed parity, not written
    input logic    [        K_W-1:0] afterglow_k,
    input logic    [      LEN_W-1:0] orbit_len,
    input logic                      job_start,
    input logic                      job_busy,
    input logic                      job_done,
    input logic                      slot_req,
    input logic                      slot_we,
    input logic    [    BUNCH_W-1:0] slot_addr,
    input logic                      slot_rvalid,
    input logic                      coef_req,
    input logic    [COEF_ADDR_W-1:0] coef_addr,
    input logic                      coef_ack,
    input logic                      err_valid,
    input ulm_ev_e                   err_code,
    input logic    [             31:0] err_a = '0,
    input logic                      step_end,
    input logic                      result_pending,
    input logic                      y_valid,
    input logic                      fill_consume,
    input logic                      fill_next_valid,
    input logic    [    BUNCH_W-1:0] result_bunch,
    input logic                      slot_event,
    input logic                      coef_event,
    input logic                      coef_hold,
    input logic                      class_event = 1'b0,
    input logic                      cls_we = 1'b0,           // class RAM write from a readout
    input logic                      correcting = 1'b0,       // unit not idle
    input logic    [NUM_TEMPLATES-1:0] series_valid = '0      // result valid of each series
);

  localparam int STEP_MIN = 8;
  localparam int STEP_W = 6;

  logic [K_W-1:0] k_q;
  logic [LEN_W-1:0] len_q;
  logic [STEP_W-1:0] period_q;
  logic [LEN_W-1:0] pass_reads_q;  // reads issued in the current pass
  logic [LEN_W-1:0] pass_base_q;  // first step of the current pass
  logic last_pass_q;
  logic seen_read_q;
  logic [STEP_W-1:0] since_read_q;
  logic [LEN_W-1:0] writes_q;
  logic [LEN_W-1:0] skips_q;
  logic parity_sent_q;
  logic [NUM_TEMPLATES-1:0] series_sent_q;
  logic series_event;
  logic [NUM_SLOTS-1:0] written_q;
  logic slot_read;
  logic slot_write;
  logic accept;
  logic [K_W-1:0] k_start;
  logic [K_W-1:0] k_groups;

  assign slot_read = slot_req && !slot_we;
  assign slot_write = slot_req && slot_we;
  assign accept = job_start && !job_busy;
  assign k_start = (afterglow_k > K_W'(K_MAX)) ? K_W'(K_MAX) : afterglow_k;
  assign k_groups = (k_start + K_W'(3)) >> 2;

  // CYCLES SINCE RESET
  logic [$clog2(SLOT_RD_LAT+1)-1:0] since_reset;

  ulm_reset_age #(.LIMIT(SLOT_RD_LAT)) u_since_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .count(since_reset)
  );

  // Disable conditions are read with current values, so an attempt that starts at the edge ending a
  // reset is not disabled. Checks that look forward take the sampled rst_n into their antecedent.

  // JOB TRACKING
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      seen_read_q <= 1'b0;
      since_read_q <= '0;
      pass_reads_q <= '0;
      pass_base_q <= '0;
      last_pass_q <= 1'b0;
      writes_q <= '0;
      skips_q <= '0;
      written_q <= '0;
    end else if (accept) begin
      k_q <= k_start;
      len_q <= orbit_len;
      period_q <= STEP_W'((k_groups > K_W'(STEP_MIN)) ? k_groups : K_W'(STEP_MIN));
      seen_read_q <= 1'b0;
      since_read_q <= '0;
      pass_reads_q <= '0;
      pass_base_q <= '0;
      last_pass_q <= k_start == '0;
      writes_q <= '0;
      skips_q <= '0;
      written_q <= '0;
    end else begin
      if (write_skip) begin
        skips_q <= skips_q + 1'b1;
      end
      if (since_read_q != '1) begin
        since_read_q <= since_read_q + 1'b1;
      end
      if (slot_read) begin
        seen_read_q  <= 1'b1;
        since_read_q <= STEP_W'(1);
        if (pass_reads_q == len_q - 1'b1) begin
          pass_reads_q <= '0;
          if (!last_pass_q) begin
            pass_base_q <= pass_base_q + len_q;
            last_pass_q <= pass_base_q + len_q >= LEN_W'(k_q);
          end
        end else begin
          pass_reads_q <= pass_reads_q + 1'b1;
        end
      end
      if (slot_write) begin
        writes_q <= writes_q + 1'b1;
        written_q[slot_addr] <= 1'b1;
      end
    end
  end

  int failures = 0;

  function automatic void report(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // JOB HANDSHAKE
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !job_busy)
  else report("a_start_idle");

  // A soft reset or reinit empties the unit in the next cycle. The simulator does not take a
  // disable that is high only in the first cycle of an attempt, so the antecedents exclude it too.
  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    rst_n && accept && !soft_reset |=> job_busy)
  else report("a_busy_after_start");

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    rst_n && job_busy && !job_done && !soft_reset |=> job_busy)
  else report("a_busy_until_done");

  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> job_busy)
  else report("a_done_while_busy");

  a_idle_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> !job_busy)
  else report("a_idle_after_done");

  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset |=> !job_busy)
  else report("a_abort");

  // SLOT ACCESS
  a_slot_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !job_busy |-> !slot_req)
  else report("a_slot_quiet");

  a_write_last_pass :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    slot_write |-> last_pass_q && seen_read_q)
  else report("a_write_last_pass");

  a_write_read_before :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    slot_write |-> LEN_W'(slot_addr) < pass_reads_q || pass_reads_q == '0)
  else report("a_write_read_before");

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    slot_write |-> !written_q[slot_addr])
  else report("a_write_once");

  a_write_in_orbit :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    slot_write |-> LEN_W'(slot_addr) < len_q)
  else report("a_write_in_orbit");

  a_every_bunch_written :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    job_done |-> writes_q + skips_q == len_q && pass_reads_q == '0 && last_pass_q)
  else report("a_every_bunch_written");

  a_step_period :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    slot_read && seen_read_q |-> since_read_q == period_q)
  else report("a_step_period");

  a_read_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_rvalid |-> since_reset >= SLOT_RD_LAT && $past(slot_read, SLOT_RD_LAT))
  else report("a_read_return");

  // COEFFICIENT HANDSHAKE
  a_coef_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fetch_upset)
    rst_n && coef_req && !coef_ack |=> coef_req && $stable(
      coef_addr
  ))
  else report("a_coef_hold");

  a_coef_ack_on_req :
  assert property (@(posedge clk) disable iff (!rst_n) coef_ack |-> coef_req)
  else report("a_coef_ack_on_req");

  // INTERNAL INVARIANTS
  a_result_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    step_end |-> !result_pending || y_valid)
  else report("a_result_in_time");

  a_fill_word_ready :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    fill_consume && LEN_W'(result_bunch) < len_q - 1'b1 |-> fill_next_valid)
  else report("a_fill_word_ready");

  a_event_hold :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    (slot_event || class_event) && coef_hold |-> !coef_event)
  else report("a_event_hold");

  a_event_apart :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    !(slot_event && class_event))
  else report("a_event_apart");

  // SERIES AND CLASS RAM
  a_series_lock_step :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    series_valid == '0 || series_valid == '1)
  else report("a_series_lock_step");

  // A readout starts only after the correction of the nibble before has ended, unless a fault
  // held the unit, and that case is tested with the assertion off.
  a_class_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset || fault)
    cls_we |-> !correcting)
  else report("a_class_write_idle");

  // EVENTS
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid |-> err_code inside {EV_SLOT_SBE, EV_SLOT_DBE, EV_COEF_LOAD, EV_PARITY})
  else report("a_event_code");

  // PARITY EVENTS
  // One for the first failure outside the series, and one for each series.
  assign series_event = err_a[27:24] == AG_FIELD_SERIES;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || accept) begin
      parity_sent_q <= 1'b0;
      series_sent_q <= '0;
    end else if (err_valid && err_code == EV_PARITY) begin
      if (series_event) series_sent_q[err_a[1:0]] <= 1'b1;
      else parity_sent_q <= 1'b1;
    end
  end

  a_parity_once :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
    err_valid && err_code == EV_PARITY && !series_event |-> !parity_sent_q)
  else report("a_parity_once");

  a_series_parity_once :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
    err_valid && err_code == EV_PARITY && series_event |-> !series_sent_q[err_a[1:0]])
  else report("a_series_parity_once");

  a_parity_before_done :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
    job_done |-> !(err_valid && err_code == EV_PARITY))
  else report("a_parity_before_done");

  // FAULT AND RECOVERY
  a_fault_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) fault |-> !slot_req && !job_done)
  else report("a_fault_quiet");

  a_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fault && !soft_reset |=> fault)
  else report("a_fault_held");

  a_fault_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fault |-> job_busy)
  else report("a_fault_busy");

  a_reinit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reinit |=> !job_busy && !fault)
  else report("a_reinit_idle");

endmodule
