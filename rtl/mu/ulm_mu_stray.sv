// Median of the clean groups' mu integrals and the triplicated stray mask and strike counters.
module ulm_mu_stray
  import ulm_pkg::*;
  import ulm_mu_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             start,
    input  logic [NUM_GROUPS-1:0]            clean,
    input  logic [NUM_GROUPS-1:0][INT_W-1:0] mu_integral,
    input  logic [           3:0]            strikes,
    input  logic [           7:0]            fraction,
    input  logic [           5:0]            min_clean,
    output logic [NUM_GROUPS-1:0]            mask,
    output logic                             busy,
    output logic                             mismatch
);

  localparam int COMPARE_LANES = 4;  // groups ranked against all others per cycle
  localparam int SWEEPS = NUM_GROUPS / COMPARE_LANES;
  localparam int SWEEP_W = $clog2(SWEEPS);
  localparam int RANK_W = GROUP_W + 1;
  localparam int STRIKE_W = 4;
  localparam int LIMIT_W = INT_W + 8;

  typedef enum logic [2:0] {
    S_IDLE,
    S_RANK,
    S_SELECT,
    S_LIMIT_LOW,
    S_LIMIT_HIGH,
    S_BAND,
    S_UPDATE
  } state_e;

  typedef struct packed {
    logic [NUM_GROUPS-1:0] mask;
    logic [NUM_GROUPS-1:0][STRIKE_W-1:0] strikes;
  } stray_t;

  state_e state;
  logic [SWEEP_W-1:0] sweep;
  logic [NUM_GROUPS-1:0] clean_q;
  logic [COUNT_W-1:0] clean_count;
  logic [RANK_W-1:0] rank[NUM_GROUPS];
  logic [INT_W-1:0] median;
  logic [LIMIT_W-1:0] limit;
  logic [NUM_GROUPS-1:0] in_band;
  logic update_enable;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= S_IDLE;
      sweep <= '0;
    end else begin
      case (state)
        S_IDLE: if (start) state <= S_RANK;
        S_RANK: begin
          sweep <= sweep + SWEEP_W'(1);
          if (sweep == SWEEP_W'(SWEEPS - 1)) state <= S_SELECT;
        end
        S_SELECT: state <= S_LIMIT_LOW;
        S_LIMIT_LOW: state <= S_LIMIT_HIGH;
        S_LIMIT_HIGH: state <= S_BAND;
        S_BAND: state <= S_UPDATE;
        S_UPDATE: state <= S_IDLE;
        default: state <= S_IDLE;
      endcase
    end
  end

  assign busy = (state != S_IDLE);

  // CLEAN GROUPS
  logic [COUNT_W-1:0] count_now;

  always_comb begin
    count_now = '0;
    for (int g = 0; g < NUM_GROUPS; g++) count_now = count_now + COUNT_W'(clean[g]);
  end

  always_ff @(posedge clk) begin
    if (state == S_IDLE && start) begin
      clean_q       <= clean;
      clean_count   <= count_now;
      update_enable <= (count_now != '0) && (COUNT_W'(min_clean) <= count_now);
    end
  end

  // RANK SWEEP
  function automatic logic ranks_below(input logic [INT_W-1:0] other, input int other_index,
                                       input logic [INT_W-1:0] own, input int own_index);
    return (other < own) || ((other == own) && (other_index < own_index));
  endfunction

  always_ff @(posedge clk) begin
    if (state == S_IDLE) begin
      for (int g = 0; g < NUM_GROUPS; g++) rank[g] <= '0;
    end else if (state == S_RANK) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        logic [RANK_W-1:0] below;
        below = '0;
        for (int c = 0; c < COMPARE_LANES; c++) begin
          int other;
          other = int'(sweep) * COMPARE_LANES + c;
          if (clean_q[other] && ranks_below(mu_integral[other], other, mu_integral[g], g)) begin
            below = below + RANK_W'(1);
          end
        end
        rank[g] <= rank[g] + below;
      end
    end
  end

  // MEDIAN AND BAND
  logic [RANK_W-1:0] target;
  logic [ INT_W-1:0] median_now;

  assign target = RANK_W'((clean_count - COUNT_W'(1)) >> 1);

  always_comb begin
    median_now = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (clean_q[g] && rank[g] == target) median_now = median_now | mu_integral[g];
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      S_SELECT: median <= median_now;
      S_LIMIT_LOW: limit <= LIMIT_W'(median * fraction[3:0]);
      S_LIMIT_HIGH: limit <= limit + (LIMIT_W'(median * fraction[7:4]) << 4);
      S_BAND: begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          logic [INT_W-1:0] distance;
          distance = (mu_integral[g] > median) ? mu_integral[g] - median : median - mu_integral[g];
          in_band[g] <= (LIMIT_W'(distance) <= (limit >> 8));
        end
      end
      default: ;
    endcase
  end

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

  assign write = clear || (state == S_UPDATE && update_enable);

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
