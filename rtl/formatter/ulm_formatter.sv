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

  localparam int SLOT_W = $clog2(NUM_REC_SLOTS);
  localparam int ADDR_W = $clog2(NUM_SLOTS);
  localparam int UNTRUSTED_WORDS = (NUM_SLOTS + 31) / 32;
  localparam int NUM_INTEGRALS = 2 * NUM_GROUPS;
  localparam int SKIP_W = 32;
  localparam int MAP_WORDS = REC_MAP_WORDS + 2;  // with nibble and first orbit

  // EV_PARITY fields of this unit
  localparam logic [3:0] FIELD_HEADER = 4'd1;
  localparam logic [3:0] FIELD_INTEGRAL = 4'd2;
  localparam logic [3:0] FIELD_UNTRUSTED = 4'd3;
  localparam logic [3:0] FIELD_SENDER = 4'd4;

  // Legal codes have even parity, so one flipped bit always gives an illegal code.
  typedef enum logic [3:0] {
    SLOT_FREE    = 4'b0000,
    SLOT_FILL    = 4'b0011,
    SLOT_CORRECT = 4'b0101,
    SLOT_READY   = 4'b0110,
    SLOT_SEND    = 4'b1001
  } slot_state_e;

  typedef enum logic [1:0] {
    OWNER_MU,
    OWNER_AG,
    OWNER_SEND
  } owner_e;

  typedef enum logic [2:0] {
    SEND_IDLE = 3'b000,
    SEND_MAP  = 3'b011,
    SEND_RUN  = 3'b101,
    SEND_CUT  = 3'b110
  } send_state_e;

  // CONTROL REGISTERS
  // Slot pointers and tags are triplicated, so one upset can neither swap records nor mix slots.
  typedef struct packed {
    logic [NUM_REC_SLOTS-1:0][NTAG_W-1:0] tag;
    logic [NUM_REC_SLOTS-1:0]             held;        // slot holds a nibble, whatever its code
    logic [SLOT_W-1:0]                    first_slot;  // claimed earlier while both are in use
    logic [SLOT_W-1:0]                    fill_slot;   // slot of the last successful claim
    logic                                 job_active;
    logic [SLOT_W-1:0]                    job_slot;
    logic [SLOT_W-1:0]                    send_slot;
  } control_t;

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
  slot_state_e [NUM_REC_SLOTS-1:0] slot_state;
  logic        [NUM_REC_SLOTS-1:0] slot_free;
  logic        [NUM_REC_SLOTS-1:0] is_legal;
  logic        [NUM_REC_SLOTS-1:0] is_fill;
  logic        [NUM_REC_SLOTS-1:0] is_correct;
  logic        [NUM_REC_SLOTS-1:0] is_ready;
  logic        [NUM_REC_SLOTS-1:0] is_send;
  logic        [NUM_REC_SLOTS-1:0] send_owned;
  logic        [NUM_REC_SLOTS-1:0] drop;
  logic        [       SLOT_W-1:0] oldest;
  logic        [       SLOT_W-1:0] send_slot;
  logic        [       SKIP_W-1:0] skip_count;
  logic                            skip_par;
  logic                            claim_ok;
  send_state_e                     send_state;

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

  // SLOT HEADER FIELDS
  // Every field carries an even-parity bit, checked while the record is sent.
  logic [NUM_REC_SLOTS-1:0][    SKIP_W-1:0] slot_skip;
  logic [NUM_REC_SLOTS-1:0][     LEN_W-1:0] slot_len;
  logic [NUM_REC_SLOTS-1:0][   NSIZE_W-1:0] slot_nsize;
  logic [NUM_REC_SLOTS-1:0][       K_W-1:0] slot_k;
  logic [NUM_REC_SLOTS-1:0][NUM_GROUPS-1:0] slot_mask;
  logic [NUM_REC_SLOTS-1:0][     MUC_W-1:0] slot_pedestal;
  logic [NUM_REC_SLOTS-1:0]                 skip_field_par;
  logic [NUM_REC_SLOTS-1:0]                 geometry_par;
  logic [NUM_REC_SLOTS-1:0]                 mask_par;
  logic [NUM_REC_SLOTS-1:0]                 pedestal_par;
  logic [        INT_W-1:0]                 slot_integral  [NUM_REC_SLOTS] [NUM_INTEGRALS];
  logic [NUM_INTEGRALS-1:0]                 integral_par   [NUM_REC_SLOTS];

  // The skip count copied into a header keeps its own parity bit, so an upset in the counter
  // shows in the record that reports it.
  always_ff @(posedge clk) begin
    if (claim_ok) begin
      slot_skip[fill.free_slot] <= skip_count;
      skip_field_par[fill.free_slot] <= skip_par;
      slot_len[fill.free_slot] <= cfg.cfg.orbit_len;
      slot_nsize[fill.free_slot] <= cfg.cfg.nibble_size;
      slot_k[fill.free_slot] <= cfg.cfg.afterglow_k;
      geometry_par[fill.free_slot]   <= ^{cfg.cfg.orbit_len, cfg.cfg.nibble_size, cfg.cfg.afterglow_k};
    end
    if (fill.done && is_fill[fill.done_slot]) begin
      slot_mask[fill.done_slot] <= fill.done_mask;
      mask_par[fill.done_slot]  <= ^fill.done_mask;
    end
    if (fill.int_wr && is_fill[control.fill_slot]) begin
      slot_integral[control.fill_slot][fill.int_idx] <= fill.int_data;
      integral_par[control.fill_slot][fill.int_idx]  <= ^fill.int_data;
    end
  end

  // JOB HAND-OFF
  logic              job_waiting;
  logic [SLOT_W-1:0] job_next;
  logic              job_launch;
  logic              proc_fault;
  logic              proc_timeout;
  logic [NTAG_W-1:0] proc_tag;

  always_comb begin
    job_waiting = 1'b0;
    job_next    = oldest;
    if (is_correct[oldest]) begin
      job_waiting = 1'b1;
    end else if (is_correct[~oldest]) begin
      job_waiting = 1'b1;
      job_next    = ~oldest;
    end
  end

  // A unit with a pending recovery starts no job, because the job would be dropped.
  assign job_launch = !ctx.soft_reset && !rcv.reinit && !control.job_active && job_waiting &&
      !job.busy && !proc_fault && !rcv_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.start <= 1'b0;
      job.slot  <= '0;
      job.tag   <= '0;
    end else begin
      job.start <= job_launch;
      if (job_launch) begin
        job.slot <= job_next;
        job.tag  <= control.tag[job_next];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (control.job_active && job.done) begin
      slot_pedestal[control.job_slot] <= job.pedestal;
      pedestal_par[control.job_slot]  <= ^job.pedestal;
    end
  end

  // MAP REQUEST AND SEND CONTROL
  ulm_map_t                    map_q;
  logic     [   MAP_WORDS-1:0] map_par;
  logic     [MAP_WORDS*32-1:0] map_flat;
  logic                        sender_start;
  logic                        sender_done;
  logic                        sender_cut_done;
  logic                        sender_busy;
  logic                        sender_fault;
  logic                        sender_fault_parity;
  logic                        sender_fault_q;
  logic                        send_fault;
  logic                        send_abort;
  logic                        cut_free;
  logic                        cut_skip;
  logic                        sent_whole;

  // A sender fault, an illegal send state or a send slot in the wrong state cut the record.
  assign send_fault = ((send_state != SEND_IDLE) && (send_state != SEND_MAP) &&
                       (send_state != SEND_RUN) && (send_state != SEND_CUT)) ||
      ((send_state == SEND_MAP) && !is_ready[send_slot]) ||
      ((send_state == SEND_RUN) && (!is_send[send_slot] || sender_fault));
  assign send_abort = send_fault || (send_state == SEND_CUT);
  assign cut_free = (send_state == SEND_CUT) && !sender_busy;
  assign cut_skip = cut_free && !sent_whole && !(is_fill[send_slot] || is_correct[send_slot] ||
                                                 slot_free[send_slot]);

  // A fault raised while the CRC word waits on the stream lets the record finish whole.
  always_ff @(posedge clk) begin
    if (!rst_n || (send_state != SEND_CUT)) sent_whole <= 1'b0;
    else if (sender_done && !sender_cut_done) sent_whole <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_state   <= SEND_IDLE;
      sender_start <= 1'b0;
      map.req      <= 1'b0;
      map.tag      <= '0;
    end else begin
      sender_start <= 1'b0;
      map.req      <= 1'b0;
      if (send_fault) begin
        send_state <= SEND_CUT;
      end else begin
        unique case (send_state)
          SEND_IDLE: begin
            if (!ctx.soft_reset && is_ready[oldest]) begin
              send_state <= SEND_MAP;
              map.req    <= 1'b1;
              map.tag    <= control.tag[oldest];
            end
          end
          SEND_MAP: begin
            if (ctx.soft_reset) begin
              send_state <= SEND_IDLE;
            end else if (map.ack) begin
              send_state   <= SEND_RUN;
              sender_start <= 1'b1;
            end
          end
          SEND_RUN: begin
            if (sender_done) send_state <= SEND_IDLE;
          end
          default: begin
            if (!sender_busy) send_state <= SEND_IDLE;
          end
        endcase
      end
    end
  end

  assign map_flat = map_q[MAP_WORDS*32-1:0];

  always_ff @(posedge clk) begin
    if ((send_state == SEND_MAP) && map.ack && !send_fault) begin
      map_q <= map.map;
      for (int w = 0; w < MAP_WORDS; w++) map_par[w] <= ^map.map[32*w+:32];
    end
  end

  // CONTROL UPDATE
  always_comb begin
    control_next = control;
    if (claim_ok) begin
      control_next.tag[fill.free_slot] = fill.claim_tag;
      control_next.fill_slot = fill.free_slot;
      control_next.first_slot = slot_free[~fill.free_slot] ? fill.free_slot : ~fill.free_slot;
    end
    if (job_launch) begin
      control_next.job_active = 1'b1;
      control_next.job_slot   = job_next;
    end else if (ctx.soft_reset || rcv.reinit || job.done) begin
      control_next.job_active = 1'b0;
    end
    if ((send_state == SEND_IDLE) && !send_fault && !ctx.soft_reset && is_ready[oldest]) begin
      control_next.send_slot = oldest;
    end
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (ctx.soft_reset) begin
        if (!is_send[s] || sender_done) control_next.held[s] = 1'b0;
      end else if (claim_ok && (fill.free_slot == SLOT_W'(s))) begin
        control_next.held[s] = 1'b1;
      end else if ((rcv.reinit && drop[s]) || ((send_slot == SLOT_W'(s)) && (cut_free ||
                   ((send_state == SEND_RUN) && sender_done && !send_fault)))) begin
        control_next.held[s] = 1'b0;
      end
    end
  end

  // SLOT LIFE CYCLE
  logic [SKIP_W+1:0] skip_sum;
  logic [SKIP_W-1:0] skip_next;

  // A dropped or cut nibble gives back the skip count of its header, which the sink never sees.
  always_comb begin
    skip_sum = (SKIP_W + 2)'(skip_count) + (SKIP_W + 2)'(fill.claim && !fill.avail);
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (rcv.reinit && drop[s] && control.held[s]) begin
        skip_sum = skip_sum + (SKIP_W + 2)'(slot_skip[s]) + 1'b1;
      end
    end
    if (cut_skip && control.held[send_slot]) begin
      skip_sum = skip_sum + (SKIP_W + 2)'(slot_skip[send_slot]) + 1'b1;
    end
    skip_next = (skip_sum > (SKIP_W + 2)'({SKIP_W{1'b1}})) ? '1 : skip_sum[SKIP_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_state <= {NUM_REC_SLOTS{SLOT_FREE}};
      skip_count <= '0;
      skip_par   <= 1'b0;
    end else if (ctx.soft_reset) begin
      // The record being sent completes; everything else is dropped.
      for (int s = 0; s < NUM_REC_SLOTS; s++) begin
        if (!is_send[s]) slot_state[s] <= SLOT_FREE;
        if (is_send[s] && sender_done) slot_state[s] <= SLOT_FREE;
      end
      skip_count <= '0;
      skip_par   <= 1'b0;
    end else begin
      if (claim_ok) begin
        skip_count <= '0;
        skip_par   <= 1'b0;
      end else begin
        skip_count <= skip_next;
        skip_par   <= ^{skip_next, skip_par, skip_count};
      end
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
  // Each slot has one owner by state, so the three clients never meet on one RAM.
  logic   [NUM_REC_SLOTS-1:0]                  ram_req;
  logic   [NUM_REC_SLOTS-1:0]                  ram_we;
  logic   [NUM_REC_SLOTS-1:0][     ADDR_W-1:0] ram_addr;
  logic   [NUM_REC_SLOTS-1:0][SLOT_DATA_W-1:0] ram_wdata;
  owner_e [NUM_REC_SLOTS-1:0]                  ram_owner;
  logic   [NUM_REC_SLOTS-1:0]                  ram_rvalid;
  logic   [NUM_REC_SLOTS-1:0][SLOT_DATA_W-1:0] ram_rdata;
  logic   [NUM_REC_SLOTS-1:0]                  ram_rsbe;
  logic   [NUM_REC_SLOTS-1:0]                  ram_rdbe;
  owner_e [NUM_REC_SLOTS-1:0]                  ram_rowner;
  logic   [NUM_REC_SLOTS-1:0]                  ram_fail;
  logic                                        send_rd_req;
  logic   [       ADDR_W-1:0]                  send_rd_addr;

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      ram_req[s]   = 1'b0;
      ram_we[s]    = 1'b0;
      ram_addr[s]  = '0;
      ram_wdata[s] = '0;
      ram_owner[s] = OWNER_MU;
      unique case (slot_state[s])
        SLOT_FILL: begin
          ram_req[s]   = slot_mu.req && (slot_mu.slot == SLOT_W'(s));
          ram_we[s]    = slot_mu.we;
          ram_addr[s]  = slot_mu.addr[ADDR_W-1:0];
          ram_wdata[s] = slot_mu.wdata;
        end
        SLOT_CORRECT: begin
          ram_req[s]   = slot_ag.req && (slot_ag.slot == SLOT_W'(s));
          ram_we[s]    = slot_ag.we;
          ram_addr[s]  = slot_ag.addr[ADDR_W-1:0];
          ram_wdata[s] = slot_ag.wdata;
          ram_owner[s] = OWNER_AG;
        end
        SLOT_SEND: begin
          ram_req[s]   = send_rd_req && (send_slot == SLOT_W'(s));
          ram_addr[s]  = send_rd_addr;
          ram_owner[s] = OWNER_SEND;
        end
        default: ;
      endcase
    end
  end

  for (genvar s = 0; s < NUM_REC_SLOTS; s++) begin : g_slot
    logic [1:0] rowner;

    ulm_fmt_slot_ram #(
        .OWNER_W(2)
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
        .rsbe     (ram_rsbe[s]),
        .rdbe     (ram_rdbe[s]),
        .rowner   (rowner),
        .bist     (bist.cmd),
        .bist_fail(ram_fail[s])
    );

    assign ram_rowner[s] = owner_e'(rowner);
  end

  assign bist.fail = ram_fail;

  // UNTRUSTED BITMAP
  // The mu unit writes the bunches in order, so its write of bit 0 starts the word afresh. The
  // afterglow can only add untrusted bunches, so its flag is ORed in. Each word keeps a parity bit.
  logic [31:0] untrusted_bits[NUM_REC_SLOTS][UNTRUSTED_WORDS];
  logic        untrusted_par [NUM_REC_SLOTS][UNTRUSTED_WORDS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      logic [ADDR_W-6:0] word_idx;
      logic [       4:0] bit_idx;
      logic              old_bit;
      word_idx = ram_addr[s][ADDR_W-1:5];
      bit_idx  = ram_addr[s][4:0];
      old_bit  = untrusted_bits[s][word_idx][bit_idx];
      if (ram_req[s] && ram_we[s]) begin
        if (ram_owner[s] == OWNER_MU) begin
          if (bit_idx == '0) begin
            untrusted_bits[s][word_idx] <= {31'b0, slot_mu.wflag};
            untrusted_par[s][word_idx]  <= slot_mu.wflag;
          end else begin
            untrusted_bits[s][word_idx][bit_idx] <= slot_mu.wflag;
            untrusted_par[s][word_idx] <= untrusted_par[s][word_idx] ^ old_bit ^ slot_mu.wflag;
          end
        end else if (slot_ag.wflag && !old_bit) begin
          untrusted_bits[s][word_idx][bit_idx] <= 1'b1;
          untrusted_par[s][word_idx]           <= !untrusted_par[s][word_idx];
        end
      end
    end
  end

  // READ RETURN
  logic                   send_rd_valid;
  logic [SLOT_DATA_W-1:0] send_rd_data;
  logic                   send_rd_sbe;
  logic                   send_rd_dbe;

  always_comb begin
    slot_mu.rvalid = 1'b0;
    slot_mu.rdata  = '0;
    slot_mu.rsbe   = 1'b0;
    slot_mu.rdbe   = 1'b0;
    slot_ag.rvalid = 1'b0;
    slot_ag.rdata  = '0;
    slot_ag.rsbe   = 1'b0;
    slot_ag.rdbe   = 1'b0;
    send_rd_valid  = 1'b0;
    send_rd_data   = '0;
    send_rd_sbe    = 1'b0;
    send_rd_dbe    = 1'b0;
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (ram_rvalid[s]) begin
        unique case (ram_rowner[s])
          OWNER_MU: begin
            slot_mu.rvalid = 1'b1;
            slot_mu.rdata  = ram_rdata[s];
            slot_mu.rsbe   = ram_rsbe[s];
            slot_mu.rdbe   = ram_rdbe[s];
          end
          OWNER_AG: begin
            slot_ag.rvalid = 1'b1;
            slot_ag.rdata  = ram_rdata[s];
            slot_ag.rsbe   = ram_rsbe[s];
            slot_ag.rdbe   = ram_rdbe[s];
          end
          default: begin
            send_rd_valid = 1'b1;
            send_rd_data  = ram_rdata[s];
            send_rd_sbe   = ram_rsbe[s];
            send_rd_dbe   = ram_rdbe[s];
          end
        endcase
      end
    end
  end

  // RECORD SENDER
  logic [REC_HDR_WORDS-1:0][31:0] header;
  logic [      BUNCH_W-6:0]       untrusted_idx;
  logic [              5:0]       integral_idx;
  logic [             31:0]       untrusted_stored;
  logic                           untrusted_stored_par;
  logic                           untrusted_bad;
  logic [             31:0]       untrusted_word;
  logic                           untrusted_fetch;
  logic [             31:0]       integral_stored;
  logic                           integral_bad;
  logic [             31:0]       integral_word;
  logic                           integral_fetch;
  logic                           header_bad;
  logic                           header_flag;

  always_comb begin
    header[REC_FORMAT] = {REC_MAGIC, REC_VERSION, 3'b0, chip_id, 12'b0};
    header[REC_NIBBLE] = map_q.nibble;
    header[REC_FIRST_ORB] = map_q.first_orbit;
    header[REC_GEOMETRY] = {
      slot_k[send_slot], 4'b0, slot_nsize[send_slot], 3'b0, slot_len[send_slot]
    };
    header[REC_VALID_MASK] = slot_mask[send_slot];
    header[REC_SKIP] = slot_skip[send_slot];
    header[REC_PEDESTAL] = 32'(signed'(slot_pedestal[send_slot]));
    for (int w = 0; w < REC_MAP_WORDS; w++) begin
      header[REC_MAP+w] = map_flat[(REC_MAP_WORDS-w)*32-1-:32];
    end
  end

  // HEADER PARITY
  // The fields are checked in every cycle of the record, so an upset while sending is seen too.
  always_comb begin
    header_bad = (^{slot_skip[send_slot], skip_field_par[send_slot]} != 1'b0) ||
        (^{slot_len[send_slot], slot_nsize[send_slot], slot_k[send_slot], geometry_par[send_slot]}
         != 1'b0) || (^{slot_mask[send_slot], mask_par[send_slot]} != 1'b0) ||
        (^{slot_pedestal[send_slot], pedestal_par[send_slot]} != 1'b0);
    for (int w = 0; w < MAP_WORDS; w++) begin
      if (^{map_flat[32*w+:32], map_par[w]} != 1'b0) header_bad = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sender_start) header_flag <= 1'b0;
    else if ((send_state == SEND_RUN) && header_bad) header_flag <= 1'b1;
  end

  // A bitmap word with bad parity goes out as all ones, so its bunches are marked untrusted.
  always_comb begin
    untrusted_stored     = '0;
    untrusted_stored_par = 1'b0;
    for (int w = 0; w < UNTRUSTED_WORDS; w++) begin
      if (untrusted_idx == (BUNCH_W - 5)'(w)) begin
        untrusted_stored     = untrusted_bits[send_slot][w];
        untrusted_stored_par = untrusted_par[send_slot][w];
      end
    end
    untrusted_bad  = ^{untrusted_stored, untrusted_stored_par} != 1'b0;
    untrusted_word = untrusted_bad ? '1 : untrusted_stored;
  end

  assign integral_stored = slot_integral[send_slot][integral_idx];
  assign integral_bad    = ^{integral_stored, integral_par[send_slot][integral_idx]} != 1'b0;
  assign integral_word   = integral_bad ? INT_POISON : integral_stored;

  ulm_fmt_sender u_sender (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (sender_start),
      .abort          (send_abort),
      .header_parity  (header_flag),
      .orbit_len      (slot_len[send_slot]),
      .pedestal       (slot_pedestal[send_slot]),
      .header         (header),
      .rd_req         (send_rd_req),
      .rd_addr        (send_rd_addr),
      .rd_valid       (send_rd_valid),
      .rd_data        (send_rd_data),
      .rd_sbe         (send_rd_sbe),
      .rd_dbe         (send_rd_dbe),
      .untrusted_idx  (untrusted_idx),
      .untrusted_word (untrusted_word),
      .untrusted_fetch(untrusted_fetch),
      .integral_idx   (integral_idx),
      .integral_word  (integral_word),
      .integral_bad   (integral_bad),
      .integral_fetch (integral_fetch),
      .busy           (sender_busy),
      .done           (sender_done),
      .fault          (sender_fault),
      .fault_parity   (sender_fault_parity),
      .cut_done       (sender_cut_done),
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
  // Parity failures of fetched words leave at once, at most one per cycle. The rarer header and
  // sender events wait in pending flags. Processing faults go to the error manager through rcv.
  logic              header_pending;
  logic              sender_pending;
  logic              sender_pending_parity;
  logic              header_flag_q;
  logic [NTAG_W-1:0] send_tag;

  assign send_tag = control.tag[send_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_flag_q         <= 1'b0;
      sender_fault_q        <= 1'b0;
      header_pending        <= 1'b0;
      sender_pending        <= 1'b0;
      sender_pending_parity <= 1'b0;
      err.valid             <= 1'b0;
      err.ev                <= '0;
    end else begin
      header_flag_q  <= header_flag;
      sender_fault_q <= send_fault || sender_fault;
      if (header_flag && !header_flag_q) header_pending <= 1'b1;
      if ((send_fault || sender_fault) && !sender_fault_q) begin
        sender_pending <= 1'b1;
        sender_pending_parity <= sender_fault_parity && (send_state == SEND_RUN) &&
            is_send[send_slot];
      end
      err.valid <= 1'b0;
      err.ev    <= '0;
      if (integral_fetch && integral_bad) begin
        err.valid <= 1'b1;
        err.ev <= '{
            code: EV_PARITY,
            tag: send_tag,
            a: {UNIT_FMT, FIELD_INTEGRAL, 24'(integral_idx)},
            b: 32'd0
        };
      end else if (untrusted_fetch && untrusted_bad) begin
        err.valid <= 1'b1;
        err.ev <= '{
            code: EV_PARITY,
            tag: send_tag,
            a: {UNIT_FMT, FIELD_UNTRUSTED, 24'(untrusted_idx)},
            b: 32'd0
        };
      end else if (header_pending) begin
        header_pending <= 1'b0;
        err.valid <= 1'b1;
        err.ev <= '{
            code: EV_PARITY,
            tag: send_tag,
            a: {UNIT_FMT, FIELD_HEADER, 24'(send_slot)},
            b: 32'd0
        };
      end else if (sender_pending) begin
        sender_pending <= 1'b0;
        err.valid      <= 1'b1;
        if (sender_pending_parity) begin
          err.ev <= '{
              code: EV_PARITY,
              tag: send_tag,
              a: {UNIT_FMT, FIELD_SENDER, 24'(send_slot)},
              b: 32'd0
          };
        end else begin
          err.ev <= '{code: EV_ILLEGAL, tag: send_tag, a: 32'(UNIT_FMT), b: 32'd0};
        end
      end
    end
  end

endmodule
