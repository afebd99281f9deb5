// Sequential divider for the pedestal, rounding half away from zero.
module ulm_afterglow_divider
  import ulm_pkg::*;
#(
    parameter int SUM_W   = 29,
    parameter int COUNT_W = 13
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      start,
    input  logic signed [  SUM_W-1:0] sum,
    input  logic        [COUNT_W-1:0] count,
    output logic                      done,
    output logic        [  MUC_W-1:0] quotient,
    output logic                      busy,
    output logic                      illegal    // state or step count upset
);

  localparam int NUM_W = SUM_W + 1;  // 2|S| + C
  localparam int DEN_W = COUNT_W + 1;  // 2C
  localparam int REM_W = DEN_W + 1;
  localparam int STEP_W = $clog2(NUM_W + 1);

  // Every code has even weight, so one flipped bit gives an unused code.
  typedef enum logic [2:0] {
    DIV_IDLE      = 3'b000,
    DIV_NUMERATOR = 3'b011,
    DIV_SHIFT     = 3'b101,
    DIV_SIGN      = 3'b110
  } div_state_e;

  div_state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic [STEP_W-1:0] step_next;
  logic step_parity_q;
  logic state_known;
  logic negative_q;
  logic [NUM_W-1:0] num_q;
  logic [DEN_W-1:0] den_q;
  logic [DEN_W-1:0] rem_q;
  logic [REM_W-1:0] rem_shifted;
  logic [REM_W-1:0] rem_trial;
  logic fits;
  logic [SUM_W-1:0] magnitude;

  assign magnitude = sum[SUM_W-1] ? SUM_W'(-sum) : SUM_W'(sum);
  assign rem_shifted = {rem_q, num_q[NUM_W-1]};
  assign rem_trial = rem_shifted - REM_W'(den_q);
  assign fits = rem_shifted >= REM_W'(den_q);

  // CONTROL
  always_comb begin
    step_next = step_q;
    if (state_q == DIV_IDLE && start) begin
      step_next = STEP_W'(NUM_W - 1);
    end else if (state_q == DIV_SHIFT) begin
      step_next = step_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q <= DIV_IDLE;
      step_q <= '0;
      step_parity_q <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      step_q <= step_next;
      step_parity_q <= ^step_next;
      case (state_q)
        DIV_IDLE: begin
          if (start) begin
            state_q <= DIV_NUMERATOR;
          end
        end
        DIV_NUMERATOR: begin
          state_q <= (den_q == '0) ? DIV_SIGN : DIV_SHIFT;
        end
        DIV_SHIFT: begin
          if (step_q == '0) begin
            state_q <= DIV_SIGN;
          end
        end
        DIV_SIGN: begin
          done <= 1'b1;
          state_q <= DIV_IDLE;
        end
        default: state_q <= DIV_IDLE;
      endcase
    end
  end

  // STATE CHECK
  // The step count is checked in every state, because a flip while idle would
  // shorten the next division.
  assign state_known = state_q inside {DIV_IDLE, DIV_NUMERATOR, DIV_SHIFT, DIV_SIGN};
  assign busy = state_q != DIV_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      illegal <= 1'b0;
    end else begin
      illegal <= !state_known || (^{step_parity_q, step_q}) || (done && state_q != DIV_IDLE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quotient <= '0;
    end else if (state_q == DIV_SIGN) begin
      quotient <= (den_q == '0) ? '0 : negative_q ? MUC_W'(-num_q) : MUC_W'(num_q);
    end
  end

  // DATA
  // The magnitude is registered before 2|S| + C is formed, so the negation and
  // the add each have a cycle of their own.
  always_ff @(posedge clk) begin
    case (state_q)
      DIV_IDLE: begin
        if (start) begin
          negative_q <= sum[SUM_W-1];
          num_q <= NUM_W'(magnitude);
          den_q <= {count, 1'b0};
          rem_q <= '0;
        end
      end
      DIV_NUMERATOR: begin
        num_q <= {num_q[SUM_W-1:0], 1'b0} + NUM_W'(den_q[DEN_W-1:1]);
      end
      DIV_SHIFT: begin
        rem_q <= DEN_W'(fits ? rem_trial : rem_shifted);
        num_q <= {num_q[NUM_W-2:0], fits};
      end
      default: ;
    endcase
  end

endmodule
