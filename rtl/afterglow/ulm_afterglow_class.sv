// Class RAM of the afterglow unit, with its SECDED code and the tag of the nibble that wrote it.
module ulm_afterglow_class
  import ulm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,        // soft reset or reinit
           ulm_cls_if.ag           cls,
           ulm_bist_if.ram         bist,
    input  logic                   read,         // the step's read, lost to a write in the same cycle
    input  logic [    BUNCH_W-1:0] read_bunch,
    output logic                   collision,    // read and write in one cycle
    output logic                   rvalid,       // decoded word of the read two cycles before
    output ulm_cls_t               rdata,
    output logic                   rsbe,
    output logic                   rdbe,
    output logic [     NTAG_W-1:0] writer_tag
);

  localparam int ADDR_W = $clog2(NUM_SLOTS);

  typedef struct packed {
    logic we;
    logic [BUNCH_W-1:0] bunch;
  } write_control_t;

  write_control_t write_next;
  write_control_t write_q;
  logic [CLS_CHECK_W-1:0] write_check;
  logic [CLS_WORD_W-1:0] write_word_q;
  logic [CLS_WORD_W-1:0] ram_rdata;
  logic [CLS_WORD_W-1:0] raw_q;
  logic [1:0] read_track_q;
  logic ram_ce;
  logic [ADDR_W-1:0] ram_addr;

  // Every copy that disagrees is outvoted and rewritten in the same cycle, so nothing reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_mismatch;
  logic tag_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // The unit tells a corrected check bit from a corrected data bit by nothing, and at 256 slots
  // the top bunch bits address nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic data_fix;
  logic bunch_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITER TAG
  ulm_tmr_reg #(
      .WIDTH(NTAG_W)
  ) u_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (cls.start),
      .wdata   (cls.tag),
      .q       (writer_tag),
      .mismatch(tag_mismatch)
  );

  // WRITE
  // The word is encoded before it is registered, so an upset in the register reads as a
  // correctable error. The address goes through voters, because a flipped one would put good
  // check bits on another bunch.
  assign write_next = '{we: cls.we, bunch: cls.bunch};

  ulm_tmr_reg #(
      .WIDTH($bits(write_control_t))
  ) u_write (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (write_next),
      .q       (write_q),
      .mismatch(write_mismatch)
  );

  ulm_secded_enc #(
      .DATA_W (CLS_DATA_W),
      .CHECK_W(CLS_CHECK_W)
  ) u_enc (
      .data (cls.data),
      .check(write_check)
  );

  always_ff @(posedge clk) begin
    if (cls.we) begin
      write_word_q <= {write_check, cls.data};
    end
  end

  // RAM
  assign ram_ce = write_q.we || read;
  assign ram_addr = write_q.we ? ADDR_W'(write_q.bunch) : ADDR_W'(read_bunch);
  assign bunch_unused = ^{write_q.bunch, read_bunch};
  assign collision = write_q.we && read;

  ulm_sram_sp #(
      .WORDS(NUM_SLOTS),
      .BITS (CLS_WORD_W)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (ram_ce),
      .we       (write_q.we),
      .addr     (ram_addr),
      .wdata    (write_word_q),
      .rdata    (ram_rdata),
      .bist     (bist.cmd),
      .bist_fail(bist.fail[0])
  );

  // READ
  // A read in flight at a flush is dropped, so that its word never counts as the read of the next
  // job's first step.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_track_q <= '0;
    end else if (flush) begin
      read_track_q <= '0;
    end else begin
      read_track_q <= {read_track_q[0], read && !write_q.we};
    end
  end

  always_ff @(posedge clk) begin
    if (read_track_q[0]) begin
      raw_q <= ram_rdata;
    end
  end

  ulm_secded_dec #(
      .DATA_W (CLS_DATA_W),
      .CHECK_W(CLS_CHECK_W)
  ) u_dec (
      .data    (raw_q[CLS_DATA_W-1:0]),
      .check   (raw_q[CLS_WORD_W-1:CLS_DATA_W]),
      .data_out(rdata),
      .sbe     (rsbe),
      .data_fix(data_fix),
      .dbe     (rdbe)
  );

  assign rvalid = read_track_q[1];

endmodule
