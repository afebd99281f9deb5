// One nibble's error map, folding in every event of its tag each cycle.
module ulm_err_map
  import ulm_pkg::*;
#(
    parameter int                NUM_SOURCES = 6,
    parameter logic [NTAG_W-1:0] TAG         = '0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,     // clear before the registered events
    input  logic                         take,      // hand over, clear after the registered events
    input  logic                         held,      // nibble ended, map not yet requested
    input  logic       [NUM_SOURCES-1:0] ev_valid,  // folded in one cycle later
    input  ulm_event_t [NUM_SOURCES-1:0] ev,
    output ulm_map_t                     merged,    // map including the registered events
    output logic                         bad,       // a stored word fails its parity
    output logic       [            4:0] bad_word   // record word of the lowest failing one
);

  localparam int INC_W = $clog2(NUM_SOURCES + 1);
  localparam int POS_W = 15;  // {port, bunch} of an event
  localparam int MAP_WORDS = $bits(ulm_map_t) / 32;
  localparam int FLAT0_WORD = REC_SCAN;  // record word of flat word 0

  ulm_map_t map_q;

  function automatic logic [15:0] add_sat16(input logic [15:0] value, input logic [INC_W-1:0] inc);
    logic [16:0] sum;
    sum = {1'b0, value} + 17'(inc);
    return sum[16] ? 16'hFFFF : sum[15:0];
  endfunction

  function automatic logic [7:0] add_sat8(input logic [7:0] value, input logic [INC_W-1:0] inc);
    logic [8:0] sum;
    sum = {1'b0, value} + 9'(inc);
    return sum[8] ? 8'hFF : sum[7:0];
  endfunction

  // event a is {port[14:12], bunch[11:0]}; the map word is {valid, 0, port[15:13], 0, bunch[11:0]}
  function automatic logic [31:0] position_word(input logic [14:0] a);
    return {1'b1, 15'd0, a[14:12], 1'b0, a[BUNCH_W-1:0]};
  endfunction

  // lowest bunch first, then lowest port
  function automatic logic [14:0] event_key(input logic [14:0] a);
    return {a[BUNCH_W-1:0], a[14:12]};
  endfunction

  function automatic logic [14:0] word_key(input logic [2:0] port, input logic [BUNCH_W-1:0] bunch);
    return {bunch, port};
  endfunction

  // lowest set bit, and highest set bit
  function automatic logic [NUM_SOURCES-1:0] lowest_one(input logic [NUM_SOURCES-1:0] mask);
    return mask & (~mask + NUM_SOURCES'(1));
  endfunction

  function automatic logic [NUM_SOURCES-1:0] highest_one(input logic [NUM_SOURCES-1:0] mask);
    logic [NUM_SOURCES-1:0] above;
    above = '0;
    for (int s = NUM_SOURCES - 2; s >= 0; s--) above[s] = above[s+1] || mask[s+1];
    return mask & ~above;
  endfunction

  // the candidate that comes before every other candidate
  function automatic logic [NUM_SOURCES-1:0] first_source(
      input logic [NUM_SOURCES-1:0] candidate,
      input logic [NUM_SOURCES-1:0][NUM_SOURCES-1:0] order);
    logic [NUM_SOURCES-1:0] winner;
    for (int s = 0; s < NUM_SOURCES; s++) winner[s] = candidate[s] && (&(~candidate | order[s]));
    return winner;
  endfunction

  // EVENT DECODE
  // The events are decoded from the source interfaces and the result is registered, so the search for
  // a first position and the compare with the stored one fall in different cycles. The search compares
  // every pair of sources at once and picks the one source that comes before all others, so it is one
  // compare deep whatever the number of sources. Ties go to the lower source.
  typedef struct packed {
    logic                open;
    logic [NIBBLE_W-1:0] open_nibble;
    logic [ORBIT_W-1:0]  open_orbit;
    logic [7:0]          port_or;
    logic [7:0]          tag_or;
    logic                any_early;
    logic                any_late;
    logic                any_missing;
    logic                any_jump;
    logic                any_strobe;
    logic                any_timeout;
    logic                any_parity;
    logic                any_ag_parity;
    logic [INC_W-1:0]    inc_bcr;
    logic [INC_W-1:0]    inc_hist_sbe;
    logic [INC_W-1:0]    inc_hist_dbe;
    logic [INC_W-1:0]    inc_excluded;
    logic [INC_W-1:0]    inc_saturated;
    logic [INC_W-1:0]    inc_slot_sbe;
    logic [INC_W-1:0]    inc_slot_dbe;
    logic [INC_W-1:0]    inc_coef;
    logic [INC_W-1:0]    inc_aux_sbe;
    logic [INC_W-1:0]    inc_aux_dbe;
    logic                jump_seen;
    logic [31:0]         jump_b;
    logic                hist_seen;
    logic [POS_W-1:0]    hist_a;
    logic                excl_seen;
    logic [POS_W-1:0]    excl_a;
    logic                slot_seen;
    logic [BUNCH_W-1:0]  slot_a;
    logic                aux_seen;
    logic [BUNCH_W-1:0]  aux_a;
    logic                scan_seen;
    logic [31:0]         scan_a;
    logic                any_uncertain;
  } decode_t;

  logic    [NUM_SOURCES-1:0]                  hit;
  logic    [NUM_SOURCES-1:0]                  is_open;
  logic    [NUM_SOURCES-1:0]                  is_port_parity;
  logic    [NUM_SOURCES-1:0]                  is_port_tag;
  logic    [NUM_SOURCES-1:0]                  is_early;
  logic    [NUM_SOURCES-1:0]                  is_late;
  logic    [NUM_SOURCES-1:0]                  is_missing;
  logic    [NUM_SOURCES-1:0]                  is_jump;
  logic    [NUM_SOURCES-1:0]                  is_strobe;
  logic    [NUM_SOURCES-1:0]                  is_hist_sbe;
  logic    [NUM_SOURCES-1:0]                  is_hist_dbe;
  logic    [NUM_SOURCES-1:0]                  is_excluded;
  logic    [NUM_SOURCES-1:0]                  is_saturated;
  logic    [NUM_SOURCES-1:0]                  is_slot_sbe;
  logic    [NUM_SOURCES-1:0]                  is_slot_dbe;
  logic    [NUM_SOURCES-1:0]                  is_coef;
  logic    [NUM_SOURCES-1:0]                  is_timeout;
  logic    [NUM_SOURCES-1:0]                  is_parity;
  logic    [NUM_SOURCES-1:0]                  is_ag_parity;
  logic    [NUM_SOURCES-1:0]                  is_aux_sbe;
  logic    [NUM_SOURCES-1:0]                  is_aux_dbe;
  logic    [NUM_SOURCES-1:0]                  is_scan_open;
  logic    [NUM_SOURCES-1:0]                  is_uncertain;
  logic    [NUM_SOURCES-1:0][NUM_SOURCES-1:0] event_before;  // [s][t]: s comes before t
  logic    [NUM_SOURCES-1:0][NUM_SOURCES-1:0] bunch_before;
  logic    [NUM_SOURCES-1:0]                  open_pick;
  logic    [NUM_SOURCES-1:0]                  jump_pick;
  logic    [NUM_SOURCES-1:0]                  hist_pick;
  logic    [NUM_SOURCES-1:0]                  excl_pick;
  logic    [NUM_SOURCES-1:0]                  slot_pick;
  logic    [NUM_SOURCES-1:0]                  aux_pick;
  logic    [NUM_SOURCES-1:0]                  scan_pick;
  decode_t                                    found;
  decode_t                                    found_q;

  // SOURCE CODES
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      hit[s]            = ev_valid[s] && (ev[s].tag == TAG);
      is_open[s]        = hit[s] && (ev[s].code == EV_NIB_OPEN);
      is_port_parity[s] = hit[s] && (ev[s].code == EV_PORT_PARITY);
      is_port_tag[s]    = hit[s] && (ev[s].code == EV_PORT_TAG);
      is_early[s]       = hit[s] && (ev[s].code == EV_BCR_EARLY);
      is_late[s]        = hit[s] && (ev[s].code == EV_BCR_LATE);
      is_missing[s]     = hit[s] && (ev[s].code == EV_BCR_MISSING);
      is_jump[s]        = hit[s] && (ev[s].code == EV_BCR_JUMP);
      is_strobe[s]      = hit[s] && (ev[s].code == EV_STROBE);
      is_hist_sbe[s]    = hit[s] && (ev[s].code == EV_HIST_SBE);
      // a poisoned word is counted once, by its readout
      is_hist_dbe[s]    = hit[s] && (ev[s].code == EV_HIST_DBE);
      is_excluded[s]    = hit[s] && (ev[s].code == EV_EXCLUDED);
      is_saturated[s]   = hit[s] && (ev[s].code == EV_SATURATED);
      is_slot_sbe[s]    = hit[s] && (ev[s].code == EV_SLOT_SBE);
      is_slot_dbe[s]    = hit[s] && (ev[s].code == EV_SLOT_DBE);
      is_coef[s]        = hit[s] && (ev[s].code == EV_COEF_LOAD);
      is_timeout[s]     = hit[s] && ((ev[s].code == EV_TIMEOUT) || (ev[s].code == EV_ILLEGAL));
      is_parity[s]      = hit[s] && (ev[s].code == EV_PARITY);
      // a fault inside one afterglow series marks its own bunches through the untrusted bits
      is_ag_parity[s]   = is_parity[s] && (ev[s].a[31:28] == UNIT_AG) && (ev[s].a[27:24] != AG_FIELD_SERIES);
      is_aux_sbe[s]     = hit[s] && (ev[s].code == EV_AUX_SBE);
      is_aux_dbe[s]     = hit[s] && (ev[s].code == EV_AUX_DBE);
      is_scan_open[s]   = hit[s] && (ev[s].code == EV_SCAN_OPEN);
      is_uncertain[s]   = hit[s] && (ev[s].code == EV_STEP_UNCERTAIN);
    end
  end

  // SOURCE ORDER
  // Only the pairs with s below t are compared, and the other half takes their complement.
  always_comb begin
    event_before = '1;
    bunch_before = '1;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int t = s + 1; t < NUM_SOURCES; t++) begin
        event_before[s][t] = event_key(ev[s].a[POS_W-1:0]) <= event_key(ev[t].a[POS_W-1:0]);
        bunch_before[s][t] = ev[s].a[BUNCH_W-1:0] <= ev[t].a[BUNCH_W-1:0];
        event_before[t][s] = !event_before[s][t];
        bunch_before[t][s] = !bunch_before[s][t];
      end
    end
  end

  // SEARCH
  // The last opening and the last scan word win, and the first jump or strobe mismatch gives the
  // position.
  always_comb begin
    open_pick = highest_one(is_open);
    scan_pick = highest_one(is_scan_open);
    jump_pick = lowest_one(is_jump | is_strobe);
    hist_pick = first_source(is_hist_dbe, event_before);
    excl_pick = first_source(is_excluded, event_before);
    slot_pick = first_source(is_slot_dbe, bunch_before);
    aux_pick = first_source(is_aux_dbe, bunch_before);

    found = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (open_pick[s]) begin
        found.open_nibble = found.open_nibble | ev[s].a;
        found.open_orbit  = found.open_orbit | ev[s].b;
      end
      if (is_port_parity[s] || is_port_tag[s]) found.port_or = found.port_or | ev[s].a[7:0];
      if (is_port_tag[s]) found.tag_or = found.tag_or | ev[s].a[7:0];
      if (jump_pick[s]) found.jump_b = found.jump_b | ev[s].b;
      if (hist_pick[s]) found.hist_a = found.hist_a | ev[s].a[POS_W-1:0];
      if (excl_pick[s]) found.excl_a = found.excl_a | ev[s].a[POS_W-1:0];
      if (slot_pick[s]) found.slot_a = found.slot_a | ev[s].a[BUNCH_W-1:0];
      if (aux_pick[s]) found.aux_a = found.aux_a | ev[s].a[BUNCH_W-1:0];
      if (scan_pick[s]) found.scan_a = found.scan_a | ev[s].a;
    end

    found.open          = is_open != '0;
    found.any_early     = is_early != '0;
    found.any_late      = is_late != '0;
    found.any_missing   = is_missing != '0;
    found.any_jump      = is_jump != '0;
    found.any_strobe    = is_strobe != '0;
    found.any_timeout   = is_timeout != '0;
    found.any_parity    = is_parity != '0;
    found.any_ag_parity = is_ag_parity != '0;
    found.jump_seen     = (is_jump | is_strobe) != '0;
    found.hist_seen     = is_hist_dbe != '0;
    found.excl_seen     = is_excluded != '0;
    found.slot_seen     = is_slot_dbe != '0;
    found.aux_seen      = is_aux_dbe != '0;
    found.scan_seen     = is_scan_open != '0;
    found.any_uncertain = is_uncertain != '0;

    found.inc_bcr       = INC_W'($countones(is_early | is_late | is_missing));
    found.inc_hist_sbe  = INC_W'($countones(is_hist_sbe));
    found.inc_hist_dbe  = INC_W'($countones(is_hist_dbe));
    found.inc_excluded  = INC_W'($countones(is_excluded));
    found.inc_saturated = INC_W'($countones(is_saturated));
    found.inc_slot_sbe  = INC_W'($countones(is_slot_sbe));
    found.inc_slot_dbe  = INC_W'($countones(is_slot_dbe));
    found.inc_coef      = INC_W'($countones(is_coef));
    found.inc_aux_sbe   = INC_W'($countones(is_aux_sbe));
    found.inc_aux_dbe   = INC_W'($countones(is_aux_dbe));
  end

  // The decode register carries one parity bit. A failure marks word 7 of this map, so the
  // record that holds the decoded events shows it.
  logic found_par_q;
  logic decode_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_q     <= '0;
      found_par_q <= 1'b0;
    end else begin
      found_q     <= found;
      found_par_q <= ^found;
    end
  end

  assign decode_bad = found_par_q ^ (^found_q);

  // REOPENING
  // An opening of a held tag keeps the map and stores the new nibble's number, first orbit and scan
  // word, which the map takes when it is released. The scan word follows its opening by at least one
  // cycle, so it goes to the store while a reopening waits and to the map once it is released. The
  // flag is triplicated, because a false one would renumber the map of the nibble in progress. The
  // stored words carry one parity bit each.
  typedef struct packed {
    logic [NIBBLE_W-1:0] nibble;
    logic [ORBIT_W-1:0]  orbit;
    ulm_scan_word_t      scan;
    logic                nibble_par;
    logic                orbit_par;
    logic                scan_par;
  } reopen_t;

  reopen_t reopen_store;
  logic    reopen_q;
  logic    reopen_d;
  logic    keep;
  logic    reopen_now;
  logic    release_now;
  logic    use_store;
  logic    reopen_wait;
  logic    scan_to_store;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    reopen_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  // The hand-over of the held map can meet the opening, so a map being taken counts as held.
  assign keep          = !flush && (held || take);
  assign reopen_now    = found_q.open && keep;
  assign use_store     = reopen_q && !reopen_now;
  assign release_now   = !flush && (reopen_q || reopen_now) && (take || !held);
  assign reopen_d      = !flush && !release_now && (reopen_q || reopen_now);
  assign reopen_wait   = !flush && (reopen_q || reopen_now);
  assign scan_to_store = reopen_wait && found_q.scan_seen;

  ulm_tmr_reg #(
      .WIDTH(1)
  ) u_reopen (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (reopen_d),
      .q       (reopen_q),
      .mismatch(reopen_mismatch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reopen_store <= '0;
    end else begin
      if (reopen_now) begin
        reopen_store.nibble     <= found_q.open_nibble;
        reopen_store.orbit      <= found_q.open_orbit;
        reopen_store.nibble_par <= ^found_q.open_nibble;
        reopen_store.orbit_par  <= ^found_q.open_orbit;
      end
      if (scan_to_store) begin
        reopen_store.scan     <= found_q.scan_a;
        reopen_store.scan_par <= ^found_q.scan_a;
      end else if (reopen_now) begin
        reopen_store.scan     <= '0;
        reopen_store.scan_par <= 1'b0;
      end
    end
  end

  // MAP UPDATE
  ulm_map_t base;
  ulm_map_t next_map;

  always_comb begin
    base = flush ? '0 : map_q;
    if (found_q.open && !keep) begin
      base             = '0;
      base.nibble      = found_q.open_nibble;
      base.first_orbit = found_q.open_orbit;
    end

    merged                   = base;
    merged.w7.port_flags     = base.w7.port_flags | found_q.port_or;
    merged.w7.port_tag_flags = base.w7.port_tag_flags | found_q.tag_or;
    merged.w7.bcr_early      = base.w7.bcr_early || found_q.any_early;
    merged.w7.bcr_late       = base.w7.bcr_late || found_q.any_late;
    merged.w7.bcr_missing    = base.w7.bcr_missing || found_q.any_missing;
    merged.w7.bcr_jump       = base.w7.bcr_jump || found_q.any_jump;
    merged.w7.strobe         = base.w7.strobe || found_q.any_strobe;
    merged.w7.all_invalid    = base.w7.all_invalid || found_q.any_jump || found_q.any_strobe;
    merged.w7.timeout        = base.w7.timeout || found_q.any_timeout;
    merged.w7.parity         = base.w7.parity || found_q.any_parity;
    merged.w14.ag_parity     = base.w14.ag_parity || found_q.any_ag_parity;
    merged.w7.bcr_count      = add_sat8(base.w7.bcr_count, found_q.inc_bcr);
    merged.hist_sbe          = add_sat16(base.hist_sbe, found_q.inc_hist_sbe);
    merged.hist_dbe          = add_sat16(base.hist_dbe, found_q.inc_hist_dbe);
    merged.excluded          = add_sat16(base.excluded, found_q.inc_excluded);
    merged.saturated         = add_sat16(base.saturated, found_q.inc_saturated);
    merged.slot_sbe          = add_sat16(base.slot_sbe, found_q.inc_slot_sbe);
    merged.slot_dbe          = add_sat16(base.slot_dbe, found_q.inc_slot_dbe);
    merged.w14.coef_events   = add_sat8(base.w14.coef_events, found_q.inc_coef);
    merged.aux_sbe           = add_sat16(base.aux_sbe, found_q.inc_aux_sbe);
    merged.aux_dbe           = add_sat16(base.aux_dbe, found_q.inc_aux_dbe);

    // first positions
    if (found_q.jump_seen && !(base.w7.bcr_jump || base.w7.strobe))
      merged.jump_pos = found_q.jump_b;
    if (found_q.hist_seen && (!base.hist_first[31] || event_key(
            found_q.hist_a
        ) < word_key(
            base.hist_first[15:13], base.hist_first[BUNCH_W-1:0]
        )))
      merged.hist_first = position_word(found_q.hist_a);
    if (found_q.excl_seen && (!base.excl_first[31] || event_key(
            found_q.excl_a
        ) < word_key(
            base.excl_first[15:13], base.excl_first[BUNCH_W-1:0]
        )))
      merged.excl_first = position_word(found_q.excl_a);
    if (found_q.slot_seen && (!base.w14.first_slot_dbe_valid ||
                      found_q.slot_a < base.w14.first_slot_dbe_bunch)) begin
      merged.w14.first_slot_dbe_valid = 1'b1;
      merged.w14.first_slot_dbe_bunch = found_q.slot_a;
    end
    if (found_q.aux_seen && (!base.aux_first[31] || found_q.aux_a < base.aux_first[BUNCH_W-1:0]))
      merged.aux_first = {1'b1, 19'd0, found_q.aux_a};

    // scan word
    if (found_q.scan_seen && !reopen_wait) merged.scan = found_q.scan_a;
    merged.scan.uncertain = merged.scan.uncertain || base.scan.uncertain || found_q.any_uncertain;
  end

  // A released map goes on as the map of the last nibble that reopened its tag, events kept. Its
  // step_uncertain bit stays set when the held map had it.
  logic store_scan_used;

  assign store_scan_used = use_store && !found_q.scan_seen;

  always_comb begin
    next_map = merged;
    if (release_now) begin
      next_map.nibble      = use_store ? reopen_store.nibble : found_q.open_nibble;
      next_map.first_orbit = use_store ? reopen_store.orbit : found_q.open_orbit;
      if (found_q.scan_seen) next_map.scan = found_q.scan_a;
      else if (use_store) next_map.scan = reopen_store.scan;
      else next_map.scan = '0;
      next_map.scan.uncertain = next_map.scan.uncertain || merged.scan.uncertain;
    end else if (take) begin
      next_map = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) map_q <= '0;
    else map_q <= next_map;
  end

  // WORD PARITY
  // The parity bit of a word is formed from the value being written, so a word is covered from the
  // edge that stores it. A failing word keeps failing through every update until the map is cleared
  // or opened.
  localparam int FLAT_SCAN = 0;  // flat index of record word 17
  localparam int FLAT_W7 = MAP_WORDS - 3;  // flat index of record word 7
  localparam int FLAT_ORBIT = MAP_WORDS - 2;  // first orbit
  localparam int FLAT_NIBBLE = MAP_WORDS - 1;  // nibble number

  logic [MAP_WORDS-1:0] map_par;
  logic [MAP_WORDS-1:0] word_err;
  logic [MAP_WORDS-1:0] failing;
  logic [MAP_WORDS-1:0] kept_err;
  logic [MAP_WORDS-1:0] next_err;
  logic [MAP_WORDS-1:0] word_par;
  logic                 fresh;
  logic                 store_nibble_err;
  logic                 store_orbit_err;
  logic                 store_scan_err;

  assign fresh = flush || (found_q.open && !keep);
  assign store_nibble_err = reopen_store.nibble_par ^ (^reopen_store.nibble);
  assign store_orbit_err = reopen_store.orbit_par ^ (^reopen_store.orbit);
  assign store_scan_err = reopen_store.scan_par ^ (^reopen_store.scan);

  // A stored word that fails its parity is carried into the released map as a failing word.
  always_comb begin
    for (int w = 0; w < MAP_WORDS; w++) begin
      word_err[w] = map_par[w] ^ (^map_q[32*w+:32]);
      failing[w]  = word_err[w] || ((w == FLAT_W7) && decode_bad);
      kept_err[w] = (fresh ? 1'b0 : word_err[w]) || ((w == FLAT_W7) && decode_bad);
    end

    next_err = kept_err;
    if (release_now) begin
      next_err[FLAT_NIBBLE] = use_store && store_nibble_err;
      next_err[FLAT_ORBIT]  = use_store && store_orbit_err;
      next_err[FLAT_SCAN]   = kept_err[FLAT_SCAN] || (store_scan_used && store_scan_err);
    end else if (take) begin
      next_err = '0;
    end

    for (int w = 0; w < MAP_WORDS; w++) word_par[w] = (^next_map[32*w+:32]) ^ next_err[w];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) map_par <= '0;
    else map_par <= word_par;
  end

  // flat word w is record word 17 - w, except the nibble (1) and the first orbit (2) on top
  always_comb begin
    bad      = failing != '0;
    bad_word = '0;
    for (int w = 0; w < MAP_WORDS; w++) begin
      if (failing[w]) begin
        if (w == MAP_WORDS - 1) bad_word = 5'd1;
        else if (w == MAP_WORDS - 2) bad_word = 5'd2;
        else bad_word = 5'(FLAT0_WORD - w);
      end
    end
  end

endmodule
