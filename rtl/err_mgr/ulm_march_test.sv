// March C- sequencer driving the self-test command of every RAM wrapper.
module ulm_march_test
  import ulm_pkg::*;
#(
    parameter int DEPTH = 2 * NUM_SLOTS  // largest RAM depth on the broadcast
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      start,
    output ulm_bist_t cmd,
    output logic      busy,
    output logic      done
);

  localparam logic [BIST_ADDR_W-1:0] LAST_ADDR = BIST_ADDR_W'(DEPTH - 1);

  typedef enum logic [3:0] {
    MARCH_IDLE   = 4'd0,
    MARCH_CLEAR  = 4'd1,
    MARCH_W0     = 4'd2,  // up w0
    MARCH_R0W1   = 4'd3,  // up r0 w1
    MARCH_R1W0   = 4'd4,  // up r1 w0
    MARCH_DR0W1  = 4'd5,  // down r0 w1
    MARCH_DR1W0  = 4'd6,  // down r1 w0
    MARCH_R0     = 4'd7,  // up r0
    MARCH_FINISH = 4'd8,
    MARCH_END    = 4'd9,
    MARCH_SETTLE = 4'd10
  } march_e;

  march_e                   state;
  logic   [BIST_ADDR_W-1:0] addr;
  logic                     write_step;  // second operation of a read-write element

  // ELEMENT PROPERTIES
  logic                     element_down;
  logic                     element_read;
  logic                     element_write;
  logic                     read_value;
  logic                     last_addr;
  logic                     element_end;

  always_comb begin
    element_down  = (state == MARCH_DR0W1) || (state == MARCH_DR1W0);
    element_read  = (state != MARCH_W0);
    element_write = (state != MARCH_R0);
    read_value    = (state == MARCH_R1W0) || (state == MARCH_DR1W0);
    last_addr     = element_down ? (addr == '0) : (addr == LAST_ADDR);
    element_end   = last_addr && (write_step || !(element_read && element_write));
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= MARCH_IDLE;
      addr       <= '0;
      write_step <= 1'b0;
      cmd        <= '0;
      busy       <= 1'b0;
      done       <= 1'b0;
    end else begin
      cmd.ce    <= 1'b0;
      cmd.we    <= 1'b0;
      cmd.check <= 1'b0;
      cmd.clear <= 1'b0;

      unique case (state)
        MARCH_IDLE: begin
          cmd <= '0;
          if (start) begin
            state      <= MARCH_CLEAR;
            busy       <= 1'b1;
            done       <= 1'b0;
            cmd.active <= 1'b1;
            cmd.clear  <= 1'b1;
          end
        end

        MARCH_CLEAR: begin
          state      <= MARCH_W0;
          addr       <= '0;
          write_step <= 1'b0;
        end

        MARCH_FINISH: begin
          // check of the final read, then release the RAMs
          state          <= MARCH_END;
          cmd.check      <= 1'b1;
          cmd.expect_bit <= 1'b0;
        end

        MARCH_END: begin
          state <= MARCH_SETTLE;
          cmd   <= '0;
        end

        // The wrappers receive the command one register stage later, so busy
        // is held for one more cycle and done rises with the last fail flags.
        MARCH_SETTLE: begin
          state <= MARCH_IDLE;
          busy  <= 1'b0;
          done  <= 1'b1;
        end

        default: begin
          cmd.ce   <= 1'b1;
          cmd.addr <= addr;

          // The check of a read rides on the write that follows it.
          if (element_read && !write_step) begin
            cmd.we         <= 1'b0;
            cmd.check      <= (state == MARCH_R0);
            cmd.expect_bit <= 1'b0;
          end else begin
            cmd.we         <= 1'b1;
            cmd.data       <= !read_value && (state != MARCH_W0);
            cmd.check      <= element_read;
            cmd.expect_bit <= read_value;
          end

          if (element_end) begin
            write_step <= 1'b0;
            if (state == MARCH_R0) begin
              state <= MARCH_FINISH;
            end else begin
              state <= march_e'(state + 4'd1);
              addr  <= ((state == MARCH_R1W0) || (state == MARCH_DR0W1)) ? LAST_ADDR : '0;
            end
          end else if (element_read && element_write && !write_step) begin
            write_step <= 1'b1;
          end else begin
            write_step <= 1'b0;
            addr       <= element_down ? addr - BIST_ADDR_W'(1) : addr + BIST_ADDR_W'(1);
          end
        end
      endcase
    end
  end

endmodule
