// Median of the clean groups' mu integrals and the triplicated stray mask and strike counters.
module ulm_mu_stray
  import ulm_pkg::*;
  import ulm_mu_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             reinit,        // back to idle, mask and strikes kept
    input  logic                             start,
    input  logic                             commit,        // nibble ends without a fault
    input  logic [NUM_GROUPS-1:0]            clean,
    input  logic [NUM_GROUPS-1:0][INT_W-1:0] mu_integral,
    input  logic [NUM_GROUPS-1:0]            poisoned,      // integral failed parity
    input  logic [           3:0]            strikes,
    input  logic [           7:0]            fraction,
    input  logic [           5:0]            min_clean,
    output logic [NUM_GROUPS-1:0]            mask,
    output logic                             busy,
    output logic                             ready,         // waiting for the commit
    output logic                             illegal,
    output logic                             parity_event,
    output logic                             mismatch
);

  localparam int COMPARE_LANES = 4;  // groups ranked against all others per cycle
  localparam int SWEEPS = NUM_GROUPS / COMPARE_LANES;
  localparam int RANK_STEPS = SWEEPS + 2;  // select, compare and count stages
  localparam int STEP_W = $clog2(RANK_STEPS);
  localparam int SWEEP_W = $clog2(SWEEPS);
  localparam int RANK_W = GROUP_W + 1;
  localparam int STRIKE_W = 4;
  localparam int FRACTION_W = 8;
  localparam int DIGIT_W = 4;
  localparam int DIGITS = FRACTION_W / DIGIT_W;
  localparam int HALF_W = INT_W / 2;
  localparam int HALVES = 2;
  localparam int PART_W = HALF_W + DIGIT_W;
  // The sums carry one and two spare bits, so that a flipped product bit cannot wrap them and
  // hide from the residue check.
  localparam int HALF_PRODUCT_W = HALF_W + FRACTION_W + 1;
  localparam int LIMIT_W = INT_W + FRACTION_W + 2;
  localparam int BOUND_W = INT_W + 1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_RANK,
    S_SELECT,
    S_PRODUCTS,
    S_HALVES,
    S_LIMIT,
    S_BOUNDS_LOW,
    S_BOUNDS_HIGH,
    S_BAND,
    S_CHECK,
    S_UPDATE
  } state_e;

  typedef struct packed {
    logic [NUM_GROUPS-1:0] mask;
    logic [NUM_GROUPS-1:0][STRIKE_W-1:0] strikes;
  } stray_t;

  state_e state;
  logic [STEP_W-1:0] step;
  logic [NUM_GROUPS-1:0] clean_q;
  logic [COUNT_W-1:0] clean_count;
  logic [RANK_W-1:0] rank[NUM_GROUPS];
  logic [INT_W-1:0] median;
  logic [HALVES-1:0][FRACTION_W:0] fraction_q;  // parity on top
  logic [HALVES-1:0][DIGITS-1:0][PART_W-1:0] part;
  logic [HALVES-1:0][HALF_PRODUCT_W-1:0] half_product;
  logic [LIMIT_W-1:0] limit;
  logic [BOUND_W-1:0] band_low;
  logic [BOUND_W-1:0] band_high;
  logic [BOUND_W-1:0] band_low_check;  // copies read by the sum check
  logic [BOUND_W-1:0] band_high_check;
  logic high_carry;
  logic low_borrow;
  logic [NUM_GROUPS-1:0] in_band;
  logic in_band_parity;
  logic update_enable;

  // CONTROL
  typedef struct packed {
    state_e state;
    logic [STEP_W-1:0] step;
  } control_t;

  control_t control;
  control_t control_next;
  logic control_error;

  always_comb begin
    control_next = control;
    case (state)
      S_IDLE: begin
        control_next.step = '0;
        if (start) control_next.state = S_RANK;
      end
      S_RANK: begin
        control_next.step = step + STEP_W'(1);
        if (step == STEP_W'(RANK_STEPS - 1)) control_next.state = S_SELECT;
      end
      S_SELECT: control_next.state = S_PRODUCTS;
      S_PRODUCTS: control_next.state = S_HALVES;
      S_HALVES: control_next.state = S_LIMIT;
      S_LIMIT: control_next.state = S_BOUNDS_LOW;
      S_BOUNDS_LOW: control_next.state = S_BOUNDS_HIGH;
      S_BOUNDS_HIGH: control_next.state = S_BAND;
      S_BAND: control_next.state = S_CHECK;
      S_CHECK: control_next.state = S_UPDATE;
      S_UPDATE: if (commit) control_next.state = S_IDLE;
      default: control_next.state = S_IDLE;
    endcase
  end

  ulm_mu_parity_reg #(
      .WIDTH($bits(control_t)),
      .RESET({S_IDLE, STEP_W'(0)})
  ) u_control (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear || reinit),
      .d    (control_next),
      .q    (control),
      .error(control_error)
  );

  assign state = control.state;
  assign step  = control.step;
  assign busy  = (state != S_IDLE);
  assign ready = (state == S_UPDATE);

  // The step stays at RANK_STEPS from the select to the update.
  always_comb begin
    illegal = control_error;
    case (state)
      S_IDLE, S_RANK: ;
      S_SELECT, S_PRODUCTS, S_HALVES, S_LIMIT, S_BOUNDS_LOW, S_BOUNDS_HIGH, S_BAND, S_CHECK, S_UPDATE:
      if (step != STEP_W'(RANK_STEPS)) illegal = 1'b1;
      default: illegal = 1'b1;
    endcase
    if (state == S_RANK && step >= STEP_W'(RANK_STEPS)) illegal = 1'b1;
  end

  // CLEAN GROUPS
  logic [COUNT_W-1:0] count_now;

  always_comb begin
    count_now = '0;
    for (int g = 0; g < NUM_GROUPS; g++) count_now = count_now + COUNT_W'(clean[g]);
  end

  logic clean_parity;

  always_ff @(posedge clk) begin
    if (state == S_IDLE && start) begin
      logic enable;
      enable = (count_now != '0) && (COUNT_W'(min_clean) <= count_now);
      clean_q       <= clean;
      clean_count   <= count_now;
      update_enable <= enable;
      clean_parity  <= ^{clean, count_now, enable};
    end
  end

  // RANK SWEEP
  // A sweep selects four groups, compares them with every group and counts, one cycle each.
  // The integrals must hold still until the band test, which they do once the lanes drain.
  function automatic logic ranks_below(input logic [INT_W-1:0] other, input int other_index,
                                       input logic [INT_W-1:0] own, input int own_index);
    return (other < own) || ((other == own) && (other_index < own_index));
  endfunction

  // The sweep in the compare stage and the count enable follow from the step, which has parity,
  // so that no unchecked register steers the ranks.
  logic [SWEEP_W-1:0] select_sweep;
  logic [COMPARE_LANES-1:0] select_clean;
  logic [COMPARE_LANES-1:0][INT_W-1:0] selected;
  logic compare_valid;
  logic [NUM_GROUPS-1:0][COMPARE_LANES-1:0] below;

  assign select_sweep  = SWEEP_W'(step - STEP_W'(1));
  assign compare_valid = (state == S_RANK) && (step >= STEP_W'(2));

  always_ff @(posedge clk) begin
    for (int c = 0; c < COMPARE_LANES; c++) begin
      select_clean[c] <= clean_q[int'(SWEEP_W'(step))*COMPARE_LANES+c];
      selected[c]     <= mu_integral[int'(SWEEP_W'(step))*COMPARE_LANES+c];
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < COMPARE_LANES; c++) begin
        below[g][c] <= select_clean[c] &&
            ranks_below(selected[c], int'(select_sweep) * COMPARE_LANES + c, mu_integral[g], g);
      end
    end
  end

  logic [NUM_GROUPS-1:0] rank_parity;

  always_ff @(posedge clk) begin
    if (state == S_IDLE) begin
      for (int g = 0; g < NUM_GROUPS; g++) rank[g] <= '0;
      rank_parity <= '0;
    end else if (compare_valid) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        logic [RANK_W-1:0] count;
        logic [RANK_W-1:0] total;
        count = '0;
        for (int c = 0; c < COMPARE_LANES; c++) count = count + RANK_W'(below[g][c]);
        total = rank[g] + count;
        rank[g] <= total;
        rank_parity[g] <= ^total;
      end
    end
  end

  // MEDIAN AND BAND
  // Synthesis builds ripple adders. The limit and the band bounds are therefore formed from
  // 16-bit halves over several cycles. The band test compares each integral with median - limit and
  // median + limit. The limit never exceeds the median, so the low bound stays positive.
  logic [RANK_W-1:0] target;
  logic [ INT_W-1:0] median_now;
  logic [ INT_W-1:0] half_width;

  assign target = RANK_W'((clean_count - COUNT_W'(1)) >> 1);
  assign half_width = INT_W'(limit >> FRACTION_W);

  always_comb begin
    median_now = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (clean_q[g] && rank[g] == target) median_now = median_now | mu_integral[g];
    end
  end

  logic median_parity;

  always_ff @(posedge clk) begin
    if (state == S_SELECT) median_parity <= ^median_now;
  end

  // Each half of the median is multiplied by its own registered copy of the fraction, because the
  // voted setting drove every partial product and missed the clock. The copies carry the setting's
  // parity and are checked as working words.
  logic fraction_error;

  always_ff @(posedge clk) begin
    for (int h = 0; h < HALVES; h++) fraction_q[h] <= {^fraction, fraction};
  end

  always_comb begin
    fraction_error = 1'b0;
    for (int h = 0; h < HALVES; h++) fraction_error = fraction_error || (^fraction_q[h]);
  end

  always_ff @(posedge clk) begin
    case (state)
      S_SELECT: median <= median_now;
      S_PRODUCTS: begin
        for (int h = 0; h < HALVES; h++) begin
          for (int d = 0; d < DIGITS; d++) begin
            part[h][d] <= median[h*HALF_W+:HALF_W] * fraction_q[h][d*DIGIT_W+:DIGIT_W];
          end
        end
      end
      S_HALVES: begin
        for (int h = 0; h < HALVES; h++) begin
          half_product[h] <= HALF_PRODUCT_W'(part[h][0]) + (HALF_PRODUCT_W'(part[h][1]) << DIGIT_W);
        end
      end
      S_LIMIT:  limit <= LIMIT_W'(half_product[0]) + (LIMIT_W'(half_product[1]) << HALF_W);
      S_BOUNDS_LOW: begin
        {high_carry, band_high[HALF_W-1:0]} <= (HALF_W + 1)'(median[HALF_W-1:0])
            + (HALF_W + 1)'(half_width[HALF_W-1:0]);
        {low_borrow, band_low[HALF_W-1:0]} <= (HALF_W + 1)'(median[HALF_W-1:0])
            - (HALF_W + 1)'(half_width[HALF_W-1:0]);
      end
      S_BOUNDS_HIGH: begin
        band_high[BOUND_W-1:HALF_W] <= (HALF_W + 1)'(median[INT_W-1:HALF_W])
            + (HALF_W + 1)'(half_width[INT_W-1:HALF_W]) + (HALF_W + 1)'(high_carry);
        band_low[BOUND_W-1:HALF_W] <= (HALF_W + 1)'(median[INT_W-1:HALF_W])
            - (HALF_W + 1)'(half_width[INT_W-1:HALF_W]) - (HALF_W + 1)'(low_borrow);
      end
      S_BAND: begin
        logic [NUM_GROUPS-1:0] band;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          band[g] = (BOUND_W'(mu_integral[g]) >= band_low)
              && (BOUND_W'(mu_integral[g]) <= band_high);
        end
        in_band <= band;
        in_band_parity <= ^band;
      end
      default:  ;
    endcase
  end

  // RANK CHECK
  // The clean groups' ranks are a permutation of 0 to n - 1, so they add up to n(n - 1)/2. One
  // flipped bit in a select or compare register moves ranks in one direction only, which changes
  // the sum. The sum is formed over three states while the ranks hold still.
  localparam int PARTS = NUM_GROUPS / COMPARE_LANES;
  localparam int PART_SUM_W = RANK_W + 2;
  localparam int RANK_SUM_W = 2 * RANK_W;

  logic [PARTS-1:0][PART_SUM_W-1:0] rank_part;
  logic [RANK_SUM_W-1:0] rank_sum;
  logic rank_sum_error;

  always_ff @(posedge clk) begin
    case (state)
      S_SELECT: begin
        for (int p = 0; p < PARTS; p++) begin
          logic [PART_SUM_W-1:0] total;
          total = '0;
          for (int c = 0; c < COMPARE_LANES; c++) begin
            if (clean_q[p*COMPARE_LANES+c]) total = total + PART_SUM_W'(rank[p*COMPARE_LANES+c]);
          end
          rank_part[p] <= total;
        end
      end
      S_PRODUCTS: begin
        logic [RANK_SUM_W-1:0] total;
        total = '0;
        for (int p = 0; p < PARTS; p++) total = total + RANK_SUM_W'(rank_part[p]);
        rank_sum <= total;
      end
      S_HALVES: begin
        rank_sum_error <= {rank_sum, 1'b0}
            != (RANK_SUM_W + 1)'(clean_count) * ((RANK_SUM_W + 1)'(clean_count) - (RANK_SUM_W + 1)'(1));
      end
      default: ;
    endcase
  end

  // LIMIT AND BAND CHECK
  // The limit is checked by its residue modulo 3 against median * fraction, in both states that
  // read it. One flipped bit changes a value by a power of 2, which 3 never divides. The bounds
  // must add up to twice the median, which is checked one half per cycle to keep the adder short.
  // Base-4 digits are added pairwise in a tree of residue adders, since 4 leaves 1 modulo 3.
  localparam int RESIDUE_LEVELS = $clog2(LIMIT_W / 2);
  localparam int RESIDUE_DIGITS = 2 ** RESIDUE_LEVELS;  // padded to a power of two

  function automatic logic [1:0] add3(input logic [1:0] a, input logic [1:0] b);
    logic [2:0] total;
    total = 3'(a) + 3'(b);
    return (total >= 3'd3) ? 2'(total - 3'd3) : total[1:0];
  endfunction

  function automatic logic [1:0] residue3(input logic [LIMIT_W-1:0] value);
    logic [2*RESIDUE_DIGITS-1:0] padded;
    logic [1:0] digit[RESIDUE_DIGITS];
    padded = (2 * RESIDUE_DIGITS)'(value);
    for (int i = 0; i < RESIDUE_DIGITS; i++) digit[i] = add3(padded[2*i+:2], 2'd0);
    for (int level = 1; level <= RESIDUE_LEVELS; level++) begin
      for (int i = 0; i < (RESIDUE_DIGITS >> level); i++) digit[i] = add3(digit[2*i], digit[2*i+1]);
    end
    return digit[0];
  endfunction

  logic [1:0] limit_residue;
  logic [1:0] median_residue;
  logic [1:0] fraction_residue;
  logic [1:0] product_residue;
  logic limit_error;
  logic bound_carry;
  logic bound_error;

  assign limit_residue    = residue3(limit);
  assign median_residue   = residue3(LIMIT_W'(median));
  assign fraction_residue = residue3(LIMIT_W'(fraction));

  always_comb begin
    logic [3:0] product;
    product = 4'(median_residue) * 4'(fraction_residue);
    product_residue = residue3(LIMIT_W'(product));
  end

  // The sum check reads copies of the bounds taken one cycle after them, because the bounds drive
  // every band compare and their fan-out made the check miss the clock. The band test reads the
  // low halves after their copies were taken, so it also compares them with the copies.
  always_ff @(posedge clk) begin
    band_low_check  <= band_low;
    band_high_check <= band_high;
  end

  always_ff @(posedge clk) begin
    case (state)
      S_BOUNDS_LOW: limit_error <= limit_residue != product_residue;
      S_BOUNDS_HIGH: limit_error <= limit_error || (limit_residue != product_residue);
      S_BAND: begin
        logic [HALF_W:0] total;
        total = (HALF_W + 1)'(band_high_check[HALF_W-1:0]) + (HALF_W + 1)'(band_low_check[HALF_W-1:0]);
        bound_carry <= total[HALF_W];
        bound_error <= (total[HALF_W-1:0] != {median[HALF_W-2:0], 1'b0})
            || (band_high_check[HALF_W-1:0] != band_high[HALF_W-1:0])
            || (band_low_check[HALF_W-1:0] != band_low[HALF_W-1:0]);
      end
      S_CHECK: begin
        logic [HALF_W:0] total;
        total = band_high_check[BOUND_W-1:HALF_W] + band_low_check[BOUND_W-1:HALF_W]
            + (HALF_W + 1)'(bound_carry);
        bound_error <= bound_error || (total != median[INT_W-1:HALF_W-1]);
      end
      default: ;
    endcase
  end

  // WORKING STATE CHECK
  // Each word is checked in the states that read it. A failure, or a clean group whose
  // integral fails parity during the run, skips the update of this readout.
  logic [NUM_GROUPS-1:0] rank_error;
  logic working_error;
  logic working_failed;
  logic skip;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) rank_error[g] = ^{rank[g], rank_parity[g]};
    working_error = 1'b0;
    if (busy && ^{clean_q, clean_count, update_enable, clean_parity}) working_error = 1'b1;
    if ((state == S_RANK || state == S_SELECT) && (rank_error != '0)) working_error = 1'b1;
    if ((state == S_PRODUCTS || state == S_BOUNDS_LOW || state == S_BOUNDS_HIGH)
        && ^{median, median_parity}) begin
      working_error = 1'b1;
    end
    if (state == S_PRODUCTS && fraction_error) working_error = 1'b1;
    if (state == S_UPDATE && ^{in_band, in_band_parity}) working_error = 1'b1;
    if (state inside {S_LIMIT, S_BOUNDS_LOW, S_BOUNDS_HIGH, S_BAND, S_CHECK, S_UPDATE} && rank_sum_error) begin
      working_error = 1'b1;
    end
    if (state inside {S_BOUNDS_HIGH, S_BAND, S_CHECK, S_UPDATE} && limit_error) working_error = 1'b1;
    if (state == S_UPDATE && bound_error) working_error = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || reinit || (state == S_IDLE)) working_failed <= 1'b0;
    else if (working_error) working_failed <= 1'b1;
  end

  assign parity_event = working_error && !working_failed;
  assign skip = working_failed || working_error || ((poisoned & clean_q) != '0);

  // STRIKE UPDATE
  stray_t current;
  stray_t updated;
  logic   write;

  always_comb begin
    updated = current;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      logic [STRIKE_W:0] next_count;
      logic moves;
      next_count = {1'b0, current.strikes[g]} + (STRIKE_W + 1)'(1);
      moves = current.mask[g] ? in_band[g] : !in_band[g];
      if (clean_q[g]) begin
        if (strikes == '0) begin
          updated.mask[g] = 1'b0;
          updated.strikes[g] = '0;
        end else if (!moves) begin
          updated.strikes[g] = '0;
        end else if (next_count == {1'b0, strikes}) begin
          updated.mask[g] = !current.mask[g];
          updated.strikes[g] = '0;
        end else begin
          updated.strikes[g] = next_count[STRIKE_W-1:0];
        end
      end
    end
  end

  assign write = clear || (state == S_UPDATE && commit && update_enable && !skip);

  ulm_tmr_reg #(
      .WIDTH($bits(stray_t))
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (write),
      .wdata   (clear ? '0 : updated),
      .q       (current),
      .mismatch(mismatch)
  );

  assign mask = current.mask;

endmodule
