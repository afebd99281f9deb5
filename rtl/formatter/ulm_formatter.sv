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

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_CORRECT,
    SLOT_READY,
    SLOT_SEND
  } slot_state_e;

  typedef enum logic [1:0] {
    OWNER_MU,
    OWNER_AG,
    OWNER_SEND
  } owner_e;

  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_MAP,
    SEND_RUN
  } send_state_e;

  // SLOT STATE
  slot_state_e [NUM_REC_SLOTS-1:0] slot_state;
  logic        [NUM_REC_SLOTS-1:0] slot_free;
  logic        [       SLOT_W-1:0] first_slot;  // the slot claimed earlier while both are in use
  logic        [       SLOT_W-1:0] oldest;
  logic        [       SLOT_W-1:0] fill_slot;  // slot of the last successful claim
  logic        [       SKIP_W-1:0] skip_count;
  logic                            claim_ok;

  always_comb begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) slot_free[s] = slot_state[s] == SLOT_FREE;
  end

  assign fill.avail     = slot_free != '0;
  assign fill.free_slot = slot_free[0] ? SLOT_W'(0) : SLOT_W'(1);
  assign oldest         = slot_free[first_slot] ? ~first_slot : first_slot;
  assign claim_ok       = fill.claim && fill.avail && !ctx.soft_reset;

  // SLOT HEADER FIELDS
  logic [NUM_REC_SLOTS-1:0][    NTAG_W-1:0] slot_tag;
  logic [NUM_REC_SLOTS-1:0][    SKIP_W-1:0] slot_skip;
  logic [NUM_REC_SLOTS-1:0][     LEN_W-1:0] slot_len;
  logic [NUM_REC_SLOTS-1:0][   NSIZE_W-1:0] slot_nsize;
  logic [NUM_REC_SLOTS-1:0][       K_W-1:0] slot_k;
  logic [NUM_REC_SLOTS-1:0][NUM_GROUPS-1:0] slot_mask;
  logic [NUM_REC_SLOTS-1:0][     MUC_W-1:0] slot_pedestal;
  logic [        INT_W-1:0]                 slot_integral [NUM_REC_SLOTS] [NUM_INTEGRALS];
  logic [    NUM_SLOTS-1:0]                 slot_untrusted[NUM_REC_SLOTS];

  always_ff @(posedge clk) begin
    if (claim_ok) begin
      slot_tag[fill.free_slot]   <= fill.claim_tag;
      slot_skip[fill.free_slot]  <= skip_count;
      slot_len[fill.free_slot]   <= cfg.cfg.orbit_len;
      slot_nsize[fill.free_slot] <= cfg.cfg.nibble_size;
      slot_k[fill.free_slot]     <= cfg.cfg.afterglow_k;
    end
    if (fill.done && (slot_state[fill.done_slot] == SLOT_FILL)) begin
      slot_mask[fill.done_slot] <= fill.done_mask;
    end
    if (fill.int_wr && (slot_state[fill_slot] == SLOT_FILL)) begin
      slot_integral[fill_slot][fill.int_idx] <= fill.int_data;
    end
  end

  // JOB HAND-OFF
  logic              job_active;
  logic [SLOT_W-1:0] job_slot;
  logic              job_waiting;
  logic [SLOT_W-1:0] job_next;

  always_comb begin
    job_waiting = 1'b0;
    job_next    = oldest;
    if (slot_state[oldest] == SLOT_CORRECT) begin
      job_waiting = 1'b1;
    end else if (slot_state[~oldest] == SLOT_CORRECT) begin
      job_waiting = 1'b1;
      job_next    = ~oldest;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      job_slot   <= '0;
      job.start  <= 1'b0;
      job.slot   <= '0;
      job.tag    <= '0;
    end else begin
      job.start <= 1'b0;
      if (ctx.soft_reset) begin
        job_active <= 1'b0;
      end else if (job_active) begin
        if (job.done) job_active <= 1'b0;
      end else if (job_waiting && !job.busy) begin
        job_active <= 1'b1;
        job_slot   <= job_next;
        job.start  <= 1'b1;
        job.slot   <= job_next;
        job.tag    <= slot_tag[job_next];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_active && job.done) slot_pedestal[job_slot] <= job.pedestal;
  end

  // MAP REQUEST AND SEND CONTROL
  send_state_e              send_state;
  logic        [SLOT_W-1:0] send_slot;
  ulm_map_t                 map_q;
  logic                     sender_start;
  logic                     sender_done;
  logic                     sender_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_state   <= SEND_IDLE;
      send_slot    <= '0;
      sender_start <= 1'b0;
      map.req      <= 1'b0;
      map.tag      <= '0;
    end else begin
      sender_start <= 1'b0;
      map.req      <= 1'b0;
      unique case (send_state)
        SEND_IDLE: begin
          if (!ctx.soft_reset && (slot_state[oldest] == SLOT_READY)) begin
            send_state <= SEND_MAP;
            send_slot  <= oldest;
            map.req    <= 1'b1;
            map.tag    <= slot_tag[oldest];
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
        default: begin
          if (sender_done) send_state <= SEND_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((send_state == SEND_MAP) && map.ack) map_q <= map.map;
  end

  // SLOT LIFE CYCLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_state <= {NUM_REC_SLOTS{SLOT_FREE}};
      first_slot <= '0;
      fill_slot  <= '0;
      skip_count <= '0;
    end else if (ctx.soft_reset) begin
      // The record being sent completes; everything else is dropped.
      for (int s = 0; s < NUM_REC_SLOTS; s++) begin
        if (slot_state[s] != SLOT_SEND) slot_state[s] <= SLOT_FREE;
        if ((slot_state[s] == SLOT_SEND) && sender_done) slot_state[s] <= SLOT_FREE;
      end
      skip_count <= '0;
    end else begin
      if (fill.claim && !fill.avail && (skip_count != '1)) skip_count <= skip_count + 1'b1;
      if (claim_ok) begin
        slot_state[fill.free_slot] <= SLOT_FILL;
        fill_slot                  <= fill.free_slot;
        skip_count                 <= '0;
        first_slot                 <= slot_free[~fill.free_slot] ? fill.free_slot : ~fill.free_slot;
      end
      if (fill.done && (slot_state[fill.done_slot] == SLOT_FILL)) begin
        slot_state[fill.done_slot] <= SLOT_CORRECT;
      end
      if (job_active && job.done && (slot_state[job_slot] == SLOT_CORRECT)) begin
        slot_state[job_slot] <= SLOT_READY;
      end
      if ((send_state == SEND_MAP) && map.ack) slot_state[send_slot] <= SLOT_SEND;
      if ((send_state == SEND_RUN) && sender_done) slot_state[send_slot] <= SLOT_FREE;
    end
  end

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
  // The afterglow can only add untrusted bunches, so its flag is ORed into the bitmap.
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if (ram_req[s] && ram_we[s]) begin
        if (ram_owner[s] == OWNER_MU) begin
          slot_untrusted[s][ram_addr[s]] <= slot_mu.wflag;
        end else if (slot_ag.wflag) begin
          slot_untrusted[s][ram_addr[s]] <= 1'b1;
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
  logic [   REC_HDR_WORDS-1:0][31:0] header;
  logic [         BUNCH_W-6:0]       untrusted_idx;
  logic [                 5:0]       integral_idx;
  logic [                31:0]       untrusted_word;
  logic [                31:0]       integral_word;
  logic [REC_MAP_WORDS*32-1:0]       map_words;

  assign map_words = map_q[REC_MAP_WORDS*32-1:0];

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
      header[REC_MAP+w] = map_words[(REC_MAP_WORDS-w)*32-1-:32];
    end
  end

  always_comb begin
    logic [UNTRUSTED_WORDS*32-1:0] padded;
    padded = (UNTRUSTED_WORDS * 32)'(slot_untrusted[send_slot]);
    untrusted_word = '0;
    for (int w = 0; w < UNTRUSTED_WORDS; w++) begin
      if (untrusted_idx == (BUNCH_W - 5)'(w)) untrusted_word = padded[32*w+:32];
    end
  end

  assign integral_word = slot_integral[send_slot][integral_idx];

  ulm_fmt_sender u_sender (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (sender_start),
      .orbit_len     (slot_len[send_slot]),
      .pedestal      (slot_pedestal[send_slot]),
      .header        (header),
      .rd_req        (send_rd_req),
      .rd_addr       (send_rd_addr),
      .rd_valid      (send_rd_valid),
      .rd_data       (send_rd_data),
      .rd_sbe        (send_rd_sbe),
      .rd_dbe        (send_rd_dbe),
      .untrusted_idx (untrusted_idx),
      .untrusted_word(untrusted_word),
      .integral_idx  (integral_idx),
      .integral_word (integral_word),
      .busy          (sender_busy),
      .done          (sender_done),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast)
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

  // Slot errors seen while sending go to the trailer, and the readers report their own.
  assign err.valid = 1'b0;
  assign err.ev    = '0;

endmodule
