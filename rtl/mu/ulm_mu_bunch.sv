// Per-bunch sum of the used groups, reciprocal average and slot word.
module ulm_mu_bunch
  import ulm_pkg::*;
  import ulm_mu_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  ulm_mu_result_t                  in_result    [LANES],
    input  logic           [NUM_GROUPS-1:0] valid_groups,
    output logic                            out_valid,
    output logic           [   BUNCH_W-1:0] out_bunch,
    output logic           [      MU_W-1:0] out_raw,
    output logic                            out_untrusted,
    output logic                            sat_valid,
    output logic           [   GROUP_W-1:0] sat_group,
    output logic           [   BUNCH_W-1:0] sat_bunch
);

  localparam int PRODUCT_W = MU_SUM_W + RECIP_W;
  localparam int SCALED_W = PRODUCT_W - 16;
  localparam logic [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) << 15;

  function automatic logic [RECIP_W-1:0] reciprocal(input logic [COUNT_W-1:0] count);
    logic [RECIP_W-1:0] value;
    case (count)
      6'd1: value = 17'd65536;
      6'd2: value = 17'd32768;
      6'd3: value = 17'd21845;
      6'd4: value = 17'd16384;
      6'd5: value = 17'd13107;
      6'd6: value = 17'd10923;
      6'd7: value = 17'd9362;
      6'd8: value = 17'd8192;
      6'd9: value = 17'd7282;
      6'd10: value = 17'd6554;
      6'd11: value = 17'd5958;
      6'd12: value = 17'd5461;
      6'd13: value = 17'd5041;
      6'd14: value = 17'd4681;
      6'd15: value = 17'd4369;
      6'd16: value = 17'd4096;
      6'd17: value = 17'd3855;
      6'd18: value = 17'd3641;
      6'd19: value = 17'd3449;
      6'd20: value = 17'd3277;
      6'd21: value = 17'd3121;
      6'd22: value = 17'd2979;
      6'd23: value = 17'd2849;
      6'd24: value = 17'd2731;
      6'd25: value = 17'd2621;
      6'd26: value = 17'd2521;
      6'd27: value = 17'd2427;
      6'd28: value = 17'd2341;
      6'd29: value = 17'd2260;
      6'd30: value = 17'd2185;
      6'd31: value = 17'd2114;
      6'd32: value = 17'd2048;
      default: value = '0;
    endcase
    return value;
  endfunction

  // LANE CONTRIBUTIONS
  logic [LANES-1:0] used;
  logic [LANES-1:0] left_out;
  logic [LANES-1:0] saturated;
  logic [LANES-1:0] closes;
  logic [LANES-1:0] before_close;  // lane belongs to the bunch that closes
  logic close;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic nibble_valid;
      nibble_valid = in_result[l].valid && valid_groups[in_result[l].side.group];
      used[l] = nibble_valid && !in_result[l].side.excluded && !in_result[l].side.zero;
      left_out[l] = nibble_valid && (in_result[l].side.excluded || in_result[l].side.zero);
      saturated[l] = nibble_valid && !in_result[l].side.excluded && in_result[l].side.zero;
      closes[l] = in_result[l].valid && in_result[l].side.last;
    end
    close = |closes;
    for (int l = 0; l < LANES; l++) begin
      before_close[l] = 1'b1;
      for (int k = 0; k < l; k++) if (closes[k]) before_close[l] = 1'b0;
    end
  end

  // ACCUMULATE
  logic [MU_SUM_W-1:0] acc_sum;
  logic [COUNT_W-1:0] acc_count;
  logic acc_untrusted;
  logic acc_saturated;
  logic [GROUP_W-1:0] acc_sat_group;

  logic [MU_SUM_W-1:0] head_sum;
  logic [COUNT_W-1:0] head_count;
  logic head_untrusted;
  logic head_saturated;
  logic [GROUP_W-1:0] head_sat_group;
  logic [BUNCH_W-1:0] head_bunch;
  logic [MU_SUM_W-1:0] tail_sum;
  logic [COUNT_W-1:0] tail_count;
  logic tail_untrusted;
  logic tail_saturated;
  logic [GROUP_W-1:0] tail_sat_group;

  // Mask the lane values before the sum so that no multiplexer sits between the adders
  // and synthesis can build one carry-save tree.
  logic [LANES-1:0][MU_SUM_W-1:0] head_part;
  logic [LANES-1:0][MU_SUM_W-1:0] tail_part;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      head_part[l] = (used[l] && before_close[l]) ? MU_SUM_W'(in_result[l].mu) : '0;
      tail_part[l] = (used[l] && !before_close[l]) ? MU_SUM_W'(in_result[l].mu) : '0;
    end
  end

  always_comb begin
    head_sum = acc_sum;
    tail_sum = '0;
    for (int l = 0; l < LANES; l++) begin
      head_sum = head_sum + head_part[l];
      tail_sum = tail_sum + tail_part[l];
    end
  end

  always_comb begin
    head_count = acc_count;
    head_untrusted = acc_untrusted;
    head_saturated = acc_saturated;
    head_sat_group = acc_sat_group;
    head_bunch = '0;
    tail_count = '0;
    tail_untrusted = 1'b0;
    tail_saturated = 1'b0;
    tail_sat_group = '0;
    for (int l = 0; l < LANES; l++) begin
      if (before_close[l]) begin
        if (used[l]) head_count = head_count + COUNT_W'(1);
        if (left_out[l]) head_untrusted = 1'b1;
        if (saturated[l] && !head_saturated) begin
          head_saturated = 1'b1;
          head_sat_group = in_result[l].side.group;
        end
        if (closes[l]) head_bunch = in_result[l].side.bunch;
      end else begin
        if (used[l]) tail_count = tail_count + COUNT_W'(1);
        if (left_out[l]) tail_untrusted = 1'b1;
        if (saturated[l] && !tail_saturated) begin
          tail_saturated = 1'b1;
          tail_sat_group = in_result[l].side.group;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_sum       <= '0;
      acc_count     <= '0;
      acc_untrusted <= 1'b0;
      acc_saturated <= 1'b0;
      acc_sat_group <= '0;
    end else if (close) begin
      acc_sum       <= tail_sum;
      acc_count     <= tail_count;
      acc_untrusted <= tail_untrusted;
      acc_saturated <= tail_saturated;
      acc_sat_group <= tail_sat_group;
    end else begin
      acc_sum       <= head_sum;
      acc_count     <= head_count;
      acc_untrusted <= head_untrusted;
      acc_saturated <= head_saturated;
      acc_sat_group <= head_sat_group;
    end
  end

  // CLOSED BUNCH
  logic closed_valid;
  logic [MU_SUM_W-1:0] closed_sum;
  logic [COUNT_W-1:0] closed_count;
  ulm_mu_bunch_t closed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      closed_valid <= 1'b0;
      sat_valid    <= 1'b0;
    end else begin
      closed_valid <= close;
      sat_valid    <= close && head_saturated;
    end
  end

  always_ff @(posedge clk) begin
    closed_sum   <= head_sum;
    closed_count <= head_count;
    closed       <= '{bunch: head_bunch, untrusted: head_untrusted};
    sat_group    <= head_sat_group;
    sat_bunch    <= head_bunch;
  end

  // AVERAGE
  logic average_valid;
  logic [PRODUCT_W-1:0] product;
  ulm_mu_bunch_t averaged;

  ulm_mu_mult #(
      .A_W    (MU_SUM_W),
      .B_W    (RECIP_W),
      .CHUNK_W(4),
      .TAG_W  ($bits(ulm_mu_bunch_t))
  ) u_average (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (closed_valid),
      .in_a       (closed_sum),
      .in_b       (reciprocal(closed_count)),
      .in_tag     (closed),
      .out_valid  (average_valid),
      .out_product(product),
      .out_tag    (averaged)
  );

  // ROUND AND SATURATE
  logic [SCALED_W-1:0] scaled;

  assign scaled = SCALED_W'((product + HALF) >> 16);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) out_valid <= 1'b0;
    else out_valid <= average_valid;
  end

  always_ff @(posedge clk) begin
    out_raw       <= (scaled > SCALED_W'(MU_SAT)) ? MU_SAT : MU_W'(scaled);
    out_bunch     <= averaged.bunch;
    out_untrusted <= averaged.untrusted;
  end

endmodule
