// One nibble's error map, folding in every event of its tag each cycle.
module ulm_err_map
  import ulm_pkg::*;
#(
    parameter int                NUM_SOURCES = 6,
    parameter logic [NTAG_W-1:0] TAG         = '0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,     // clear before this cycle's events
    input  logic                         take,      // hand over, clear after this cycle's events
    input  logic       [NUM_SOURCES-1:0] ev_valid,
    input  ulm_event_t [NUM_SOURCES-1:0] ev,
    output ulm_map_t                     merged     // map including this cycle's events
);

  localparam int INC_W = $clog2(NUM_SOURCES + 1);
  localparam int POS_W = 15;  // {port, bunch} of an event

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

  // EVENT DECODE
  logic [NUM_SOURCES-1:0] hit;
  logic                   open;
  logic [   NIBBLE_W-1:0] open_nibble;
  logic [    ORBIT_W-1:0] open_orbit;
  logic [            7:0] port_or;
  logic [            7:0] tag_or;
  logic                   any_early;
  logic                   any_late;
  logic                   any_missing;
  logic                   any_jump;
  logic                   any_strobe;
  logic                   any_timeout;
  logic [      INC_W-1:0] inc_bcr;
  logic [      INC_W-1:0] inc_hist_sbe;
  logic [      INC_W-1:0] inc_hist_dbe;
  logic [      INC_W-1:0] inc_excluded;
  logic [      INC_W-1:0] inc_saturated;
  logic [      INC_W-1:0] inc_slot_sbe;
  logic [      INC_W-1:0] inc_slot_dbe;
  logic [      INC_W-1:0] inc_coef;
  logic                   jump_seen;
  logic [           31:0] jump_b;
  logic                   hist_seen;
  logic [      POS_W-1:0] hist_a;
  logic                   excl_seen;
  logic [      POS_W-1:0] excl_a;
  logic                   slot_seen;
  logic [    BUNCH_W-1:0] slot_a;

  always_comb begin
    open          = 1'b0;
    open_nibble   = '0;
    open_orbit    = '0;
    port_or       = '0;
    tag_or        = '0;
    any_early     = 1'b0;
    any_late      = 1'b0;
    any_missing   = 1'b0;
    any_jump      = 1'b0;
    any_strobe    = 1'b0;
    any_timeout   = 1'b0;
    inc_bcr       = '0;
    inc_hist_sbe  = '0;
    inc_hist_dbe  = '0;
    inc_excluded  = '0;
    inc_saturated = '0;
    inc_slot_sbe  = '0;
    inc_slot_dbe  = '0;
    inc_coef      = '0;
    jump_seen     = 1'b0;
    jump_b        = '0;
    hist_seen     = 1'b0;
    hist_a        = '0;
    excl_seen     = 1'b0;
    excl_a        = '0;
    slot_seen     = 1'b0;
    slot_a        = '0;

    // The lowest source wins a tie for a first position.
    for (int s = 0; s < NUM_SOURCES; s++) begin
      hit[s] = ev_valid[s] && (ev[s].tag == TAG);
      if (hit[s]) begin
        unique case (ev[s].code)
          EV_NIB_OPEN: begin
            open        = 1'b1;
            open_nibble = ev[s].a;
            open_orbit  = ev[s].b;
          end
          EV_PORT_PARITY: port_or = port_or | ev[s].a[7:0];
          EV_PORT_TAG: begin
            port_or = port_or | ev[s].a[7:0];
            tag_or  = tag_or | ev[s].a[7:0];
          end
          EV_BCR_EARLY: begin
            any_early = 1'b1;
            inc_bcr   = inc_bcr + INC_W'(1);
          end
          EV_BCR_LATE: begin
            any_late = 1'b1;
            inc_bcr  = inc_bcr + INC_W'(1);
          end
          EV_BCR_MISSING: begin
            any_missing = 1'b1;
            inc_bcr     = inc_bcr + INC_W'(1);
          end
          EV_BCR_JUMP, EV_STROBE: begin
            if (ev[s].code == EV_BCR_JUMP) any_jump = 1'b1;
            else any_strobe = 1'b1;
            if (!jump_seen) jump_b = ev[s].b;
            jump_seen = 1'b1;
          end
          EV_HIST_SBE:    inc_hist_sbe = inc_hist_sbe + INC_W'(1);
          // a poisoned word is counted once, by its readout
          EV_HIST_DBE: begin
            inc_hist_dbe = inc_hist_dbe + INC_W'(1);
            if (!hist_seen || event_key(ev[s].a[POS_W-1:0]) < event_key(hist_a))
              hist_a = ev[s].a[POS_W-1:0];
            hist_seen = 1'b1;
          end
          EV_EXCLUDED: begin
            inc_excluded = inc_excluded + INC_W'(1);
            if (!excl_seen || event_key(ev[s].a[POS_W-1:0]) < event_key(excl_a))
              excl_a = ev[s].a[POS_W-1:0];
            excl_seen = 1'b1;
          end
          EV_SATURATED:   inc_saturated = inc_saturated + INC_W'(1);
          EV_SLOT_SBE:    inc_slot_sbe = inc_slot_sbe + INC_W'(1);
          EV_SLOT_DBE: begin
            inc_slot_dbe = inc_slot_dbe + INC_W'(1);
            if (!slot_seen || ev[s].a[BUNCH_W-1:0] < slot_a) slot_a = ev[s].a[BUNCH_W-1:0];
            slot_seen = 1'b1;
          end
          EV_COEF_LOAD:   inc_coef = inc_coef + INC_W'(1);
          EV_TIMEOUT:     any_timeout = 1'b1;
          default:        ;
        endcase
      end
    end
  end

  // MAP UPDATE
  ulm_map_t base;

  always_comb begin
    base = flush ? '0 : map_q;
    if (open) begin
      base             = '0;
      base.nibble      = open_nibble;
      base.first_orbit = open_orbit;
    end

    merged                   = base;
    merged.w7.port_flags     = base.w7.port_flags | port_or;
    merged.w7.port_tag_flags = base.w7.port_tag_flags | tag_or;
    merged.w7.bcr_early      = base.w7.bcr_early || any_early;
    merged.w7.bcr_late       = base.w7.bcr_late || any_late;
    merged.w7.bcr_missing    = base.w7.bcr_missing || any_missing;
    merged.w7.bcr_jump       = base.w7.bcr_jump || any_jump;
    merged.w7.strobe         = base.w7.strobe || any_strobe;
    merged.w7.all_invalid    = base.w7.all_invalid || any_jump || any_strobe;
    merged.w7.timeout        = base.w7.timeout || any_timeout;
    merged.w7.bcr_count      = add_sat8(base.w7.bcr_count, inc_bcr);
    merged.hist_sbe          = add_sat16(base.hist_sbe, inc_hist_sbe);
    merged.hist_dbe          = add_sat16(base.hist_dbe, inc_hist_dbe);
    merged.excluded          = add_sat16(base.excluded, inc_excluded);
    merged.saturated         = add_sat16(base.saturated, inc_saturated);
    merged.slot_sbe          = add_sat16(base.slot_sbe, inc_slot_sbe);
    merged.slot_dbe          = add_sat16(base.slot_dbe, inc_slot_dbe);
    merged.w14.coef_events   = add_sat8(base.w14.coef_events, inc_coef);

    // first positions
    if (jump_seen && !(base.w7.bcr_jump || base.w7.strobe)) merged.jump_pos = jump_b;
    if (hist_seen && (!base.hist_first[31] || event_key(
            hist_a
        ) < word_key(
            base.hist_first[15:13], base.hist_first[BUNCH_W-1:0]
        )))
      merged.hist_first = position_word(hist_a);
    if (excl_seen && (!base.excl_first[31] || event_key(
            excl_a
        ) < word_key(
            base.excl_first[15:13], base.excl_first[BUNCH_W-1:0]
        )))
      merged.excl_first = position_word(excl_a);
    if (slot_seen && (!base.w14.first_slot_dbe_valid ||
                      slot_a < base.w14.first_slot_dbe_bunch)) begin
      merged.w14.first_slot_dbe_valid = 1'b1;
      merged.w14.first_slot_dbe_bunch = slot_a;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || take) map_q <= '0;
    else map_q <= merged;
  end

endmodule
