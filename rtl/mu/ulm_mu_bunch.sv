// Per-bunch sums of the used groups, reciprocal averages of the bunch and its template classes.
(* keep_hierarchy = "yes" *)
module ulm_mu_bunch
  import ulm_pkg::*;
  import ulm_mu_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  ulm_mu_result_t                  in_result    [LANES],
    input  logic           [     LANES-1:0] in_suspect,             // lane copies disagree
    input  logic           [NUM_GROUPS-1:0] valid_groups,
    input  logic           [NUM_GROUPS-1:0][TPL_W-1:0] template_sel,
    output logic                            out_valid,
    output logic           [   BUNCH_W-1:0] out_bunch,
    output logic           [      MU_W-1:0] out_raw,
    output logic                            out_untrusted,
    output ulm_cls_t                        out_class,
    output logic                            sat_valid,
    output logic           [   GROUP_W-1:0] sat_group,
    output logic           [   BUNCH_W-1:0] sat_bunch
);

  localparam int PRODUCT_W = MU_SUM_W + RECIP_W;
  localparam int SCALED_W = PRODUCT_W - 16;
  localparam logic [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) << 15;

  // CLASS MASKS
  // The masks are registered from the nibble's selection, so the class decode stays off the lane
  // sums. A lane counts in class t when it counts in the bunch and its group selects template t.
  logic [NUM_TEMPLATES-1:0][NUM_GROUPS-1:0] class_groups;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        class_groups[t][g] <= template_sel[g] == TPL_W'(t);
      end
    end
  end

  // LANE CONTRIBUTIONS
  logic [LANES-1:0] used;
  logic [NUM_TEMPLATES-1:0][LANES-1:0] class_used;
  logic [LANES-1:0] left_out;
  logic [LANES-1:0] saturated;
  logic [LANES-1:0] closes;
  logic [LANES-1:0] before_close;  // lane belongs to the bunch that closes
  logic close;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic nibble_valid;
      logic gain_bad;  // left out and untrusted, whatever the group's validity
      nibble_valid = in_result[l].valid && valid_groups[in_result[l].side.group];
      gain_bad = in_result[l].valid && in_result[l].side.gain_bad;
      used[l] = nibble_valid && !in_result[l].side.excluded && !in_result[l].side.zero && !gain_bad;
      left_out[l] = (nibble_valid && (in_result[l].side.excluded || in_result[l].side.zero))
          || gain_bad || in_suspect[l];
      saturated[l] = nibble_valid && !in_result[l].side.excluded && in_result[l].side.zero
          && !gain_bad;
      closes[l] = in_result[l].valid && in_result[l].side.last;
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        class_used[t][l] = used[l] && class_groups[t][in_result[l].side.group];
      end
    end
    close = |closes;
    for (int l = 0; l < LANES; l++) begin
      before_close[l] = 1'b1;
      for (int k = 0; k < l; k++) if (closes[k]) before_close[l] = 1'b0;
    end
  end

  // LANE SUMS
  // The lanes are summed into head (bunch that closes) and tail (next bunch) parts one cycle
  // before the accumulator, to keep the lane adders off the accumulator loop.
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

  logic [LANES-1:0][MU_SUM_W-1:0] head_part;
  logic [LANES-1:0][MU_SUM_W-1:0] tail_part;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      head_part[l] = (used[l] && before_close[l]) ? MU_SUM_W'(in_result[l].mu) : '0;
      tail_part[l] = (used[l] && !before_close[l]) ? MU_SUM_W'(in_result[l].mu) : '0;
    end
  end

  always_comb begin
    head_sum = '0;
    tail_sum = '0;
    for (int l = 0; l < LANES; l++) begin
      head_sum = head_sum + head_part[l];
      tail_sum = tail_sum + tail_part[l];
    end
  end

  always_comb begin
    head_count = '0;
    head_untrusted = 1'b0;
    head_saturated = 1'b0;
    head_sat_group = '0;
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

  // CLASS LANE SUMS
  logic [NUM_TEMPLATES-1:0][MU_SUM_W-1:0] head_class_sum;
  logic [NUM_TEMPLATES-1:0][COUNT_W-1:0] head_class_count;
  logic [NUM_TEMPLATES-1:0][MU_SUM_W-1:0] tail_class_sum;
  logic [NUM_TEMPLATES-1:0][COUNT_W-1:0] tail_class_count;

  logic [NUM_TEMPLATES-1:0][LANES-1:0][MU_SUM_W-1:0] head_class_part;
  logic [NUM_TEMPLATES-1:0][LANES-1:0][MU_SUM_W-1:0] tail_class_part;

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int l = 0; l < LANES; l++) begin
        head_class_part[t][l] = (class_used[t][l] && before_close[l])
            ? MU_SUM_W'(in_result[l].mu) : '0;
        tail_class_part[t][l] = (class_used[t][l] && !before_close[l])
            ? MU_SUM_W'(in_result[l].mu) : '0;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      head_class_sum[t]   = '0;
      head_class_count[t] = '0;
      tail_class_sum[t]   = '0;
      tail_class_count[t] = '0;
      for (int l = 0; l < LANES; l++) begin
        head_class_sum[t]   = head_class_sum[t] + head_class_part[t][l];
        tail_class_sum[t]   = tail_class_sum[t] + tail_class_part[t][l];
        head_class_count[t] = head_class_count[t] + COUNT_W'(class_used[t][l] && before_close[l]);
        tail_class_count[t] = tail_class_count[t] + COUNT_W'(class_used[t][l] && !before_close[l]);
      end
    end
  end

  logic step_close;
  logic [MU_SUM_W-1:0] step_head_sum;
  logic [COUNT_W-1:0] step_head_count;
  logic step_head_untrusted;
  logic step_head_saturated;
  logic [GROUP_W-1:0] step_head_sat_group;
  logic [BUNCH_W-1:0] step_head_bunch;
  logic [MU_SUM_W-1:0] step_tail_sum;
  logic [COUNT_W-1:0] step_tail_count;
  logic step_tail_untrusted;
  logic step_tail_saturated;
  logic [GROUP_W-1:0] step_tail_sat_group;
  logic [NUM_TEMPLATES-1:0][MU_SUM_W-1:0] step_head_class_sum;
  logic [NUM_TEMPLATES-1:0][COUNT_W-1:0] step_head_class_count;
  logic [NUM_TEMPLATES-1:0][MU_SUM_W-1:0] step_tail_class_sum;
  logic [NUM_TEMPLATES-1:0][COUNT_W-1:0] step_tail_class_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      step_close            <= 1'b0;
      step_head_sum         <= '0;
      step_head_count       <= '0;
      step_head_untrusted   <= 1'b0;
      step_head_saturated   <= 1'b0;
      step_tail_sum         <= '0;
      step_tail_count       <= '0;
      step_tail_untrusted   <= 1'b0;
      step_tail_saturated   <= 1'b0;
      step_head_class_sum   <= '0;
      step_head_class_count <= '0;
      step_tail_class_sum   <= '0;
      step_tail_class_count <= '0;
    end else begin
      step_close            <= close;
      step_head_sum         <= head_sum;
      step_head_count       <= head_count;
      step_head_untrusted   <= head_untrusted;
      step_head_saturated   <= head_saturated;
      step_tail_sum         <= tail_sum;
      step_tail_count       <= tail_count;
      step_tail_untrusted   <= tail_untrusted;
      step_tail_saturated   <= tail_saturated;
      step_head_class_sum   <= head_class_sum;
      step_head_class_count <= head_class_count;
      step_tail_class_sum   <= tail_class_sum;
      step_tail_class_count <= tail_class_count;
    end
  end

  always_ff @(posedge clk) begin
    step_head_sat_group <= head_sat_group;
    step_head_bunch     <= head_bunch;
    step_tail_sat_group <= tail_sat_group;
  end

  // ACCUMULATE
  logic [MU_SUM_W-1:0] acc_sum;
  logic [COUNT_W-1:0] acc_count;
  logic acc_untrusted;
  logic acc_saturated;
  logic [GROUP_W-1:0] acc_sat_group;

  logic [MU_SUM_W-1:0] bunch_sum;
  logic [COUNT_W-1:0] bunch_count;
  logic bunch_untrusted;
  logic bunch_saturated;
  logic [GROUP_W-1:0] bunch_sat_group;

  assign bunch_sum = acc_sum + step_head_sum;
  assign bunch_count = acc_count + step_head_count;
  assign bunch_untrusted = acc_untrusted || step_head_untrusted;
  assign bunch_saturated = acc_saturated || step_head_saturated;
  assign bunch_sat_group = acc_saturated ? acc_sat_group : step_head_sat_group;

  logic [NUM_TEMPLATES-1:0][MU_SUM_W-1:0] acc_class_sum;
  logic [NUM_TEMPLATES-1:0][ COUNT_W-1:0] acc_class_count;
  logic [NUM_TEMPLATES-1:0][MU_SUM_W-1:0] bunch_class_sum;
  logic [NUM_TEMPLATES-1:0][ COUNT_W-1:0] bunch_class_count;

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      bunch_class_sum[t]   = acc_class_sum[t] + step_head_class_sum[t];
      bunch_class_count[t] = acc_class_count[t] + step_head_class_count[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_sum         <= '0;
      acc_count       <= '0;
      acc_untrusted   <= 1'b0;
      acc_saturated   <= 1'b0;
      acc_sat_group   <= '0;
      acc_class_sum   <= '0;
      acc_class_count <= '0;
    end else if (step_close) begin
      acc_sum         <= step_tail_sum;
      acc_count       <= step_tail_count;
      acc_untrusted   <= step_tail_untrusted;
      acc_saturated   <= step_tail_saturated;
      acc_sat_group   <= step_tail_sat_group;
      acc_class_sum   <= step_tail_class_sum;
      acc_class_count <= step_tail_class_count;
    end else begin
      acc_sum         <= bunch_sum;
      acc_count       <= bunch_count;
      acc_untrusted   <= bunch_untrusted;
      acc_saturated   <= bunch_saturated;
      acc_sat_group   <= bunch_sat_group;
      acc_class_sum   <= bunch_class_sum;
      acc_class_count <= bunch_class_count;
    end
  end

  // CLOSED BUNCH
  logic closed_valid;
  logic [MU_SUM_W-1:0] closed_sum;
  logic [COUNT_W-1:0] closed_count;
  logic [NUM_TEMPLATES-1:0][MU_SUM_W-1:0] closed_class_sum;
  logic [NUM_TEMPLATES-1:0][COUNT_W-1:0] closed_class_count;
  ulm_mu_bunch_t closed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      closed_valid <= 1'b0;
      sat_valid    <= 1'b0;
    end else begin
      closed_valid <= step_close;
      sat_valid    <= step_close && bunch_saturated;
    end
  end

  always_ff @(posedge clk) begin
    closed_sum         <= bunch_sum;
    closed_count       <= bunch_count;
    closed_class_sum   <= bunch_class_sum;
    closed_class_count <= bunch_class_count;
    closed             <= '{bunch: step_head_bunch, untrusted: bunch_untrusted};
    sat_group          <= bunch_sat_group;
    sat_bunch          <= step_head_bunch;
  end

  // RECIPROCAL
  logic recip_valid;
  logic [MU_SUM_W-1:0] recip_sum;
  logic [RECIP_W-1:0] recip;
  ulm_mu_bunch_t recip_bunch;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) recip_valid <= 1'b0;
    else recip_valid <= closed_valid;
  end

  always_ff @(posedge clk) begin
    recip_sum   <= closed_sum;
    recip       <= group_reciprocal(closed_count);
    recip_bunch <= closed;
  end

  // An empty class is given the bunch's own sum and count, so that its average comes out as raw
  // mu through the same multiply and rounding.
  logic [NUM_TEMPLATES-1:0][MU_SUM_W-1:0] recip_class_sum;
  logic [NUM_TEMPLATES-1:0][ RECIP_W-1:0] recip_class;
  logic [NUM_TEMPLATES-1:0][ COUNT_W-1:0] recip_class_count;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      if (closed_class_count[t] == '0) begin
        recip_class_sum[t] <= closed_sum;
        recip_class[t]     <= group_reciprocal(closed_count);
      end else begin
        recip_class_sum[t] <= closed_class_sum[t];
        recip_class[t]     <= group_reciprocal(closed_class_count[t]);
      end
      recip_class_count[t] <= closed_class_count[t];
    end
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
      .rst_n      (rst_n && !clear),
      .in_valid   (recip_valid),
      .in_a       (recip_sum),
      .in_b       (recip),
      .in_tag     (recip_bunch),
      .out_valid  (average_valid),
      .out_product(product),
      .out_tag    (averaged)
  );

  // CLASS AVERAGES
  // The class multipliers run in step with the bunch's own, so their valid outputs are not read.
  logic [NUM_TEMPLATES-1:0][PRODUCT_W-1:0] class_product;
  logic [NUM_TEMPLATES-1:0][COUNT_W-1:0] averaged_class_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_TEMPLATES-1:0] class_average_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar t = 0; t < NUM_TEMPLATES; t++) begin : g_class
    ulm_mu_mult #(
        .A_W    (MU_SUM_W),
        .B_W    (RECIP_W),
        .CHUNK_W(4),
        .TAG_W  (COUNT_W)
    ) u_average (
        .clk        (clk),
        .rst_n      (rst_n && !clear),
        .in_valid   (recip_valid),
        .in_a       (recip_class_sum[t]),
        .in_b       (recip_class[t]),
        .in_tag     (recip_class_count[t]),
        .out_valid  (class_average_valid[t]),
        .out_product(class_product[t]),
        .out_tag    (averaged_class_count[t])
    );
  end

  // ROUND AND SATURATE
  logic [SCALED_W-1:0] scaled;
  logic [NUM_TEMPLATES-1:0][SCALED_W-1:0] class_scaled;

  assign scaled = SCALED_W'((product + HALF) >> 16);

  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      class_scaled[t] = SCALED_W'((class_product[t] + HALF) >> 16);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) out_valid <= 1'b0;
    else out_valid <= average_valid;
  end

  always_ff @(posedge clk) begin
    out_raw       <= (scaled > SCALED_W'(MU_SAT)) ? MU_SAT : MU_W'(scaled);
    out_bunch     <= averaged.bunch;
    out_untrusted <= averaged.untrusted;
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      out_class.a[t] <= (class_scaled[t] > SCALED_W'(MU_SAT)) ? MU_SAT : MU_W'(class_scaled[t]);
      out_class.n[t] <= CLS_N_W'(averaged_class_count[t]);
    end
  end

endmodule
