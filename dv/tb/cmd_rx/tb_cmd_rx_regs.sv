// Register file stand-in: answers reads 1 to 8 cycles after rd.
module tb_cmd_rx_regs
  import ulm_pkg::*;
#(
    parameter logic [CHIP_ID_W-1:0] CHIP = '0
) (
    input logic clk,
    input logic rst_n,
    ulm_reg_if.slave reg_bus
);

  logic [REG_DATA_W-1:0] mem       [1 << REG_ADDR_W];
  int                    wait_left;
  int                    delay;
  logic [REG_DATA_W-1:0] answer;

  function automatic logic [REG_DATA_W-1:0] init_word(input logic [REG_ADDR_W-1:0] addr);
    return (32'h9E37_79B9 * (32'(addr) + 32'd1)) ^ {27'd0, CHIP};
  endfunction

  initial begin
    for (int a = 0; a < (1 << REG_ADDR_W); a++) mem[a] = init_word(REG_ADDR_W'(a));
  end

  always @(posedge clk) begin
    reg_bus.rvalid <= 1'b0;
    if (!rst_n) begin
      wait_left <= 0;
    end else begin
      if (reg_bus.wr) mem[reg_bus.addr] <= reg_bus.wdata;
      if (reg_bus.rd) begin
        delay = int'($urandom_range(1, 8));
        if (delay == 1) begin
          reg_bus.rvalid <= 1'b1;
          reg_bus.rdata  <= mem[reg_bus.addr];
        end
        wait_left <= delay - 1;
        answer    <= mem[reg_bus.addr];
      end else if (wait_left == 1) begin
        reg_bus.rvalid <= 1'b1;
        reg_bus.rdata  <= answer;
        wait_left      <= 0;
      end else if (wait_left > 1) begin
        wait_left <= wait_left - 1;
      end
    end
  end

endmodule
