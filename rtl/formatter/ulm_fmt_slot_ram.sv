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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_ce <= 1'b0;
      access_we <= 1'b0;
    end else begin
      access_ce <= req;
      access_we <= req && we;
    end
  end

  always_ff @(posedge clk) begin
    if (req) begin
      access_addr  <= addr;
      access_data  <= wdata;
      access_check <= wcheck;
      access_owner <= owner;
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
  logic [    OWNER_W-1:0] read_owner;
  logic [SLOT_DATA_W-1:0] decoded;
  logic                   decoded_sbe;
  logic                   decoded_dbe;

  ulm_secded_dec #(
      .DATA_W (SLOT_DATA_W),
      .CHECK_W(SLOT_CHECK_W)
  ) u_dec (
      .data    (ram_rdata[SLOT_DATA_W-1:0]),
      .check   (ram_rdata[SLOT_WORD_W-1:SLOT_DATA_W]),
      .data_out(decoded),
      .sbe     (decoded_sbe),
      .dbe     (decoded_dbe)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      rvalid       <= 1'b0;
      rsbe         <= 1'b0;
      rdbe         <= 1'b0;
    end else begin
      read_pending <= access_ce && !access_we;
      rvalid       <= read_pending;
      rsbe         <= read_pending && decoded_sbe;
      rdbe         <= read_pending && decoded_dbe;
    end
  end

  always_ff @(posedge clk) begin
    if (access_ce && !access_we) begin
      read_owner <= access_owner;
    end
    if (read_pending) begin
      rdata  <= decoded;
      rcheck <= ram_rdata[SLOT_WORD_W-1:SLOT_DATA_W];
      rowner <= read_owner;
    end
  end

endmodule
