// Coefficient store in three voted copies, cleared after reset, with fair client reads and a scrubber.
module ulm_coef_store
  import ulm_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               reg_we,     // register write, all copies
    input  logic                               reg_re,     // register read
    input  logic             [COEF_ADDR_W-1:0] reg_addr,
    input  logic             [ REG_DATA_W-1:0] reg_wdata,
    output logic             [ REG_DATA_W-1:0] reg_rdata,  // voted word two cycles after reg_re
    output logic                               repair,     // pulse, scrubber rewrote a word
    output logic                               clearing,   // clear after reset running
           ulm_coef_if.store                   coef_mu,
           ulm_coef_if.store                   coef_ag,
           ulm_bist_if.ram                     bist
);

  localparam int NUM_COPIES = 3;

  typedef enum logic [1:0] {
    OWNER_REG   = 2'd0,
    OWNER_MU    = 2'd1,
    OWNER_AG    = 2'd2,
    OWNER_SCRUB = 2'd3
  } owner_e;

  typedef enum logic [1:0] {
    SCRUB_READ  = 2'd0,
    SCRUB_WAIT  = 2'd1,
    SCRUB_WRITE = 2'd2
  } scrub_e;

  logic test_active;

  // CLEAR AFTER RESET
  // The copies power up with any contents, so every word is written with 0 before the scrubber or a
  // client reads one. The sweep state is triplicated with refresh, because a flip that ended the sweep
  // early would leave a word that outvotes a later write.
  typedef struct packed {
    logic                   active;
    logic [COEF_ADDR_W-1:0] addr;
  } clear_t;

  localparam logic [COEF_ADDR_W-1:0] LAST_WORD = COEF_ADDR_W'(COEF_WORDS - 1);
  localparam clear_t CLEAR_START = '{active: 1'b1, addr: '0};

  clear_t clear_q;
  clear_t clear_next;

  always_comb begin
    clear_next = clear_q;
    if (clear_q.active) begin
      if (clear_q.addr >= LAST_WORD) clear_next = '{active: 1'b0, addr: '0};
      else clear_next.addr = clear_q.addr + COEF_ADDR_W'(1);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(clear_t)),
      .RESET(CLEAR_START)
  ) u_clear (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (clear_next),
      .q       (clear_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign clearing = clear_q.active;

  // PORT SCHEDULE
  logic                     ram_ce;
  logic                     ram_we;
  logic   [COEF_ADDR_W-1:0] ram_addr;
  logic   [ REG_DATA_W-1:0] ram_wdata;
  logic                     issue_read;
  owner_e                   issue_owner;

  logic                     mu_busy;
  logic                     ag_busy;
  logic                     mu_ready;
  logic                     ag_ready;
  logic                     grant_mu;
  logic                     grant_ag;
  logic                     last_ag;  // round robin: the last client grant went to ag

  scrub_e                   scrub_state;
  logic   [COEF_ADDR_W-1:0] scrub_addr;
  logic   [ REG_DATA_W-1:0] scrub_data;
  logic                     grant_scrub_read;
  logic                     grant_scrub_write;

  // A register access takes the port ahead of the clients, because the bus cannot wait. Template
  // writes arrive while the clients read, but a command frame lasts at least 32 crossings, so a
  // client read waits for at most one register access, one write-back and one read of the other
  // client. All three copies take a write in one cycle, so a read sees either the old or the new word.
  assign test_active = bist.cmd.active;
  assign mu_ready    = coef_mu.req && !mu_busy;
  assign ag_ready    = coef_ag.req && !ag_busy;

  always_comb begin
    ram_ce            = 1'b0;
    ram_we            = 1'b0;
    ram_addr          = reg_addr;
    ram_wdata         = reg_wdata;
    issue_read        = 1'b0;
    issue_owner       = OWNER_REG;
    grant_mu          = 1'b0;
    grant_ag          = 1'b0;
    grant_scrub_read  = 1'b0;
    grant_scrub_write = 1'b0;

    if (clearing) begin
      ram_ce     = 1'b1;
      ram_we     = 1'b1;
      ram_addr   = clear_q.addr;
      ram_wdata  = '0;
      issue_read = reg_re;
    end else if (reg_we || reg_re) begin
      ram_ce     = !test_active;
      ram_we     = reg_we;
      issue_read = reg_re;
    end else if (test_active) begin
      ram_ce = 1'b0;
    end else if (scrub_state == SCRUB_WRITE) begin
      ram_ce            = 1'b1;
      ram_we            = 1'b1;
      ram_addr          = scrub_addr;
      ram_wdata         = scrub_data;
      grant_scrub_write = 1'b1;
    end else if (mu_ready || ag_ready) begin
      grant_ag    = ag_ready && (!mu_ready || !last_ag);
      grant_mu    = !grant_ag;
      ram_ce      = 1'b1;
      ram_addr    = grant_ag ? coef_ag.addr : coef_mu.addr;
      issue_read  = 1'b1;
      issue_owner = grant_ag ? OWNER_AG : OWNER_MU;
    end else if (scrub_state == SCRUB_READ) begin
      ram_ce           = 1'b1;
      ram_addr         = scrub_addr;
      issue_read       = 1'b1;
      issue_owner      = OWNER_SCRUB;
      grant_scrub_read = 1'b1;
    end
  end

  // COPIES
  logic [REG_DATA_W-1:0] copy_rdata[NUM_COPIES];

  for (genvar i = 0; i < NUM_COPIES; i++) begin : g_copy
    ulm_sram_sp #(
        .WORDS(COEF_WORDS),
        .BITS (REG_DATA_W)
    ) u_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ce       (ram_ce),
        .we       (ram_we),
        .addr     (ram_addr),
        .wdata    (ram_wdata),
        .rdata    (copy_rdata[i]),
        .bist     (bist.cmd),
        .bist_fail(bist.fail[i])
    );
  end

  // READ PIPELINE
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    read_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    read_void;  // issued while the self-test or the clear owned the RAMs
  logic   [REG_DATA_W-1:0] voted;
  logic                    voted_mismatch;
  logic                    result_valid;
  owner_e                  result_owner;
  logic   [REG_DATA_W-1:0] result_data;
  logic                    result_disagree;

  ulm_vote3 #(
      .WIDTH(REG_DATA_W)
  ) u_vote (
      .a       (copy_rdata[0]),
      .b       (copy_rdata[1]),
      .c       (copy_rdata[2]),
      .y       (voted),
      .mismatch(voted_mismatch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_data     <= '0;
      result_disagree <= 1'b0;
    end else begin
      result_data     <= read_void ? '0 : voted;
      result_disagree <= !read_void && voted_mismatch;
    end
  end

  assign reg_rdata = result_data;

  // CLIENT HANDSHAKE
  logic ack_mu;
  logic ack_ag;

  assign ack_mu           = result_valid && (result_owner == OWNER_MU);
  assign ack_ag           = result_valid && (result_owner == OWNER_AG);
  assign coef_mu.ack      = ack_mu;
  assign coef_mu.rdata    = result_data;
  assign coef_mu.disagree = result_disagree;
  assign coef_ag.ack      = ack_ag;
  assign coef_ag.rdata    = result_data;
  assign coef_ag.disagree = result_disagree;

  // The busy flags and the read pipeline's valid and owner bits are triplicated, because a flipped
  // busy flag or a read acknowledged to the wrong client would leave a client waiting for good.
  typedef struct packed {
    logic   mu_busy;
    logic   ag_busy;
    logic   last_ag;
    logic   read_valid;
    owner_e read_owner;
    logic   read_void;
    logic   result_valid;
    owner_e result_owner;
  } handshake_t;

  handshake_t handshake;
  handshake_t handshake_next;

  always_comb begin
    handshake_next              = handshake;
    handshake_next.read_valid   = issue_read;
    handshake_next.read_owner   = issue_owner;
    handshake_next.read_void    = test_active || clearing;
    handshake_next.result_valid = handshake.read_valid;
    handshake_next.result_owner = handshake.read_owner;
    if (grant_mu) handshake_next.mu_busy = 1'b1;
    else if (ack_mu) handshake_next.mu_busy = 1'b0;
    if (grant_ag) handshake_next.ag_busy = 1'b1;
    else if (ack_ag) handshake_next.ag_busy = 1'b0;
    if (grant_mu || grant_ag) handshake_next.last_ag = grant_ag;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(handshake_t))
  ) u_handshake (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (handshake_next),
      .q       (handshake),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign mu_busy      = handshake.mu_busy;
  assign ag_busy      = handshake.ag_busy;
  assign last_ag      = handshake.last_ag;
  assign read_valid   = handshake.read_valid;  // read by the bound checker
  assign read_void    = handshake.read_void;
  assign result_valid = handshake.result_valid;
  assign result_owner = handshake.result_owner;

  // SCRUBBER
  logic                   scrub_result;
  logic [COEF_ADDR_W-1:0] scrub_next_addr;

  assign scrub_result = result_valid && (result_owner == OWNER_SCRUB) && (scrub_state == SCRUB_WAIT);
  assign scrub_next_addr = (scrub_addr == COEF_ADDR_W'(COEF_WORDS - 1)) ? '0 :
      scrub_addr + COEF_ADDR_W'(1);

  // The scrubber writes all three copies at once, so a flipped state, address or data bit would put
  // a wrong word into every copy. Its state is triplicated with refresh for that reason.
  typedef struct packed {
    scrub_e                 state;
    logic [COEF_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0]  data;
    logic                   kill;
  } scrub_t;

  localparam scrub_t SCRUB_RESET = '{state: SCRUB_READ, default: '0};

  scrub_t scrub_q;
  scrub_t scrub_d;

  always_comb begin
    scrub_d = scrub_q;
    if (test_active || clearing) begin
      scrub_d.state = SCRUB_READ;
      scrub_d.kill  = 1'b0;
    end else begin
      // A register write to the word in flight cancels the write-back of the old voted value.
      if (reg_we && (reg_addr == scrub_q.addr) && (scrub_q.state != SCRUB_READ)) scrub_d.kill = 1'b1;

      unique case (scrub_q.state)
        SCRUB_READ: begin
          if (grant_scrub_read) scrub_d.state = SCRUB_WAIT;
        end
        SCRUB_WAIT: begin
          if (scrub_result) begin
            if (result_disagree && !scrub_q.kill && !(reg_we && (reg_addr == scrub_q.addr))) begin
              scrub_d.state = SCRUB_WRITE;
              scrub_d.data  = result_data;
            end else begin
              scrub_d.state = SCRUB_READ;
              scrub_d.addr  = scrub_next_addr;
              scrub_d.kill  = 1'b0;
            end
          end
        end
        SCRUB_WRITE: begin
          if (grant_scrub_write || scrub_q.kill || (reg_we && (reg_addr == scrub_q.addr))) begin
            scrub_d.state = SCRUB_READ;
            scrub_d.addr  = scrub_next_addr;
            scrub_d.kill  = 1'b0;
          end
        end
        default: scrub_d.state = SCRUB_READ;
      endcase
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ulm_tmr_reg #(
      .WIDTH($bits(scrub_t)),
      .RESET(SCRUB_RESET)
  ) u_scrub (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (scrub_d),
      .q       (scrub_q),
      .mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign scrub_state = scrub_q.state;
  assign scrub_addr  = scrub_q.addr;
  assign scrub_data  = scrub_q.data;

  assign repair = grant_scrub_write;

endmodule
