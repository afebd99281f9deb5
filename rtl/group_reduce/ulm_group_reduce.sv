// Leading-edge detection, bin windows, group hit counts, the auxiliary values and the out-of-time counts.
module ulm_group_reduce (
    input logic clk,
    input logic rst_n,
    ulm_cfg_if.unit cfg,
    ulm_pdat_if.dst in,
    ulm_grp_if.src out,
    ulm_aux_if.src aux,
    ulm_bkg_if.src bkg
);
  import ulm_pkg::*;

  // INPUT CHECKS
  // The port word with its error and edge flags, and the held bin 7, are checked against their
  // parity bits where they are read. A failing port is handled as a parity error of this crossing.
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0] last_bin;  // bin 7 of the previous crossing
  logic [NUM_PORTS-1:0]                    last_bin_parity;
  logic [NUM_PORTS-1:0]                    last_bin_used;
  logic [NUM_PORTS-1:0]                    input_fail;
  logic                                    nibble_first;

  assign nibble_first = in.ctx.restart && (in.ctx.bunch == '0);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      last_bin_used[p] = !in.edge_clear[p] && !nibble_first;
      input_fail[p] = in.valid &&
          (((^{in.hits[p], in.port_err[p], in.edge_clear[p]}) != in.parity[p]) ||
           (last_bin_used[p] && ((^last_bin[p]) != last_bin_parity[p])));
    end
  end

  // LEADING EDGES IN THE WINDOWS
  localparam int BIN_W = $clog2(NUM_BINS);

  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0]            channel_hit;
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0]            newest_bin;
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0]            channel_edge;  // any leading edge
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0][BIN_W-1:0] first_edge;  // bin of the lowest one
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0]            channel_oot;
  logic [NUM_PORTS-1:0]                               term_parity;  // over every edge term

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_BINS-1:0] window;
      logic [NUM_BINS-1:0] oot_window;
      for (int k = 0; k < NUM_BINS; k++) begin
        window[k] = (3'(k) >= cfg.cfg.le_first[p]) && (3'(k) <= cfg.cfg.le_last[p]);
        oot_window[k] = (3'(k) >= cfg.cfg.oot_first[p]) && (3'(k) <= cfg.cfg.oot_last[p]);
      end
      for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
        logic [NUM_BINS-1:0] channel_bins;
        logic                earlier_bin;
        logic [NUM_BINS-1:0] edges;
        channel_bins = in.hits[p][ch*NUM_BINS+:NUM_BINS];
        earlier_bin = last_bin[p][ch] && last_bin_used[p];
        edges = channel_bins & ~{channel_bins[NUM_BINS-2:0], earlier_bin};
        channel_hit[p][ch] = |(edges & window);
        channel_oot[p][ch] = |(edges & oot_window);
        channel_edge[p][ch] = |edges;
        first_edge[p][ch] = '0;
        for (int k = NUM_BINS - 1; k >= 0; k--) begin
          if (edges[k]) first_edge[p][ch] = BIN_W'(k);
        end
        newest_bin[p][ch] = channel_bins[NUM_BINS-1];
      end
      term_parity[p] = ^{channel_hit[p], in.port_err[p], channel_edge[p], first_edge[p],
                          channel_oot[p]};
    end
  end

  // EDGE STAGE
  // The valid bit and the context are held in three copies through both stages, each copy
  // taking the voted value of the stage before, so that one flipped bit is outvoted.
  typedef struct packed {
    logic     valid;
    ulm_ctx_t ctx;
  } edge_carry_t;

  typedef struct packed {
    logic                 valid;
    ulm_ctx_t             ctx;
    logic [NUM_PORTS-1:0] port_err;
  } out_carry_t;

  edge_carry_t                                               edge_carry;
  edge_carry_t                                               edge_carry_next;
  logic                                                      edge_valid;
  ulm_ctx_t                                                  edge_ctx;
  logic        [NUM_PORTS-1:0]                               edge_port_err;
  logic        [NUM_PORTS-1:0][PORT_CHANNELS-1:0]            edge_hit;
  logic        [NUM_PORTS-1:0]                               edge_parity;
  logic        [NUM_PORTS-1:0]                               edge_fail;
  logic        [NUM_PORTS-1:0]                               port_fail;
  // A disagreeing copy is outvoted and rewritten in the same cycle, so nothing reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      edge_mismatch;
  logic                                                      out_mismatch;
  logic                                                      aux_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [NUM_PORTS-1:0][PORT_CHANNELS-1:0]            edge_channel_edge;
  logic        [NUM_PORTS-1:0][PORT_CHANNELS-1:0][BIN_W-1:0] edge_first_edge;
  logic        [NUM_PORTS-1:0][PORT_CHANNELS-1:0]            edge_oot;

  always_comb begin
    edge_carry_next.valid = in.valid;
    edge_carry_next.ctx   = in.valid ? in.ctx : edge_carry.ctx;
  end

  ulm_tmr_reg #(
      .WIDTH($bits(edge_carry_t))
  ) u_edge (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (edge_carry_next),
      .q       (edge_carry),
      .mismatch(edge_mismatch)
  );

  assign edge_valid = edge_carry.valid;
  assign edge_ctx   = edge_carry.ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_port_err     <= '0;
      edge_hit          <= '0;
      edge_parity       <= '0;
      edge_fail         <= '0;
      edge_channel_edge <= '0;
      edge_first_edge   <= '0;
      edge_oot          <= '0;
    end else if (in.valid) begin
      edge_port_err     <= in.port_err;
      edge_hit          <= channel_hit;
      edge_fail         <= input_fail;
      edge_channel_edge <= channel_edge;
      edge_first_edge   <= first_edge;
      edge_oot          <= channel_oot;
      edge_parity       <= term_parity;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_fail[p] = edge_valid && (edge_fail[p] ||
          ((^{edge_hit[p], edge_port_err[p], edge_channel_edge[p], edge_first_edge[p], edge_oot[p]})
           != edge_parity[p]));
    end
  end

  // A failing port counts as in error in this crossing, so its bin 7 goes to zero as well.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_bin        <= '0;
      last_bin_parity <= '0;
    end else if (in.valid) begin
      last_bin <= newest_bin;
      for (int p = 0; p < NUM_PORTS; p++) last_bin_parity[p] <= ^newest_bin[p];
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_fail[p]) begin
          last_bin[p]        <= '0;
          last_bin_parity[p] <= 1'b0;
        end
      end
    end
  end

  // GROUP COUNTS
  function automatic logic [HITCNT_W-1:0] count_ones(input logic [PORT_CHANNELS-1:0] bits);
    logic [7:0][1:0] level1;
    logic [3:0][2:0] level2;
    logic [1:0][3:0] level3;
    for (int i = 0; i < 8; i++) level1[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 4; i++) level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    for (int i = 0; i < 2; i++) level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    return {1'b0, level3[0]} + {1'b0, level3[1]};
  endfunction

  logic [NUM_GROUPS-1:0][HITCNT_W-1:0] group_hits;
  logic [NUM_GROUPS-1:0]               group_zero;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [PORT_CHANNELS-1:0] counted;
      counted = port_fail[g/GROUPS_PER_PORT] ? '0 :
          (edge_hit[g/GROUPS_PER_PORT] & cfg.cfg.group_mask[g]);
      group_hits[g] = count_ones(counted);
      group_zero[g] = counted == '0;
    end
  end

  // GROUP OUT-OF-TIME COUNTS
  logic [NUM_GROUPS-1:0][HITCNT_W-1:0] group_oot;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [PORT_CHANNELS-1:0] counted;
      counted = (port_fail[g/GROUPS_PER_PORT] || edge_port_err[g/GROUPS_PER_PORT]) ? '0 :
          (edge_oot[g/GROUPS_PER_PORT] & cfg.cfg.group_mask[g]);
      group_oot[g] = count_ones(counted);
    end
  end

  // OUTPUT
  // The port error flags go out in three copies with the context, because no check bit of the
  // counts covers them.
  out_carry_t out_carry;
  out_carry_t out_carry_next;

  always_comb begin
    out_carry_next.valid = edge_valid;
    if (edge_valid) begin
      out_carry_next.ctx      = edge_ctx;
      out_carry_next.port_err = edge_port_err | port_fail;
    end else begin
      out_carry_next.ctx      = out_carry.ctx;
      out_carry_next.port_err = out_carry.port_err;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(out_carry_t))
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (out_carry_next),
      .q       (out_carry),
      .mismatch(out_mismatch)
  );

  assign out.valid    = out_carry.valid;
  assign out.ctx      = out_carry.ctx;
  assign out.port_err = out_carry.port_err;

  // The check bits are formed from the counts just computed, after the edge parity check that
  // covers their source.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.hits        <= '0;
      out.zero        <= '0;
      out.check       <= '0;
      bkg.oot         <= '0;
      bkg.check       <= '0;
      in.recheck_fail <= '0;
    end else begin
      in.recheck_fail <= port_fail;
      if (edge_valid) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          out.hits[g]  <= group_hits[g];
          out.zero[g]  <= group_zero[g];
          out.check[g] <= ^{group_hits[g], group_zero[g]};
          bkg.oot[g]   <= group_oot[g];
          bkg.check[g] <= ^group_oot[g];
        end
      end
    end
  end

  // The out-of-time counts leave with the group counts, under the same voted context.
  assign bkg.valid = out_carry.valid;
  assign bkg.ctx   = out_carry.ctx;

  // AUXILIARY PORT COUNTS
  // The 128-channel counts take two stages: per-port counts next to the group counts, and their
  // sums one cycle later. The per-port counts are made before the edge check, to keep the check
  // off their path, and the sums leave out the ports set in the voted port_err of the output stage.
  // Each per-port count keeps a parity bit of its own, so that the sum stage checks only the counts
  // that it adds.
  logic [ NUM_BINS-1:0][NUM_PORTS-1:0][HITCNT_W-1:0] bin_port_count;
  logic [NUM_PORTS-1:0][ HITCNT_W-1:0]               oot_port_count;
  logic [NUM_COINC-1:0]                              coinc;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_BINS; k++) begin
        logic [PORT_CHANNELS-1:0] at_bin;
        for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
          at_bin[ch] = edge_channel_edge[p][ch] && (edge_first_edge[p][ch] == BIN_W'(k));
        end
        bin_port_count[k][p] = count_ones(at_bin);
      end
      oot_port_count[p] = count_ones(edge_oot[p]);
    end
    for (int j = 0; j < NUM_COINC; j++) begin
      coinc[j] = !group_zero[cfg.cfg.coinc_a[j]] && !group_zero[cfg.cfg.coinc_b[j]];
    end
  end

  logic [ NUM_BINS-1:0][NUM_PORTS-1:0][HITCNT_W-1:0] partial_bin;
  logic [ NUM_BINS-1:0][NUM_PORTS-1:0]               partial_bin_parity;
  logic [NUM_PORTS-1:0][ HITCNT_W-1:0]               partial_oot;
  logic [NUM_PORTS-1:0]                              partial_oot_parity;
  logic [NUM_COINC-1:0]                              partial_coinc;
  logic                                              partial_coinc_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_bin          <= '0;
      partial_bin_parity   <= '0;
      partial_oot          <= '0;
      partial_oot_parity   <= '0;
      partial_coinc        <= '0;
      partial_coinc_parity <= 1'b0;
    end else if (edge_valid) begin
      partial_bin          <= bin_port_count;
      partial_oot          <= oot_port_count;
      partial_coinc        <= coinc;
      partial_coinc_parity <= ^coinc;
      for (int p = 0; p < NUM_PORTS; p++) begin
        partial_oot_parity[p] <= ^oot_port_count[p];
        for (int k = 0; k < NUM_BINS; k++) partial_bin_parity[k][p] <= ^bin_port_count[k][p];
      end
    end
  end

  // AUXILIARY SUMS
  function automatic logic [LECNT_W-1:0] add_ports(
      input logic [NUM_PORTS-1:0][HITCNT_W-1:0] counts);
    logic [3:0][  HITCNT_W:0] level1;
    logic [1:0][HITCNT_W+1:0] level2;
    for (int i = 0; i < 4; i++) level1[i] = {1'b0, counts[2*i]} + {1'b0, counts[2*i+1]};
    for (int i = 0; i < 2; i++) level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    return {1'b0, level2[0]} + {1'b0, level2[1]};
  endfunction

  logic [NUM_PORTS-1:0]                              port_scanned;  // enters the bin sums
  logic [NUM_PORTS-1:0]                              port_counted;  // enters the out-of-time sum
  logic [ NUM_BINS-1:0][NUM_PORTS-1:0][HITCNT_W-1:0] scanned_bin;
  logic [ NUM_BINS-1:0][NUM_PORTS-1:0]               scanned_bin_fail;
  logic [NUM_PORTS-1:0][ HITCNT_W-1:0]               counted_oot;
  logic [NUM_PORTS-1:0]                              counted_oot_fail;
  logic [ NUM_BINS-1:0][  LECNT_W-1:0]               bin_sum;
  logic [ NUM_BINS-1:0]                              bin_fail;
  logic [  LECNT_W-1:0]                              oot_sum;
  logic                                              oot_fail;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_scanned[p] = cfg.cfg.le_scan_ports[p] && !out_carry.port_err[p];
      port_counted[p] = !out_carry.port_err[p];
      for (int k = 0; k < NUM_BINS; k++) begin
        scanned_bin[k][p] = port_scanned[p] ? partial_bin[k][p] : '0;
        scanned_bin_fail[k][p] = port_scanned[p] &&
            ((^partial_bin[k][p]) != partial_bin_parity[k][p]);
      end
      counted_oot[p] = port_counted[p] ? partial_oot[p] : '0;
      counted_oot_fail[p] = port_counted[p] && ((^partial_oot[p]) != partial_oot_parity[p]);
    end
    for (int k = 0; k < NUM_BINS; k++) begin
      bin_sum[k]  = add_ports(scanned_bin[k]);
      bin_fail[k] = |scanned_bin_fail[k];
    end
    oot_sum  = add_ports(counted_oot);
    oot_fail = |counted_oot_fail;
  end

  // AUXILIARY OUTPUT
  // aux.valid follows out.valid of the same crossing by exactly one cycle.
  edge_carry_t aux_carry;
  edge_carry_t aux_carry_next;

  always_comb begin
    aux_carry_next.valid = out_carry.valid;
    aux_carry_next.ctx   = out_carry.valid ? out_carry.ctx : aux_carry.ctx;
  end

  ulm_tmr_reg #(
      .WIDTH($bits(edge_carry_t))
  ) u_aux (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (aux_carry_next),
      .q       (aux_carry),
      .mismatch(aux_mismatch)
  );

  assign aux.valid = aux_carry.valid;
  assign aux.ctx   = aux_carry.ctx;

  // A partial count that enters a sum and fails its parity is passed on with the sum's check bit
  // inverted, so the auxiliary histogram handles it as an auxiliary word error. The coincidence
  // flags keep the parity bit formed where they were made.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aux.le_count  <= '0;
      aux.coinc     <= '0;
      aux.oot_count <= '0;
      aux.check     <= '0;
    end else if (out_carry.valid) begin
      aux.le_count  <= bin_sum;
      aux.coinc     <= partial_coinc;
      aux.oot_count <= oot_sum;
      for (int k = 0; k < NUM_BINS; k++) aux.check[k] <= (^bin_sum[k]) ^ bin_fail[k];
      aux.check[NUM_BINS]   <= partial_coinc_parity;
      aux.check[NUM_BINS+1] <= (^oot_sum) ^ oot_fail;
    end
  end

endmodule
