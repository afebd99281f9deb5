// Record slots, record assembly, CRC-32 and the AXI4-Stream master.
module ulm_formatter (
    input logic clk,
    input logic rst_n,
    input logic [ulm_pkg::CHIP_ID_W-1:0] chip_id,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_fill_if.fmt fill,
    ulm_slot_if.server slot_mu,
    ulm_slot_if.server slot_ag,
    ulm_ardo_if.dst ardo,
    ulm_brdo_if.dst brdo,
    ulm_job_if.fmt job,
    ulm_map_if.fmt map,
    ulm_err_if.src err,
    ulm_stat_if.fmt stat,
    ulm_bist_if.ram bist,
    ulm_rcv_if.unit rcv,
    input logic rcv_hold,  // recovery pending, progress bound paused
    output logic [31:0] m_axis_tdata,
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic m_axis_tlast
);
  import ulm_pkg::*;
  import ulm_fmt_pkg::*;

  localparam int ADDR_W = $clog2(NUM_SLOTS);
  localparam int SKIP_W = 32;

  // Legal codes have even parity, so one flipped bit always gives an illegal code.
  typedef enum logic [3:0] {
    SLOT_FREE    = 4'b0000,
    SLOT_FILL    = 4'b0011,
    SLOT_CORRECT = 4'b0101,
    SLOT_READY   = 4'b0110,
    SLOT_SEND    = 4'b1001
  } slot_state_e;

  // CONTROL REGISTERS
  control_t control;
  control_t control_next;
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     control_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  ulm_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (control_next),
      .q       (control),
      .mismatch(control_mismatch)
  );

  // SLOT STATE
  slot_state_e [NUM_REC_SLOTS-1:0]             slot_state;
  logic        [NUM_REC_SLOTS-1:0]             slot_free;
  logic        [NUM_REC_SLOTS-1:0]             is_legal;
  logic        [NUM_REC_SLOTS-1:0]             is_fill;
  logic        [NUM_REC_SLOTS-1:0]             is_correct;
  logic        [NUM_REC_SLOTS-1:0]             is_ready;
  logic        [NUM_REC_SLOTS-1:0]             is_send;
  logic        [NUM_REC_SLOTS-1:0]             send_owned;
  logic        [NUM_REC_SLOTS-1:0]             drop;
  logic        [       SLOT_W-1:0]             oldest;
  logic        [       SLOT_W-1:0]             send_slot;
  logic        [       SKIP_W-1:0]             skip_count;
  logic        [NUM_REC_SLOTS-1:0][SKIP_W-1:0] slot_skip;
  logic                                        skip_par;
  logic                                        claim_ok;
  send_state_e                                 send_state;

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      slot_free[s]  = slot_state[s] == SLOT_FREE;
      is_fill[s]    = slot_state[s] == SLOT_FILL;
      is_correct[s] = slot_state[s] == SLOT_CORRECT;
      is_ready[s]   = slot_state[s] == SLOT_READY;
      is_send[s]    = slot_state[s] == SLOT_SEND;
      is_legal[s]   = slot_free[s] || is_fill[s] || is_correct[s] || is_ready[s] || is_send[s];
      send_owned[s] = (send_state != SEND_IDLE) && (control.send_slot == SLOT_W'(s));
      drop[s]       = !send_owned[s] && !slot_free[s] && !is_ready[s];
    end
  end

  assign send_slot      = control.send_slot;
  assign fill.avail     = slot_free != '0;
  assign fill.free_slot = slot_free[0] ? SLOT_W'(0) : SLOT_W'(1);
  assign oldest         = slot_free[control.first_slot] ? ~control.first_slot : control.first_slot;
  assign claim_ok       = fill.claim && fill.avail && !ctx.soft_reset;

  // SCHEDULING
  logic                          proc_fault;
  logic                          proc_timeout;
  logic        [     NTAG_W-1:0] proc_tag;
  logic        [SLOT_W+NTAG_W:0] job_request;
  logic        [SLOT_W+NTAG_W:0] job_request_next;
  logic                          sender_start;
  logic                          sender_done;
  logic                          sender_cut_done;
  logic                          sender_word_fail;
  logic                          sender_busy;
  logic                          sender_fault;
  logic                          sender_fault_parity;
  logic                          send_fault;
  logic                          send_abort;
  logic                          cut_skip;
  logic                          sent_whole;
  send_state_e                   send_state_next;
  logic                          sender_start_next;
  logic                          map_request;

  ulm_fmt_schedule u_schedule (
      .control          (control),
      .job_request      (job_request),
      .slot_free        (slot_free),
      .is_fill          (is_fill),
      .is_correct       (is_correct),
      .is_ready         (is_ready),
      .is_send          (is_send),
      .send_owned       (send_owned),
      .drop             (drop),
      .oldest           (oldest),
      .send_state       (send_state),
      .soft_reset       (ctx.soft_reset),
      .reinit           (rcv.reinit),
      .claim_ok         (claim_ok),
      .free_slot        (fill.free_slot),
      .claim_tag        (fill.claim_tag),
      .job_busy         (job.busy),
      .job_done         (job.done),
      .proc_fault       (proc_fault),
      .map_ack          (map.ack),
      .sender_fault     (sender_fault),
      .sender_busy      (sender_busy),
      .sender_done      (sender_done),
      .sent_whole       (sent_whole),
      .control_next     (control_next),
      .job_request_next (job_request_next),
      .send_state_next  (send_state_next),
      .sender_start_next(sender_start_next),
      .map_request      (map_request),
      .map_held         (map.held),
      .send_fault       (send_fault),
      .send_abort       (send_abort),
      .cut_skip         (cut_skip)
  );

  // JOB REQUEST
  // The job request is triplicated, because the afterglow unit takes the slot and tag in the start
  // cycle, and a wrong slot there could correct the other slot waiting in CORRECT.
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic job_request_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  ulm_tmr_reg #(
      .WIDTH(SLOT_W + NTAG_W + 1)
  ) u_job_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (job_request_next),
      .q       (job_request),
      .mismatch(job_request_mismatch)
  );

  assign job.start = job_request[0];
  assign job.tag   = job_request[NTAG_W:1];
  assign job.slot  = job_request[SLOT_W+NTAG_W:NTAG_W+1];

  // SEND CONTROL
  // A fault raised while the CRC word waits on the stream lets the record finish whole.
  always_ff @(posedge clk) begin
    if (!rst_n || (send_state != SEND_CUT)) sent_whole <= 1'b0;
    else if (sender_done && !sender_cut_done) sent_whole <= 1'b1;
  end

  // The send-control state and the sender start are triplicated, because a flip of the idle state
  // would cut and drop the READY slot that the send pointer names. The even-parity codes stay, so a
  // state that is still unreachable after the vote cuts the record.
  logic [3:0] send_control;
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       send_control_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  ulm_tmr_reg #(
      .WIDTH(4)
  ) u_send_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({send_state_next, sender_start_next}),
      .q       (send_control),
      .mismatch(send_control_mismatch)
  );

  assign send_state   = send_state_e'(send_control[3:1]);
  assign sender_start = send_control[0];

  // MAP REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map.req <= 1'b0;
      map.tag <= '0;
    end else begin
      map.req <= map_request;
      if (map_request) map.tag <= control.tag[oldest];
    end
  end

  // SLOT LIFE CYCLE
  // A dropped or cut nibble gives back the skip count of its header, which the sink never sees.
  logic [NUM_REC_SLOTS-1:0] skip_drop;
  logic [NUM_REC_SLOTS-1:0] slot_skip_par;

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      skip_drop[s] = rcv.reinit && drop[s] && control.held[s] && !ctx.soft_reset;
    end
  end

  ulm_fmt_skip #(
      .SLOT_W(SLOT_W)
  ) u_skip (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctx.soft_reset),
      .claim        (claim_ok),
      .claim_fail   (fill.claim && !fill.avail && !ctx.soft_reset),
      .drop         (skip_drop),
      .cut          (cut_skip && control.held[send_slot] && !ctx.soft_reset),
      .cut_slot     (send_slot),
      .slot_skip    (slot_skip),
      .slot_skip_par(slot_skip_par),
      .count        (skip_count),
      .parity       (skip_par)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_state <= {NUM_REC_SLOTS{SLOT_FREE}};
    end else if (ctx.soft_reset) begin
      // The record being sent completes; everything else is dropped.
      for (int s = 0; s < NUM_REC_SLOTS; s++) begin
        if (!is_send[s]) slot_state[s] <= SLOT_FREE;
        if (is_send[s] && sender_done) slot_state[s] <= SLOT_FREE;
      end
    end else begin
      if (claim_ok) slot_state[fill.free_slot] <= SLOT_FILL;
      if (fill.done && is_fill[fill.done_slot]) slot_state[fill.done_slot] <= SLOT_CORRECT;
      if (control.job_active && job.done && is_correct[control.job_slot]) begin
        slot_state[control.job_slot] <= SLOT_READY;
      end
      if ((send_state == SEND_MAP) && map.ack && !send_fault) slot_state[send_slot] <= SLOT_SEND;
      if ((send_state == SEND_RUN) && sender_done && !send_fault)
        slot_state[send_slot] <= SLOT_FREE;
      if (cut_skip) slot_state[send_slot] <= SLOT_FREE;
      if (rcv.reinit) begin
        for (int s = 0; s < NUM_REC_SLOTS; s++) begin
          if (drop[s]) slot_state[s] <= SLOT_FREE;
        end
      end
    end
  end

  // PROCESSING FAULTS
  ulm_fmt_guard #(
      .SLOT_W(SLOT_W)
  ) u_guard (
      .clk        (clk),
      .rst_n      (rst_n),
      .is_legal   (is_legal),
      .is_fill    (is_fill),
      .is_correct (is_correct),
      .is_send    (is_send),
      .send_owned (send_owned),
      .slot_tag   (control.tag),
      .fill_slot  (control.fill_slot),
      .job_active (control.job_active),
      .job_slot   (control.job_slot),
      .orbit_len  (cfg.cfg.orbit_len),
      .afterglow_k(cfg.cfg.afterglow_k),
      .hold       (rcv_hold),
      .reinit     (rcv.reinit),
      .soft_reset (ctx.soft_reset),
      .fault      (proc_fault),
      .timeout    (proc_timeout),
      .tag        (proc_tag)
  );

  assign rcv.fault   = proc_fault;
  assign rcv.timeout = proc_timeout;
  assign rcv.tag     = proc_tag;

  // SLOT RAM ACCESS
  localparam int OWNER_W = 2;

  logic          [NUM_REC_SLOTS-1:0]                   ram_req;
  logic          [NUM_REC_SLOTS-1:0]                   ram_we;
  logic          [NUM_REC_SLOTS-1:0][      ADDR_W-1:0] ram_addr;
  logic          [NUM_REC_SLOTS-1:0][ SLOT_DATA_W-1:0] ram_wdata;
  logic          [NUM_REC_SLOTS-1:0][     OWNER_W-1:0] ram_owner;
  logic          [NUM_REC_SLOTS-1:0]                   ram_rvalid;
  logic          [NUM_REC_SLOTS-1:0][ SLOT_DATA_W-1:0] ram_rdata;
  logic          [NUM_REC_SLOTS-1:0][SLOT_CHECK_W-1:0] ram_rcheck;
  logic          [NUM_REC_SLOTS-1:0]                   ram_rsbe;
  logic          [NUM_REC_SLOTS-1:0]                   ram_rdbe;
  logic          [NUM_REC_SLOTS-1:0]                   ram_rdiffers;
  logic          [NUM_REC_SLOTS-1:0][     OWNER_W-1:0] ram_rowner;
  logic          [NUM_REC_SLOTS-1:0]                   ram_fail;
  logic          [NUM_REC_SLOTS-1:0]                   flag_wr;
  logic          [NUM_REC_SLOTS-1:0]                   flag_from_mu;
  logic                                                send_rd_req;
  logic          [       ADDR_W-1:0]                   send_rd_addr;
  logic                                                send_rd_valid;
  logic          [  SLOT_DATA_W-1:0]                   send_rd_data;
  logic          [ SLOT_CHECK_W-1:0]                   send_rd_check;
  logic                                                send_rd_sbe;
  logic                                                send_rd_dbe;
  logic                                                send_aux_rd_req;
  logic          [       ADDR_W-1:0]                   send_aux_rd_addr;
  logic                                                send_aux_valid;
  ulm_aux_word_t                                       send_aux_word;
  logic          [NUM_REC_SLOTS-1:0]                   aux_write;
  logic          [NUM_REC_SLOTS-1:0]                   aux_rvalid;
  ulm_aux_word_t [NUM_REC_SLOTS-1:0]                   aux_rdata;
  logic          [NUM_REC_SLOTS-1:0]                   aux_fail;
  logic          [NUM_REC_SLOTS-1:0]                   bkg_write;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [      BUNCH_W-1:0]                   aux_bunch;  // low bits only at 256 slots
  /* verilator lint_on UNUSEDSIGNAL */

  assign aux_bunch = ardo.bunch;

  // The section flags are read from the configuration directly. CFG writes are refused unless both
  // slots are FREE, so the value at the claim is the value while the words arrive and are sent.
  ulm_fmt_slot_access #(
      .SLOT_W (SLOT_W),
      .OWNER_W(OWNER_W)
  ) u_slot_access (
      .is_fill       (is_fill),
      .is_correct    (is_correct),
      .is_send       (is_send),
      .slot_mu       (slot_mu),
      .slot_ag       (slot_ag),
      .send_rd_req   (send_rd_req),
      .send_rd_addr  (send_rd_addr),
      .send_slot     (send_slot),
      .ram_req       (ram_req),
      .ram_we        (ram_we),
      .ram_addr      (ram_addr),
      .ram_wdata     (ram_wdata),
      .ram_owner     (ram_owner),
      .flag_wr       (flag_wr),
      .flag_from_mu  (flag_from_mu),
      .ram_rvalid    (ram_rvalid),
      .ram_rdata     (ram_rdata),
      .ram_rcheck    (ram_rcheck),
      .ram_rsbe      (ram_rsbe),
      .ram_rdbe      (ram_rdbe),
      .ram_rdiffers  (ram_rdiffers),
      .ram_rowner    (ram_rowner),
      .send_rd_valid (send_rd_valid),
      .send_rd_data  (send_rd_data),
      .send_rd_check (send_rd_check),
      .send_rd_sbe   (send_rd_sbe),
      .send_rd_dbe   (send_rd_dbe),
      .ardo_valid    (ardo.valid),
      .ardo_tag      (ardo.tag),
      .sec_aux       (cfg.cfg.sec_aux),
      .held          (control.held),
      .slot_tag      (control.tag),
      .fill_slot     (control.fill_slot),
      .aux_write     (aux_write),
      .brdo_valid    (brdo.valid),
      .brdo_tag      (brdo.tag),
      .sec_bkg       (cfg.cfg.sec_bkg),
      .bkg_write     (bkg_write),
      .aux_rvalid    (aux_rvalid),
      .aux_rdata     (aux_rdata),
      .send_aux_valid(send_aux_valid),
      .send_aux_word (send_aux_word)
  );

  // AUXILIARY RAM REQUEST
  typedef struct packed {
    logic              ce;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic              pending;  // read data on the RAM output
  } aux_access_t;

  for (genvar s = 0; s < NUM_REC_SLOTS; s++) begin : g_slot
    ulm_fmt_slot_ram #(
        .OWNER_W(OWNER_W)
    ) u_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (ram_req[s]),
        .we       (ram_we[s]),
        .addr     (ram_addr[s]),
        .wdata    (ram_wdata[s]),
        .owner    (ram_owner[s]),
        .rvalid   (ram_rvalid[s]),
        .rdata    (ram_rdata[s]),
        .rcheck   (ram_rcheck[s]),
        .rsbe     (ram_rsbe[s]),
        .rdbe     (ram_rdbe[s]),
        .rdiffers (ram_rdiffers[s]),
        .rowner   (ram_rowner[s]),
        .bist     (bist.cmd),
        .bist_fail(ram_fail[s])
    );

    // AUXILIARY RAM
    // Writes come only in FILL or CORRECT and reads only in SEND, so they never meet. The request
    // is triplicated like the slot RAM's, and the word keeps its check bits.
    aux_access_t                  aux_access;
    aux_access_t                  aux_access_next;
    /* verilator lint_off UNUSEDSIGNAL */
    logic                         aux_access_mismatch;  // repaired by the refresh
    /* verilator lint_on UNUSEDSIGNAL */
    logic                         aux_read;
    logic        [AUX_WORD_W-1:0] aux_wdata;
    logic        [AUX_WORD_W-1:0] aux_ram_rdata;

    assign aux_read = send_aux_rd_req && is_send[s] && (send_slot == SLOT_W'(s));

    always_comb begin
      aux_access_next         = aux_access;
      aux_access_next.ce      = aux_write[s] || aux_read;
      aux_access_next.we      = aux_write[s];
      aux_access_next.pending = aux_access.ce && !aux_access.we;
      if (aux_write[s]) aux_access_next.addr = aux_bunch[ADDR_W-1:0];
      else if (aux_read) aux_access_next.addr = send_aux_rd_addr;
    end

    ulm_tmr_reg #(
        .WIDTH($bits(aux_access_t))
    ) u_aux_access (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .wdata   (aux_access_next),
        .q       (aux_access),
        .mismatch(aux_access_mismatch)
    );

    always_ff @(posedge clk) begin
      if (aux_write[s]) aux_wdata <= ardo.word;
    end

    ulm_sram_sp #(
        .WORDS(NUM_SLOTS),
        .BITS (AUX_WORD_W)
    ) u_aux_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ce       (aux_access.ce),
        .we       (aux_access.we),
        .addr     (aux_access.addr),
        .wdata    (aux_wdata),
        .rdata    (aux_ram_rdata),
        .bist     (bist.cmd),
        .bist_fail(aux_fail[s])
    );

    assign aux_rvalid[s] = aux_access.pending;
    assign aux_rdata[s]  = ulm_aux_word_t'(aux_ram_rdata);
  end

  assign bist.fail = {aux_fail, ram_fail};

  // SLOT FIELDS
  logic [REC_HDR_WORDS-1:0][31:0] header;
  logic [        LEN_W-1:0]       send_len;
  logic [        MUC_W-1:0]       send_pedestal;
  logic                           header_bad;
  logic                           header_flag;
  logic [      BUNCH_W-6:0]       untrusted_idx;
  logic [             31:0]       untrusted_word;
  logic                           untrusted_word_par;
  logic                           untrusted_bad;
  logic                           untrusted_fetch;
  logic [              5:0]       integral_idx;
  logic [             31:0]       integral_word;
  logic                           integral_word_par;
  logic                           integral_bad;
  logic                           integral_fetch;

  ulm_fmt_fields #(
      .SLOT_W(SLOT_W)
  ) u_fields (
      .clk           (clk),
      .rst_n         (rst_n),
      .chip_id       (chip_id),
      .sec_aux       (cfg.cfg.sec_aux),
      .sec_bkg       (cfg.cfg.sec_bkg),
      .claim         (claim_ok),
      .claim_slot    (fill.free_slot),
      .skip_count    (skip_count),
      .skip_par      (skip_par),
      .orbit_len     (cfg.cfg.orbit_len),
      .nibble_size   (cfg.cfg.nibble_size),
      .afterglow_k   (cfg.cfg.afterglow_k),
      .mask_wr       (fill.done && is_fill[fill.done_slot]),
      .mask_slot     (fill.done_slot),
      .mask          (fill.done_mask),
      .int_wr        (fill.int_wr && is_fill[control.fill_slot]),
      .int_slot      (control.fill_slot),
      .int_idx       (fill.int_idx),
      .int_data      (fill.int_data),
      .pedestal_wr   (control.job_active && job.done),
      .pedestal_slot (control.job_slot),
      .pedestal      (job.pedestal),
      .flag_wr       (flag_wr),
      .flag_from_mu  (flag_from_mu),
      .flag_addr     (ram_addr),
      .mu_flag       (slot_mu.wflag),
      .ag_flag       (slot_ag.wflag),
      .map_wr        ((send_state == SEND_MAP) && map.ack && !send_fault),
      .map_in        (map.map),
      .map_tag       (control.tag[send_slot]),
      .send_slot     (send_slot),
      .header        (header),
      .send_len      (send_len),
      .send_pedestal (send_pedestal),
      .header_bad    (header_bad),
      .untrusted_idx (untrusted_idx),
      .untrusted_word(untrusted_word),
      .untrusted_word_par(untrusted_word_par),
      .untrusted_bad (untrusted_bad),
      .integral_idx  (integral_idx),
      .integral_word (integral_word),
      .integral_word_par(integral_word_par),
      .integral_bad  (integral_bad),
      .slot_skip     (slot_skip),
      .slot_skip_par (slot_skip_par)
  );

  // The fields are checked in every cycle of the record, so an upset while sending is seen too.
  always_ff @(posedge clk) begin
    if (!rst_n || sender_start) header_flag <= 1'b0;
    else if ((send_state == SEND_RUN) && header_bad) header_flag <= 1'b1;
  end

  // BACKGROUND SUMS
  // A matched sum is written one cycle after the hand-over. The target slots and the group are
  // triplicated, because a flipped group would file the sum, with good parity, under another group.
  // The sum travels with its own parity bit. A claim wins over a write still on its way, which can
  // only belong to a nibble dropped in the cycle before.
  typedef struct packed {
    logic [NUM_REC_SLOTS-1:0] write;
    logic [GROUP_W-1:0]       group;
  } bkg_take_t;

  logic [BKG_W-1:0] bkg_sum [NUM_REC_SLOTS][NUM_GROUPS];
  logic bkg_parity [NUM_REC_SLOTS][NUM_GROUPS];
  bkg_take_t bkg_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic bkg_take_mismatch;  // repaired by the refresh
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BKG_W-1:0] bkg_take_sum;
  logic bkg_take_parity;

  ulm_tmr_reg #(
      .WIDTH($bits(bkg_take_t))
  ) u_bkg_take (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   ({bkg_write, brdo.group}),
      .q       (bkg_take),
      .mismatch(bkg_take_mismatch)
  );

  always_ff @(posedge clk) begin
    if (brdo.valid) begin
      bkg_take_sum    <= brdo.sum;
      bkg_take_parity <= brdo.parity;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (claim_ok && (fill.free_slot == SLOT_W'(s))) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          bkg_sum[s][g]    <= BKG_POISON;
          bkg_parity[s][g] <= ^BKG_POISON;
        end
      end else if (bkg_take.write[s]) begin
        bkg_sum[s][bkg_take.group]    <= bkg_take_sum;
        bkg_parity[s][bkg_take.group] <= bkg_take_parity;
      end
    end
  end

  // The sender's slot is in SEND and takes no writes, so the select needs no bypass.
  logic               bkg_select;
  logic [GROUP_W-1:0] bkg_select_idx;
  logic [  BKG_W-1:0] bkg_selected;
  logic               bkg_selected_parity;
  logic [GROUP_W-1:0] bkg_idx;
  logic [  BKG_W-1:0] bkg_word;
  logic               bkg_word_par;
  logic               bkg_bad;
  logic               bkg_fetch;

  always_ff @(posedge clk) begin
    if (bkg_select) begin
      bkg_selected        <= bkg_sum[send_slot][bkg_select_idx];
      bkg_selected_parity <= bkg_parity[send_slot][bkg_select_idx];
    end
  end

  assign bkg_bad      = ^{bkg_selected, bkg_selected_parity};
  assign bkg_word     = bkg_bad ? BKG_POISON : bkg_selected;
  assign bkg_word_par = bkg_bad ? ^BKG_POISON : bkg_selected_parity;

  // RECORD SENDER
  logic               slot_sbe;
  logic               slot_dbe;
  logic [BUNCH_W-1:0] slot_bunch;

  ulm_fmt_sender u_sender (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (sender_start),
      .abort          (send_abort),
      .header_parity  (header_flag),
      .orbit_len      (send_len),
      .pedestal       (send_pedestal),
      .header         (header),
      .aux_on         (cfg.cfg.sec_aux),
      .bkg_on         (cfg.cfg.sec_bkg),
      .rd_req         (send_rd_req),
      .rd_addr        (send_rd_addr),
      .rd_valid       (send_rd_valid),
      .rd_data        (send_rd_data),
      .rd_check       (send_rd_check),
      .rd_sbe         (send_rd_sbe),
      .rd_dbe         (send_rd_dbe),
      .aux_rd_req     (send_aux_rd_req),
      .aux_rd_addr    (send_aux_rd_addr),
      .aux_rd_valid   (send_aux_valid),
      .aux_rd_word    (send_aux_word),
      .untrusted_idx  (untrusted_idx),
      .untrusted_word (untrusted_word),
      .untrusted_word_par(untrusted_word_par),
      .untrusted_fetch(untrusted_fetch),
      .integral_idx   (integral_idx),
      .integral_word  (integral_word),
      .integral_word_par(integral_word_par),
      .integral_bad   (integral_bad),
      .integral_fetch (integral_fetch),
      .bkg_select     (bkg_select),
      .bkg_select_idx (bkg_select_idx),
      .bkg_word       (bkg_word),
      .bkg_word_par   (bkg_word_par),
      .bkg_bad        (bkg_bad),
      .bkg_idx        (bkg_idx),
      .bkg_fetch      (bkg_fetch),
      .slot_sbe       (slot_sbe),
      .slot_dbe       (slot_dbe),
      .slot_bunch     (slot_bunch),
      .busy           (sender_busy),
      .done           (sender_done),
      .fault          (sender_fault),
      .fault_parity   (sender_fault_parity),
      .cut_done       (sender_cut_done),
      .word_fail      (sender_word_fail),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tlast   (m_axis_tlast)
  );

  // STATUS
  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      unique case (slot_state[s])
        SLOT_FREE:  stat.fmt_slot_state[2*s+:2] = 2'd0;
        SLOT_READY: stat.fmt_slot_state[2*s+:2] = 2'd2;
        SLOT_SEND:  stat.fmt_slot_state[2*s+:2] = 2'd3;
        default:    stat.fmt_slot_state[2*s+:2] = 2'd1;
      endcase
    end
  end

  assign stat.fmt_idle = (slot_free == '1) && (send_state == SEND_IDLE) && !sender_busy;

  // EVENTS
  event_state_t      event_state;
  event_state_t      event_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              event_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NTAG_W-1:0] send_tag;
  logic              integral_event;
  logic              untrusted_event;
  logic              bkg_event;

  assign send_tag        = control.tag[send_slot];
  assign integral_event  = event_state.integral_event;
  assign untrusted_event = event_state.untrusted_event;
  assign bkg_event       = event_state.bkg_event;

  ulm_fmt_events #(
      .SLOT_W(SLOT_W)
  ) u_next_event (
      .slot_sbe           (slot_sbe),
      .slot_dbe           (slot_dbe),
      .slot_bunch         (slot_bunch),
      .integral_fetch     (integral_fetch),
      .integral_bad       (integral_bad),
      .integral_event     (integral_event),
      .integral_idx       (integral_idx),
      .untrusted_fetch    (untrusted_fetch),
      .untrusted_bad      (untrusted_bad),
      .untrusted_event    (untrusted_event),
      .untrusted_idx      (untrusted_idx),
      .bkg_fetch          (bkg_fetch),
      .bkg_bad            (bkg_bad),
      .bkg_event          (bkg_event),
      .bkg_idx            (bkg_idx),
      .header_flag        (header_flag),
      .word_fail          (sender_word_fail),
      .send_fault         (send_fault),
      .sender_fault       (sender_fault),
      .sender_fault_parity(sender_fault_parity),
      .send_running       ((send_state == SEND_RUN) && is_send[send_slot]),
      .send_tag           (send_tag),
      .send_slot          (send_slot),
      .event_state        (event_state),
      .event_next         (event_next)
  );

  ulm_tmr_reg #(
      .WIDTH($bits(event_state_t))
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (event_next),
      .q       (event_state),
      .mismatch(event_mismatch)
  );

  assign err.valid = event_state.valid;
  assign err.ev    = '{
      code: event_state.code,
      tag: event_state.tag,
      a: {event_state.source, (24 - BUNCH_W)'(0), event_state.index},
      b: 32'd0
  };

endmodule
