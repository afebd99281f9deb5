// Leading-edge detection, bin windows and group hit counts.
module ulm_group_reduce (
    input logic clk,
    input logic rst_n,
    ulm_cfg_if.unit cfg,
    ulm_pdat_if.dst in,
    ulm_grp_if.src out,
    ulm_aux_if.src aux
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

  edge_carry_t                                    edge_carry;
  edge_carry_t                                    edge_carry_next;
  logic                                           edge_valid;
  ulm_ctx_t                                       edge_ctx;
  logic        [NUM_PORTS-1:0]                    edge_port_err;
  logic        [NUM_PORTS-1:0][PORT_CHANNELS-1:0] edge_hit;
  logic        [NUM_PORTS-1:0]                    edge_parity;
  logic        [NUM_PORTS-1:0]                    edge_fail;
  logic        [NUM_PORTS-1:0]                    port_fail;
  // A disagreeing copy is outvoted and rewritten in the same cycle, so nothing reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           edge_mismatch;
  logic                                           out_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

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
      edge_port_err <= '0;
      edge_hit      <= '0;
      edge_parity   <= '0;
      edge_fail     <= '0;
    end else if (in.valid) begin
      edge_port_err <= in.port_err;
      edge_hit      <= channel_hit;
      edge_fail     <= input_fail;
      for (int p = 0; p < NUM_PORTS; p++) edge_parity[p] <= ^{channel_hit[p], in.port_err[p]};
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

  // AUXILIARY VALUES (placeholder until the auxiliary values are built)
  assign aux.valid     = out_carry.valid;
  assign aux.ctx       = out_carry.ctx;
  assign aux.le_count  = '0;
  assign aux.coinc     = '0;
  assign aux.oot_count = '0;
  assign aux.check     = '0;

  // The check bit is formed from the count just computed, after the edge parity check that
  // covers the count's source.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.hits        <= '0;
      out.zero        <= '0;
      out.check       <= '0;
      in.recheck_fail <= '0;
    end else begin
      in.recheck_fail <= port_fail;
      if (edge_valid) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          out.hits[g]  <= group_hits[g];
          out.zero[g]  <= group_zero[g];
          out.check[g] <= ^{group_hits[g], group_zero[g]};
        end
      end
    end
  end

endmodule
