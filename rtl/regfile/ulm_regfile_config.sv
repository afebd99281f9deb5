// Triplicated configuration registers with continuous majority refresh.
module ulm_regfile_config
  import ulm_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      we,          // accepted configuration write
    input  logic     [REG_ADDR_W-1:0] addr,
    input  logic     [REG_DATA_W-1:0] wdata,
    input  logic                      run_we,
    input  logic                      run_wdata,
    output ulm_cfg_t                  cfg,
    output logic                      run_enable,
    output logic                      mismatch,
    output logic     [REG_DATA_W-1:0] rdata        // value at addr, zero for other addresses
);

  // FIELD WIDTHS
  localparam int STRAY_W = 18;
  localparam int PORTS_PER_WORD = 4;
  localparam int BYTE_FIELDS_W = PORTS_PER_WORD * 6;  // four 6-bit port fields
  localparam int PAIRS_PER_WORD = 2;
  localparam int PAIR_W = 10;  // {b, a}
  localparam int PAIR_FIELDS_W = PAIRS_PER_WORD * PAIR_W;
  localparam int CHAN_WORDS = NUM_PORTS / 2;
  localparam int GMASK_WORDS = NUM_GROUPS / 2;
  localparam int SELECT_WORDS = 2;
  localparam int SELECT_GROUPS = NUM_GROUPS / SELECT_WORDS;  // groups per selection word
  localparam int HALF_W = REG_DATA_W / 2;

  // RESET VALUES
  localparam logic [LEN_W-1:0] ORBIT_LEN_RESET = LEN_W'(NUM_SLOTS);
  localparam logic [NSIZE_W-1:0] NIBBLE_SIZE_RESET = NSIZE_W'(NSIZE_MIN);
  localparam logic [5:0] LE_WINDOW_RESET = {3'd7, 3'd0};
  localparam logic [5:0] OOT_WINDOW_RESET = {3'd0, 3'd7};  // empty, first bin above the last
  localparam logic [15:0] GROUP_MASK_RESET_LOW = 16'h000F;

  function automatic logic [REG_DATA_W-1:0] group_mask_reset(input int word);
    logic [HALF_W-1:0] low;
    logic [HALF_W-1:0] high;
    low  = GROUP_MASK_RESET_LOW << (4 * ((2 * word) % GROUPS_PER_PORT));
    high = GROUP_MASK_RESET_LOW << (4 * ((2 * word + 1) % GROUPS_PER_PORT));
    return {high, low};
  endfunction

  // VOTED VALUES
  logic [        LEN_W-1:0] orbit_len;
  logic [      BUNCH_W-1:0] bc_offset;
  logic [      NSIZE_W-1:0] nibble_size;
  logic [          K_W-1:0] afterglow_k;
  logic [      STRAY_W-1:0] stray;
  logic [   NUM_GROUPS-1:0] group_enable;
  logic [              1:0] sections;  // {bkg, aux}
  logic                     scan_mode;
  logic [    NUM_PORTS-1:0] le_scan_ports;
  logic [BYTE_FIELDS_W-1:0] port_delay      [          2];
  logic [BYTE_FIELDS_W-1:0] le_window       [          2];
  logic [PAIR_FIELDS_W-1:0] coinc_pair      [          2];
  logic [BYTE_FIELDS_W-1:0] oot_window      [          2];
  logic [   REG_DATA_W-1:0] chan_mask       [ CHAN_WORDS];
  logic [   REG_DATA_W-1:0] group_mask      [GMASK_WORDS];
  logic [   REG_DATA_W-1:0] template_select [SELECT_WORDS];

  logic [              8:0] copy_mismatch;
  logic [              1:0] delay_mismatch;
  logic [              1:0] window_mismatch;
  logic [              1:0] pair_mismatch;
  logic [              1:0] oot_mismatch;
  logic [   CHAN_WORDS-1:0] chan_mismatch;
  logic [  GMASK_WORDS-1:0] gmask_mismatch;
  logic [ SELECT_WORDS-1:0] select_mismatch;
  logic                     run_mismatch;

  // WRITE DATA IN FIELD LAYOUT
  logic [      STRAY_W-1:0] stray_wdata;
  logic [BYTE_FIELDS_W-1:0] byte_wdata;
  logic [PAIR_FIELDS_W-1:0] pair_wdata;

  assign stray_wdata = {wdata[21:16], wdata[11:8], wdata[7:0]};

  always_comb begin
    for (int p = 0; p < PORTS_PER_WORD; p++) begin
      byte_wdata[6*p+:6] = wdata[8*p+:6];
    end
    for (int j = 0; j < PAIRS_PER_WORD; j++) begin
      pair_wdata[PAIR_W*j+:PAIR_W] = {wdata[16*j+8+:5], wdata[16*j+:5]};
    end
  end

  // SCALAR REGISTERS
  ulm_tmr_reg #(
      .WIDTH(LEN_W),
      .RESET(ORBIT_LEN_RESET)
  ) u_orbit_len (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we && (addr == REG_ORBIT_LEN)),
      .wdata   (wdata[LEN_W-1:0]),
      .q       (orbit_len),
      .mismatch(copy_mismatch[0])
  );

  ulm_tmr_reg #(
      .WIDTH(BUNCH_W),
      .RESET('0)
  ) u_bc_offset (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we && (addr == REG_BC_OFFSET)),
      .wdata   (wdata[BUNCH_W-1:0]),
      .q       (bc_offset),
      .mismatch(copy_mismatch[1])
  );

  ulm_tmr_reg #(
      .WIDTH(NSIZE_W),
      .RESET(NIBBLE_SIZE_RESET)
  ) u_nibble_size (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we && (addr == REG_NIBBLE_SIZE)),
      .wdata   (wdata[NSIZE_W-1:0]),
      .q       (nibble_size),
      .mismatch(copy_mismatch[2])
  );

  ulm_tmr_reg #(
      .WIDTH(K_W),
      .RESET('0)
  ) u_afterglow_k (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we && (addr == REG_AFTERGLOW_K)),
      .wdata   (wdata[K_W-1:0]),
      .q       (afterglow_k),
      .mismatch(copy_mismatch[3])
  );

  ulm_tmr_reg #(
      .WIDTH(STRAY_W),
      .RESET('0)
  ) u_stray (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we && (addr == REG_STRAY)),
      .wdata   (stray_wdata),
      .q       (stray),
      .mismatch(copy_mismatch[4])
  );

  ulm_tmr_reg #(
      .WIDTH(NUM_GROUPS),
      .RESET('1)
  ) u_group_enable (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we && (addr == REG_GROUP_ENABLE)),
      .wdata   (wdata[NUM_GROUPS-1:0]),
      .q       (group_enable),
      .mismatch(copy_mismatch[5])
  );

  ulm_tmr_reg #(
      .WIDTH(2),
      .RESET(2'b0)
  ) u_record_sections (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we && (addr == REG_RECORD_SECTIONS)),
      .wdata   (wdata[1:0]),
      .q       (sections),
      .mismatch(copy_mismatch[6])
  );

  ulm_tmr_reg #(
      .WIDTH(NUM_PORTS),
      .RESET('1)
  ) u_le_scan_ports (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we && (addr == REG_LE_SCAN_PORTS)),
      .wdata   (wdata[NUM_PORTS-1:0]),
      .q       (le_scan_ports),
      .mismatch(copy_mismatch[7])
  );

  ulm_tmr_reg #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_scan_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we && (addr == REG_SCAN_CONTROL)),
      .wdata   (wdata[0]),
      .q       (scan_mode),
      .mismatch(copy_mismatch[8])
  );

  ulm_tmr_reg #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_run_enable (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (run_we),
      .wdata   (run_wdata),
      .q       (run_enable),
      .mismatch(run_mismatch)
  );

  // PER-PORT BYTE REGISTERS
  for (genvar w = 0; w < 2; w++) begin : g_port_word
    ulm_tmr_reg #(
        .WIDTH(BYTE_FIELDS_W),
        .RESET('0)
    ) u_port_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (we && (addr == REG_PORT_DELAY0 + REG_ADDR_W'(w))),
        .wdata   (byte_wdata),
        .q       (port_delay[w]),
        .mismatch(delay_mismatch[w])
    );

    ulm_tmr_reg #(
        .WIDTH(BYTE_FIELDS_W),
        .RESET({PORTS_PER_WORD{LE_WINDOW_RESET}})
    ) u_le_window (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (we && (addr == REG_LE_WINDOW0 + REG_ADDR_W'(w))),
        .wdata   (byte_wdata),
        .q       (le_window[w]),
        .mismatch(window_mismatch[w])
    );

    ulm_tmr_reg #(
        .WIDTH(PAIR_FIELDS_W),
        .RESET('0)
    ) u_coinc_pair (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (we && (addr == REG_COINC_PAIR0 + REG_ADDR_W'(w))),
        .wdata   (pair_wdata),
        .q       (coinc_pair[w]),
        .mismatch(pair_mismatch[w])
    );

    ulm_tmr_reg #(
        .WIDTH(BYTE_FIELDS_W),
        .RESET({PORTS_PER_WORD{OOT_WINDOW_RESET}})
    ) u_oot_window (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (we && (addr == REG_OOT_WINDOW0 + REG_ADDR_W'(w))),
        .wdata   (byte_wdata),
        .q       (oot_window[w]),
        .mismatch(oot_mismatch[w])
    );
  end

  // CHANNEL MASKS
  for (genvar w = 0; w < CHAN_WORDS; w++) begin : g_chan_word
    ulm_tmr_reg #(
        .WIDTH(REG_DATA_W),
        .RESET('1)
    ) u_chan_mask (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (we && (addr == REG_CHAN_MASK + REG_ADDR_W'(w))),
        .wdata   (wdata),
        .q       (chan_mask[w]),
        .mismatch(chan_mismatch[w])
    );
  end

  // GROUP MASKS
  for (genvar w = 0; w < GMASK_WORDS; w++) begin : g_gmask_word
    ulm_tmr_reg #(
        .WIDTH(REG_DATA_W),
        .RESET(group_mask_reset(w))
    ) u_group_mask (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (we && (addr == REG_GROUP_MASK + REG_ADDR_W'(w))),
        .wdata   (wdata),
        .q       (group_mask[w]),
        .mismatch(gmask_mismatch[w])
    );
  end

  // TEMPLATE SELECTION
  for (genvar w = 0; w < SELECT_WORDS; w++) begin : g_select_word
    ulm_tmr_reg #(
        .WIDTH(REG_DATA_W),
        .RESET('0)
    ) u_template_select (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (we && (addr == REG_TEMPLATE_SELECT0 + REG_ADDR_W'(w))),
        .wdata   (wdata),
        .q       (template_select[w]),
        .mismatch(select_mismatch[w])
    );
  end

  assign mismatch = (|copy_mismatch) || (|delay_mismatch) || (|window_mismatch) ||
      (|pair_mismatch) || (|oot_mismatch) || (|chan_mismatch) || (|gmask_mismatch) ||
      (|select_mismatch) || run_mismatch;

  // CONFIGURATION RECORD
  always_comb begin
    cfg                 = '0;
    cfg.orbit_len       = orbit_len;
    cfg.bc_offset       = bc_offset;
    cfg.nibble_size     = nibble_size;
    cfg.afterglow_k     = afterglow_k;
    cfg.stray_min_clean = stray[17:12];
    cfg.stray_strikes   = stray[11:8];
    cfg.stray_frac      = stray[7:0];
    cfg.group_enable    = group_enable;
    cfg.sec_aux         = sections[0];
    cfg.sec_bkg         = sections[1];
    cfg.scan_mode       = scan_mode;
    cfg.le_scan_ports   = le_scan_ports;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_delay[p] = port_delay[p/PORTS_PER_WORD][6*(p%PORTS_PER_WORD)+:DELAY_W];
      cfg.le_first[p]   = le_window[p/PORTS_PER_WORD][6*(p%PORTS_PER_WORD)+:3];
      cfg.le_last[p]    = le_window[p/PORTS_PER_WORD][6*(p%PORTS_PER_WORD)+3+:3];
      cfg.oot_first[p]  = oot_window[p/PORTS_PER_WORD][6*(p%PORTS_PER_WORD)+:3];
      cfg.oot_last[p]   = oot_window[p/PORTS_PER_WORD][6*(p%PORTS_PER_WORD)+3+:3];
      cfg.chan_mask[p]  = chan_mask[p/2][HALF_W*(p%2)+:HALF_W];
    end
    for (int j = 0; j < NUM_COINC; j++) begin
      cfg.coinc_a[j] = coinc_pair[j/PAIRS_PER_WORD][PAIR_W*(j%PAIRS_PER_WORD)+:5];
      cfg.coinc_b[j] = coinc_pair[j/PAIRS_PER_WORD][PAIR_W*(j%PAIRS_PER_WORD)+5+:5];
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cfg.group_mask[g]   = group_mask[g/2][HALF_W*(g%2)+:HALF_W];
      cfg.template_sel[g] = template_select[g/SELECT_GROUPS][TPL_W*(g%SELECT_GROUPS)+:TPL_W];
    end
  end

  // READ BACK
  function automatic logic [REG_DATA_W-1:0] spread_bytes(input logic [BYTE_FIELDS_W-1:0] fields);
    logic [REG_DATA_W-1:0] word;
    word = '0;
    for (int p = 0; p < PORTS_PER_WORD; p++) begin
      word[8*p+:6] = fields[6*p+:6];
    end
    return word;
  endfunction

  function automatic logic [REG_DATA_W-1:0] spread_pairs(input logic [PAIR_FIELDS_W-1:0] fields);
    logic [REG_DATA_W-1:0] word;
    word = '0;
    for (int j = 0; j < PAIRS_PER_WORD; j++) begin
      word[16*j+:5]   = fields[PAIR_W*j+:5];
      word[16*j+8+:5] = fields[PAIR_W*j+5+:5];
    end
    return word;
  endfunction

  always_comb begin
    rdata = '0;
    unique case (addr)
      REG_ORBIT_LEN:       rdata = REG_DATA_W'(orbit_len);
      REG_BC_OFFSET:       rdata = REG_DATA_W'(bc_offset);
      REG_NIBBLE_SIZE:     rdata = REG_DATA_W'(nibble_size);
      REG_AFTERGLOW_K:     rdata = REG_DATA_W'(afterglow_k);
      REG_STRAY:           rdata = {10'd0, stray[17:12], 4'd0, stray[11:8], stray[7:0]};
      REG_GROUP_ENABLE:    rdata = group_enable;
      REG_RECORD_SECTIONS: rdata = REG_DATA_W'(sections);
      REG_LE_SCAN_PORTS:   rdata = REG_DATA_W'(le_scan_ports);
      REG_PORT_DELAY0:     rdata = spread_bytes(port_delay[0]);
      REG_PORT_DELAY1:     rdata = spread_bytes(port_delay[1]);
      REG_LE_WINDOW0:      rdata = spread_bytes(le_window[0]);
      REG_LE_WINDOW1:      rdata = spread_bytes(le_window[1]);
      REG_COINC_PAIR0:     rdata = spread_pairs(coinc_pair[0]);
      REG_COINC_PAIR1:     rdata = spread_pairs(coinc_pair[1]);
      REG_OOT_WINDOW0:     rdata = spread_bytes(oot_window[0]);
      REG_OOT_WINDOW1:     rdata = spread_bytes(oot_window[1]);
      REG_SCAN_CONTROL:    rdata = REG_DATA_W'(scan_mode);
      REG_TEMPLATE_SELECT0: rdata = template_select[0];
      REG_TEMPLATE_SELECT1: rdata = template_select[1];
      default: begin
        if (addr[REG_ADDR_W-1:2] == REG_CHAN_MASK[REG_ADDR_W-1:2]) rdata = chan_mask[addr[1:0]];
        else if (addr[REG_ADDR_W-1:4] == REG_GROUP_MASK[REG_ADDR_W-1:4])
          rdata = group_mask[addr[3:0]];
      end
    endcase
  end

endmodule
