// Leading-edge detection, bin windows and group hit counts.
module ulm_group_reduce (
    input logic clk,
    input logic rst_n,
    ulm_cfg_if.unit cfg,
    ulm_pdat_if.dst in,
    ulm_grp_if.src out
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

  // LEADING EDGES IN THE WINDOW
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0] channel_hit;
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0] newest_bin;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_BINS-1:0] window;
      for (int k = 0; k < NUM_BINS; k++) begin
        window[k] = (3'(k) >= cfg.cfg.le_first[p]) && (3'(k) <= cfg.cfg.le_last[p]);
      end
      for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
        logic [NUM_BINS-1:0] channel_bins;
        logic                earlier_bin;
        channel_bins = in.hits[p][ch*NUM_BINS+:NUM_BINS];
        earlier_bin = last_bin[p][ch] && last_bin_used[p];
        channel_hit[p][ch] = |(channel_bins & ~{channel_bins[NUM_BINS-2:0], earlier_bin} & window);
        newest_bin[p][ch] = channel_bins[NUM_BINS-1];
      end
    end
  end

  // EDGE STAGE
  logic                                        edge_valid;
  ulm_ctx_t                                    edge_ctx;
  logic     [NUM_PORTS-1:0]                    edge_port_err;
  logic     [NUM_PORTS-1:0][PORT_CHANNELS-1:0] edge_hit;
  logic     [NUM_PORTS-1:0]                    edge_parity;
  logic     [NUM_PORTS-1:0]                    edge_fail;
  logic     [NUM_PORTS-1:0]                    port_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_valid    <= 1'b0;
      edge_ctx      <= '0;
      edge_port_err <= '0;
      edge_hit      <= '0;
      edge_parity   <= '0;
      edge_fail     <= '0;
    end else begin
      edge_valid <= in.valid;
      if (in.valid) begin
        edge_ctx      <= in.ctx;
        edge_port_err <= in.port_err;
        edge_hit      <= channel_hit;
        edge_fail     <= input_fail;
        for (int p = 0; p < NUM_PORTS; p++) edge_parity[p] <= ^{channel_hit[p], in.port_err[p]};
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_fail[p] = edge_valid && (edge_fail[p] ||
          ((^{edge_hit[p], edge_port_err[p]}) != edge_parity[p]));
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

  // The check bit is formed from the count just computed, after the edge parity check that
  // covers the count's source.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid       <= 1'b0;
      out.ctx         <= '0;
      out.hits        <= '0;
      out.zero        <= '0;
      out.check       <= '0;
      out.port_err    <= '0;
      in.recheck_fail <= '0;
    end else begin
      out.valid       <= edge_valid;
      in.recheck_fail <= port_fail;
      if (edge_valid) begin
        out.ctx      <= edge_ctx;
        out.port_err <= edge_port_err | port_fail;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          out.hits[g]  <= group_hits[g];
          out.zero[g]  <= group_zero[g];
          out.check[g] <= ^{group_hits[g], group_zero[g]};
        end
      end
    end
  end

endmodule
