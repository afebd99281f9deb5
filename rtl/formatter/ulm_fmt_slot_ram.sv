// One record slot's bunch words with SECDED and a fixed three-cycle read.
module ulm_fmt_slot_ram #(
    parameter int OWNER_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic we,
    input logic [$clog2(ulm_pkg::NUM_SLOTS)-1:0] addr,
    input logic [ulm_pkg::SLOT_DATA_W-1:0] wdata,
    input logic [OWNER_W-1:0] owner,  // client that issued the request
    output logic rvalid,
    output logic [ulm_pkg::SLOT_DATA_W-1:0] rdata,
    output logic [ulm_pkg::SLOT_CHECK_W-1:0] rcheck,  // check bits as stored
    output logic rsbe,
    output logic rdbe,
    output logic rdiffers,  // second data register disagrees
    output logic [OWNER_W-1:0] rowner,
    input ulm_pkg::ulm_bist_t bist,
    output logic bist_fail
);
  import ulm_pkg::*;

  localparam int ADDR_W = $clog2(NUM_SLOTS);

  // REQUEST REGISTER
  logic                    access_ce;
  logic                    access_we;
  logic [      ADDR_W-1:0] access_addr;
  logic [ SLOT_DATA_W-1:0] access_data;
  logic [SLOT_CHECK_W-1:0] access_check;
  logic [SLOT_CHECK_W-1:0] wcheck;
  logic [     OWNER_W-1:0] access_owner;

  ulm_secded_enc #(
      .DATA_W (SLOT_DATA_W),
      .CHECK_W(SLOT_CHECK_W)
  ) u_enc (
      .data (wdata),
      .check(wcheck)
  );

  // The request's control is triplicated, because a flipped enable or address bit would lose a write
  // or place it in another word with good check bits.
  typedef struct packed {
    logic               ce;
    logic               we;
    logic [ADDR_W-1:0]  addr;
    logic [OWNER_W-1:0] owner;
  } access_t;

  access_t access;
  access_t access_next;
  // An outvoted copy is rewritten in the next cycle and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    access_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    access_next    = access;
    access_next.ce = req;
    access_next.we = req && we;
    if (req) begin
      access_next.addr  = addr;
      access_next.owner = owner;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(access_t))
  ) u_access (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (access_next),
      .q       (access),
      .mismatch(access_mismatch)
  );

  assign access_ce    = access.ce;
  assign access_we    = access.we;
  assign access_addr  = access.addr;
  assign access_owner = access.owner;

  always_ff @(posedge clk) begin
    if (req) begin
      access_data  <= wdata;
      access_check <= wcheck;
    end
  end

  // SLOT RAM
  logic [SLOT_WORD_W-1:0] ram_rdata;

  ulm_sram_sp #(
      .WORDS(NUM_SLOTS),
      .BITS (SLOT_WORD_W)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (access_ce),
      .we       (access_we),
      .addr     (access_addr),
      .wdata    ({access_check, access_data}),
      .rdata    (ram_rdata),
      .bist     (bist),
      .bist_fail(bist_fail)
  );

  // READ RETURN
  logic                   read_pending;
  logic [SLOT_DATA_W-1:0] decoded;
  logic                   decoded_sbe;
  logic                   decoded_dbe;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   decoded_data_fix;  // the slot words keep no parity of their own
  /* verilator lint_on UNUSEDSIGNAL */

  ulm_secded_dec #(
      .DATA_W (SLOT_DATA_W),
      .CHECK_W(SLOT_CHECK_W)
  ) u_dec (
      .data    (ram_rdata[SLOT_DATA_W-1:0]),
      .check   (ram_rdata[SLOT_WORD_W-1:SLOT_DATA_W]),
      .data_out(decoded),
      .sbe     (decoded_sbe),
      .data_fix(decoded_data_fix),
      .dbe     (decoded_dbe)
  );

  // Valid and owner of a read are triplicated, so a read is never lost, repeated or given to another
  // client. The data has a second register, compared in the cycle of the return.
  typedef struct packed {
    logic               pending;
    logic               valid;
    logic [OWNER_W-1:0] pending_owner;
    logic [OWNER_W-1:0] owner;
  } read_t;

  read_t read;
  read_t read_next;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  read_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    read_next         = read;
    read_next.pending = access_ce && !access_we;
    read_next.valid   = read.pending;
    if (access_ce && !access_we) read_next.pending_owner = access_owner;
    if (read.pending) read_next.owner = read.pending_owner;
  end

  ulm_tmr_reg #(
      .WIDTH($bits(read_t))
  ) u_read (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (read_next),
      .q       (read),
      .mismatch(read_mismatch)
  );

  assign read_pending = read.pending;
  assign rvalid       = read.valid;
  assign rowner       = read.owner;

  // READ DATA
  logic [SLOT_DATA_W-1:0] rdata_copy;
  logic                   rdata_differs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsbe <= 1'b0;
      rdbe <= 1'b0;
    end else begin
      rsbe <= read_pending && decoded_sbe;
      rdbe <= read_pending && decoded_dbe;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      rdata  <= decoded;
      rcheck <= ram_rdata[SLOT_WORD_W-1:SLOT_DATA_W];
    end
  end

  ulm_fmt_copy_reg #(
      .WIDTH(SLOT_DATA_W)
  ) u_rdata_copy (
      .clk  (clk),
      .clear(!rst_n),
      .load (read_pending),
      .d    (decoded),
      .q    (rdata_copy)
  );

  assign rdata_differs = rdata != rdata_copy;
  assign rdiffers      = rvalid && rdata_differs;

endmodule
