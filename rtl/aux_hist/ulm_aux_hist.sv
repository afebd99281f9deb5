// Per-bunch auxiliary histogram with read-modify-write, SECDED and read-and-restart.
module ulm_aux_hist (
    input logic clk,
    input logic rst_n,
    ulm_ctx_if.unit ctx,
    ulm_cfg_if.unit cfg,
    ulm_aux_if.dst in,
    ulm_ardo_if.src rdo,
    ulm_err_if.src err,
    ulm_stat_if.aux stat,
    ulm_bist_if.ram bist
);
  import ulm_pkg::*;

  localparam int XFER_PHASE = 10;  // same transfer phase as the histogram accumulator
  localparam int READ_PHASE = 3;
  localparam int DECODE_PHASE = READ_PHASE + 1;
  localparam int ADD_PHASE = READ_PHASE + 2;  // also the readout phase
  localparam int WDATA_PHASE = READ_PHASE + 3;
  localparam int WRITE_PHASE = READ_PHASE + 4;
  localparam int SLOT_AW = $clog2(NUM_SLOTS);
  localparam int NUM_CW = 3;
  localparam logic [AUX_BIN_W-1:0] BIN_MAX = '1;
  localparam logic [AUX_COINC_W-1:0] COINC_MAX = '1;
  // Two check bits flipped give a nonzero syndrome with even overall parity, which the
  // decoder reports as uncorrectable.
  localparam logic [AUX_CHECK_W-1:0] CHECK_SPOIL = AUX_CHECK_W'(3);

  typedef struct packed {
    logic               valid;
    logic [BUNCH_W-1:0] bunch;
    logic [NTAG_W-1:0]  tag;
    logic               restart;
    logic               discard;
  } control_t;

  typedef struct packed {
    logic [NUM_BINS-1:0][LECNT_W-1:0] le_count;
    logic [NUM_COINC-1:0]             coinc;
    logic [LECNT_W-1:0]               oot_count;
    logic [AUX_CHECK_NUM-1:0]         check;
  } values_t;

  typedef struct packed {
    logic [NUM_BINS-1:0][AUX_BIN_W-1:0] le_bin;
    ulm_aux_cw2_t                       rest;
  } fields_t;

  // A disagreeing copy is outvoted and rewritten in the same cycle, so nothing reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     drop_mismatch;
  logic     pend_mismatch;
  logic     act_mismatch;
  logic     command_mismatch;
  logic     event_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // SOFT-RESET DROP FLAG
  // Crossings of the nibble abandoned by a soft reset are still on their way from the group
  // reducer. They are dropped until the discard restart arrives.
  logic     drop_old;
  logic     drop_next;
  logic     take;
  logic     transfer;
  control_t incoming;
  values_t  incoming_values;
  // The orbit number and the all-invalid flag of the crossing do not reach the word.
  /* verilator lint_off UNUSEDSIGNAL */
  ulm_ctx_t in_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_ctx = in.ctx;
  assign take = in.valid && in_ctx.run && cfg.cfg.sec_aux && !ctx.soft_reset &&
      (in_ctx.discard || !drop_old);
  assign transfer = (ctx.phase == PHASE_W'(XFER_PHASE));

  always_comb begin
    drop_next = drop_old;
    if (ctx.soft_reset) drop_next = 1'b1;
    else if (in.valid && in_ctx.discard) drop_next = 1'b0;
  end

  ulm_tmr_reg #(
      .WIDTH(1)
  ) u_drop (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (drop_next),
      .q       (drop_old),
      .mismatch(drop_mismatch)
  );

  always_comb begin
    incoming.valid = 1'b1;
    incoming.bunch = in_ctx.bunch;
    incoming.tag = in_ctx.tag;
    incoming.restart = in_ctx.restart || in_ctx.discard;
    incoming.discard = in_ctx.discard;
    incoming_values.le_count = in.le_count;
    incoming_values.coinc = in.coinc;
    incoming_values.oot_count = in.oot_count;
    incoming_values.check = in.check;
  end

  // PENDING AND ACTIVE CROSSING
  // The control of both stages is triplicated, because the RAM address and the schedule are
  // taken from it. The values carry their parity bits and are checked beside the adder.
  control_t pend;
  control_t pend_next;
  control_t act;
  control_t act_next;
  values_t  pend_values;
  values_t  act_values;

  always_comb begin
    pend_next = pend;
    act_next  = act;
    if (ctx.soft_reset) begin
      pend_next.valid = 1'b0;
      act_next.valid  = 1'b0;
    end else if (transfer) begin
      pend_next.valid = 1'b0;
      act_next        = take ? incoming : pend;
    end else if (take) begin
      pend_next = incoming;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_pend (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (pend_next),
      .q       (pend),
      .mismatch(pend_mismatch)
  );

  ulm_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_act (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (act_next),
      .q       (act),
      .mismatch(act_mismatch)
  );

  always_ff @(posedge clk) begin
    if (take && !transfer) pend_values <= incoming_values;
    if (transfer) act_values <= take ? incoming_values : pend_values;
  end

  // SCHEDULE
  // The active crossing stays in place from phase 10 of the previous crossing to phase 10 of
  // this one, so every stage takes its bunch and flags from it.
  logic decode_slot;
  logic add_slot;
  logic wdata_slot;
  logic readout;

  assign decode_slot = act.valid && (ctx.phase == PHASE_W'(DECODE_PHASE));
  assign add_slot = act.valid && (ctx.phase == PHASE_W'(ADD_PHASE));
  assign wdata_slot = act.valid && (ctx.phase == PHASE_W'(WDATA_PHASE));
  assign readout = add_slot && act.restart && !act.discard;

  // RAM COMMAND
  // Decoded a cycle ahead and kept in three copies, so the macro pins are driven from a voter.
  typedef struct packed {
    logic               read;
    logic               write;
    logic [SLOT_AW-1:0] addr;
  } command_t;

  command_t command_next;
  command_t command;

  always_comb begin
    command_next.read = act.valid && !act.discard && cfg.cfg.sec_aux &&
        (ctx.phase == PHASE_W'(READ_PHASE - 1));
    command_next.write = act.valid && cfg.cfg.sec_aux && (ctx.phase == PHASE_W'(WRITE_PHASE - 1));
    command_next.addr = act.bunch[SLOT_AW-1:0];
  end

  ulm_tmr_reg #(
      .WIDTH($bits(command_t))
  ) u_command (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (command_next),
      .q       (command),
      .mismatch(command_mismatch)
  );

  // DECODE
  ulm_aux_word_t                                   read_word;
  logic          [NUM_CW-1:0][AUX_CW01_DATA_W-1:0] raw_data;
  logic          [NUM_CW-1:0][    AUX_CHECK_W-1:0] raw_check;
  logic          [NUM_CW-1:0][AUX_CW01_DATA_W-1:0] dec_data;
  logic          [NUM_CW-1:0]                      dec_sbe;
  logic          [NUM_CW-1:0]                      dec_data_fix;
  logic          [NUM_CW-1:0]                      dec_dbe;
  fields_t                                         dec_fields;
  logic                                            dec_at_max;
  ulm_ecc_e                                        dec_ecc;

  assign raw_data[0]  = read_word.data0;
  assign raw_data[1]  = read_word.data1;
  assign raw_data[2]  = AUX_CW01_DATA_W'(read_word.data2);
  assign raw_check[0] = read_word.check0;
  assign raw_check[1] = read_word.check1;
  assign raw_check[2] = read_word.check2;

  for (genvar c = 0; c < NUM_CW; c++) begin : g_dec
    localparam int DATA_W = (c == 2) ? AUX_CW2_DATA_W : AUX_CW01_DATA_W;

    logic [DATA_W-1:0] data_out;

    ulm_secded_dec #(
        .DATA_W (DATA_W),
        .CHECK_W(AUX_CHECK_W)
    ) u_dec (
        .data    (raw_data[c][DATA_W-1:0]),
        .check   (raw_check[c]),
        .data_out(data_out),
        .sbe     (dec_sbe[c]),
        .data_fix(dec_data_fix[c]),
        .dbe     (dec_dbe[c])
    );

    assign dec_data[c] = AUX_CW01_DATA_W'(data_out);
  end

  assign dec_fields.le_bin = {dec_data[1], dec_data[0]};
  assign dec_fields.rest   = dec_data[2][AUX_CW2_DATA_W-1:0];

  always_comb begin
    dec_at_max = (dec_fields.rest.oot == BIN_MAX);
    for (int k = 0; k < NUM_BINS; k++) begin
      if (dec_fields.le_bin[k] == BIN_MAX) dec_at_max = 1'b1;
    end
    for (int j = 0; j < NUM_COINC; j++) begin
      if (dec_fields.rest.coinc[j] == COINC_MAX) dec_at_max = 1'b1;
    end
  end

  always_comb begin
    if (|dec_dbe) dec_ecc = ECC_UNCORR;
    else if (dec_at_max) dec_ecc = ECC_POISON;
    else if (|dec_sbe) dec_ecc = ECC_CORR;
    else dec_ecc = ECC_OK;
  end

  // DECODED WORD
  ulm_aux_word_t              out_word;  // as read, for the formatter
  fields_t                    old_fields;
  logic          [NUM_CW-1:0] old_parity;  // even parity of each codeword, before the register
  logic          [NUM_CW-1:0] old_dbe;
  ulm_ecc_e                   old_ecc;

  always_ff @(posedge clk) begin
    if (decode_slot) begin
      out_word   <= read_word;
      old_fields <= dec_fields;
      old_dbe    <= act.restart ? '0 : dec_dbe;
      old_ecc    <= dec_ecc;
      for (int c = 0; c < NUM_CW; c++) begin
        old_parity[c] <= (^raw_data[c]) ^ dec_data_fix[c];
      end
    end
  end

  // EVENTS
  // A crossing reads its word once, so one event register is enough. Poison written in a
  // normal crossing raises nothing, and the readout that finds it reports it.
  typedef struct packed {
    logic               raise;
    ulm_ev_e            code;
    logic [NTAG_W-1:0]  tag;
    logic [BUNCH_W-1:0] bunch;
  } event_t;

  event_t event_q;
  event_t event_next;
  logic   event_readout;
  logic   event_normal;

  assign event_readout = decode_slot && act.restart && !act.discard && (dec_ecc != ECC_OK);
  assign event_normal  = decode_slot && !act.restart && (|dec_sbe) && !(|dec_dbe);

  always_comb begin
    event_next = event_q;
    event_next.raise = !ctx.soft_reset && cfg.cfg.sec_aux && (event_readout || event_normal);
    if (decode_slot) begin
      event_next.bunch = act.bunch;
      if (act.restart) begin
        event_next.code = (dec_ecc == ECC_CORR) ? EV_AUX_SBE : EV_AUX_DBE;
        event_next.tag  = prev_tag(act.tag);
      end else begin
        event_next.code = EV_AUX_SBE;
        event_next.tag  = act.tag;
      end
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(event_t))
  ) u_event (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (event_next),
      .q       (event_q),
      .mismatch(event_mismatch)
  );

  always_comb begin
    err.valid   = event_q.raise;
    err.ev      = '0;
    err.ev.code = event_q.code;
    err.ev.tag  = event_q.tag;
    err.ev.a    = 32'(event_q.bunch);
  end

  // READOUT
  assign rdo.valid = readout && cfg.cfg.sec_aux;
  assign rdo.tag   = prev_tag(act.tag);
  assign rdo.bunch = act.bunch;
  assign rdo.word  = out_word;

  // ADD
  // An uncorrectable codeword in a normal crossing writes poison, every field at its maximum.
  // The saturating add keeps it there.
  fields_t sum_fields;
  logic    poison;

  assign poison = |old_dbe;

  always_comb begin
    for (int k = 0; k < NUM_BINS; k++) begin
      logic [AUX_BIN_W:0] bin_sum;

      bin_sum = {1'b0, old_fields.le_bin[k]} + (AUX_BIN_W + 1)'(act_values.le_count[k]);
      if (act.restart) sum_fields.le_bin[k] = AUX_BIN_W'(act_values.le_count[k]);
      else if (poison || bin_sum[AUX_BIN_W]) sum_fields.le_bin[k] = BIN_MAX;
      else sum_fields.le_bin[k] = bin_sum[AUX_BIN_W-1:0];
    end

    for (int j = 0; j < NUM_COINC; j++) begin
      logic [AUX_COINC_W:0] coinc_sum;

      coinc_sum = {1'b0, old_fields.rest.coinc[j]} + (AUX_COINC_W + 1)'(act_values.coinc[j]);
      if (act.restart) sum_fields.rest.coinc[j] = AUX_COINC_W'(act_values.coinc[j]);
      else if (poison || coinc_sum[AUX_COINC_W]) sum_fields.rest.coinc[j] = COINC_MAX;
      else sum_fields.rest.coinc[j] = coinc_sum[AUX_COINC_W-1:0];
    end

    begin
      logic [AUX_BIN_W:0] oot_sum;

      oot_sum = {1'b0, old_fields.rest.oot} + (AUX_BIN_W + 1)'(act_values.oot_count);
      if (act.restart) sum_fields.rest.oot = AUX_BIN_W'(act_values.oot_count);
      else if (poison || oot_sum[AUX_BIN_W]) sum_fields.rest.oot = BIN_MAX;
      else sum_fields.rest.oot = oot_sum[AUX_BIN_W-1:0];
    end
  end

  // ADD CHECK
  // The crossing's values and the old word are checked beside the adder. A failure writes the
  // word with spoiled check bits, so its next read finds every codeword uncorrectable.
  logic [AUX_CHECK_NUM-1:0] value_fail;
  logic [       NUM_CW-1:0] parity_fail;
  logic                     word_fail;
  logic                     add_fail;

  always_comb begin
    for (int k = 0; k < NUM_BINS; k++) begin
      value_fail[k] = ^{act_values.le_count[k], act_values.check[k]};
    end
    value_fail[NUM_BINS]   = ^{act_values.coinc, act_values.check[NUM_BINS]};
    value_fail[NUM_BINS+1] = ^{act_values.oot_count, act_values.check[NUM_BINS+1]};
  end

  assign parity_fail[0] = (^{old_fields.le_bin[3], old_fields.le_bin[2], old_fields.le_bin[1],
                             old_fields.le_bin[0]}) != old_parity[0];
  assign parity_fail[1] = (^{old_fields.le_bin[7], old_fields.le_bin[6], old_fields.le_bin[5],
                             old_fields.le_bin[4]}) != old_parity[1];
  assign parity_fail[2] = (^old_fields.rest) != old_parity[2];

  // The double-bit flags are checked against the stored status, which the decoder sets to
  // ECC_UNCORR exactly when it raises one of them, so a flip in either spoils the word.
  assign word_fail = !act.restart && ((|parity_fail) || (poison != (old_ecc == ECC_UNCORR)));
  assign add_fail = (|value_fail) || word_fail;

  // ENCODE
  // The check bits are formed from the sum before its register, as in the histogram banks, so a flip
  // in the registered sum reads back as a single-bit error instead of a valid codeword.
  logic [NUM_CW-1:0][AUX_CHECK_W-1:0] sum_check;

  ulm_secded_enc #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_enc0 (
      .data (sum_fields.le_bin[3:0]),
      .check(sum_check[0])
  );

  ulm_secded_enc #(
      .DATA_W (AUX_CW01_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_enc1 (
      .data (sum_fields.le_bin[7:4]),
      .check(sum_check[1])
  );

  ulm_secded_enc #(
      .DATA_W (AUX_CW2_DATA_W),
      .CHECK_W(AUX_CHECK_W)
  ) u_enc2 (
      .data (sum_fields.rest),
      .check(sum_check[2])
  );

  fields_t                            new_fields;
  logic    [NUM_CW-1:0][AUX_CHECK_W-1:0] new_check;

  always_ff @(posedge clk) begin
    if (add_slot) begin
      new_fields <= sum_fields;
      for (int c = 0; c < NUM_CW; c++) begin
        new_check[c] <= add_fail ? (sum_check[c] ^ CHECK_SPOIL) : sum_check[c];
      end
    end
  end

  // WRITE-BACK
  ulm_aux_word_t write_word;

  always_ff @(posedge clk) begin
    if (wdata_slot) begin
      write_word.data0  <= new_fields.le_bin[3:0];
      write_word.data1  <= new_fields.le_bin[7:4];
      write_word.data2  <= new_fields.rest;
      write_word.check0 <= new_check[0];
      write_word.check1 <= new_check[1];
      write_word.check2 <= new_check[2];
    end
  end

  // AUXILIARY RAM
  logic ram_ce;
  logic ram_we;

  assign ram_ce = cfg.cfg.sec_aux && (command.read || command.write);
  assign ram_we = command.write;

  ulm_sram_sp #(
      .WORDS(NUM_SLOTS),
      .BITS (AUX_WORD_W)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (ram_ce),
      .we       (ram_we),
      .addr     (command.addr),
      .wdata    (write_word),
      .rdata    (read_word),
      .bist     (bist.cmd),
      .bist_fail(bist.fail[0])
  );

  // STATUS
  assign stat.aux_idle = !pend.valid && !act.valid && !event_q.raise;

endmodule
