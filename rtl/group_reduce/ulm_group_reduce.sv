// Leading-edge detection, bin windows and group hit counts.
module ulm_group_reduce (
    input logic clk,
    input logic rst_n,
    ulm_cfg_if.unit cfg,
    ulm_pdat_if.dst in,
    ulm_grp_if.src out
);
  import ulm_pkg::*;

  // LEADING EDGES IN THE WINDOW
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0] last_bin;  // bin 7 of the previous crossing
  logic [NUM_PORTS-1:0][PORT_CHANNELS-1:0] channel_hit;
  logic                                    nibble_first;

  assign nibble_first = in.ctx.restart && (in.ctx.bunch == '0);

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
        earlier_bin = last_bin[p][ch] && !in.edge_clear[p] && !nibble_first;
        channel_hit[p][ch] = |(channel_bins & ~{channel_bins[NUM_BINS-2:0], earlier_bin} & window);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_bin <= '0;
    end else if (in.valid) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int ch = 0; ch < PORT_CHANNELS; ch++) begin
          last_bin[p][ch] <= in.hits[p][ch*NUM_BINS+NUM_BINS-1];
        end
      end
    end
  end

  // EDGE STAGE
  logic                                        edge_valid;
  ulm_ctx_t                                    edge_ctx;
  logic     [NUM_PORTS-1:0]                    edge_port_err;
  logic     [NUM_PORTS-1:0][PORT_CHANNELS-1:0] edge_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_valid    <= 1'b0;
      edge_ctx      <= '0;
      edge_port_err <= '0;
      edge_hit      <= '0;
    end else begin
      edge_valid <= in.valid;
      if (in.valid) begin
        edge_ctx      <= in.ctx;
        edge_port_err <= in.port_err;
        edge_hit      <= channel_hit;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid    <= 1'b0;
      out.ctx      <= '0;
      out.hits     <= '0;
      out.zero     <= '0;
      out.port_err <= '0;
    end else begin
      out.valid <= edge_valid;
      if (edge_valid) begin
        out.ctx      <= edge_ctx;
        out.port_err <= edge_port_err;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          out.hits[g] <= count_ones(edge_hit[g/GROUPS_PER_PORT] & cfg.cfg.group_mask[g]);
          out.zero[g] <= (edge_hit[g/GROUPS_PER_PORT] & cfg.cfg.group_mask[g]) == '0;
        end
      end
    end
  end

endmodule
