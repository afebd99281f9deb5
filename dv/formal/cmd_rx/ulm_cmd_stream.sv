// Command line carrying two frames with idle around them and at most one flipped bit.
module ulm_cmd_stream
  import ulm_pkg::*;
#(
    parameter int POS_W = 8,
    parameter int TAIL_CROSSINGS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic xing,
    input logic [CHIP_ID_W-1:0] chip_id,
    // stream choice, taken while in reset
    input logic [1:0][2:0] kind_in,
    input logic [1:0][CHIP_ID_W-1:0] chip_in,
    input logic [1:0][REG_ADDR_W-1:0] addr_in,
    input logic [1:0][REG_DATA_W-1:0] data_in,  // low bits are the number of a step
    input logic [POS_W-1:0] pre_in,  // idle crossings before frame 0, past the guard
    input logic [POS_W-1:0] gap_in,  // idle crossings between frames
    input logic flip_in,
    input logic [POS_W-1:0] flip_pos_in,  // crossing of the flipped bit
    // line
    output logic cmd_in,
    output logic [POS_W-1:0] position,  // crossing number from 0
    output logic [1:0] frame_end,  // last bit of frame k on the line
    output logic tail_end,  // TAIL_CROSSINGS after the last bit of frame 1
    output logic flip,
    // command that each frame gives this chip, empty for another chip's register access
    output logic [1:0][3:0] exp_fast,  // {nibble_start, soft_reset, ecr, bcr}
    output logic [1:0] exp_wr,
    output logic [1:0] exp_rd,
    output logic [1:0][REG_ADDR_W-1:0] exp_addr,
    output logic [1:0][REG_DATA_W-1:0] exp_data,
    output logic [1:0] exp_scan,
    output logic [1:0][STEP_W-1:0] exp_step,
    output logic [1:0] exp_taken  // acted on when no bit is flipped
);

  localparam int FRAME_MAX = 64;
  localparam int LINE_BITS = 1 << POS_W;
  localparam int FAST_BITS = 8;
  localparam int WRITE_BITS = 64;
  localparam int READ_BITS = 32;
  localparam int GROUP_BITS = 8;
  localparam int WRITE_PAYLOAD = 49;
  localparam int READ_PAYLOAD = 21;
  localparam int STEP_PADS = 4;
  localparam int READ_GAP_MIN = 36;  // between the last bits of two accepted reads

  localparam logic [2:0] KIND_BCR = 3'd0;
  localparam logic [2:0] KIND_ECR = 3'd1;
  localparam logic [2:0] KIND_SRESET = 3'd2;
  localparam logic [2:0] KIND_NSTART = 3'd3;
  localparam logic [2:0] KIND_WRITE = 3'd4;
  localparam logic [2:0] KIND_READ = 3'd5;
  localparam logic [2:0] KIND_STEP = 3'd6;

  // FRAME IMAGES
  function automatic logic [FRAME_MAX-1:0] frame_image(
      input logic [2:0] kind, input logic [CHIP_ID_W-1:0] chip, input logic [REG_ADDR_W-1:0] addr,
      input logic [REG_DATA_W-1:0] data);
    logic [WRITE_PAYLOAD-1:0] write_payload;
    logic [ READ_PAYLOAD-1:0] read_payload;
    logic [ READ_PAYLOAD-1:0] step_payload;
    logic [    FRAME_MAX-1:0] image;

    write_payload = {chip, addr, data, ^{chip, addr, data}, 1'b0};
    read_payload  = {chip, addr, ^{chip, addr}, 5'b0};
    step_payload  = {data[STEP_W-1:0], ^data[STEP_W-1:0], STEP_PADS'(0)};
    image         = '0;
    unique case (kind)
      KIND_BCR:    image[FRAME_MAX-1-:OPCODE_W] = OPC_BCR;
      KIND_ECR:    image[FRAME_MAX-1-:OPCODE_W] = OPC_ECR;
      KIND_SRESET: image[FRAME_MAX-1-:OPCODE_W] = OPC_SRESET;
      KIND_NSTART: image[FRAME_MAX-1-:OPCODE_W] = OPC_NSTART;
      KIND_WRITE: begin
        image[FRAME_MAX-1-:OPCODE_W] = OPC_WRITE;
        for (int g = 0; g < WRITE_PAYLOAD / GROUP_PAYLOAD_W; g++) begin
          image[FRAME_MAX-1-OPCODE_W-GROUP_BITS*g-:GROUP_BITS] = {
            1'b1, write_payload[WRITE_PAYLOAD-1-GROUP_PAYLOAD_W*g-:GROUP_PAYLOAD_W]
          };
        end
      end
      KIND_READ: begin
        image[FRAME_MAX-1-:OPCODE_W] = OPC_READ;
        for (int g = 0; g < READ_PAYLOAD / GROUP_PAYLOAD_W; g++) begin
          image[FRAME_MAX-1-OPCODE_W-GROUP_BITS*g-:GROUP_BITS] = {
            1'b1, read_payload[READ_PAYLOAD-1-GROUP_PAYLOAD_W*g-:GROUP_PAYLOAD_W]
          };
        end
      end
      KIND_STEP: begin
        image[FRAME_MAX-1-:OPCODE_W] = OPC_STEP;
        for (int g = 0; g < READ_PAYLOAD / GROUP_PAYLOAD_W; g++) begin
          image[FRAME_MAX-1-OPCODE_W-GROUP_BITS*g-:GROUP_BITS] = {
            1'b1, step_payload[READ_PAYLOAD-1-GROUP_PAYLOAD_W*g-:GROUP_PAYLOAD_W]
          };
        end
      end
      default: image = '0;
    endcase
    return image;
  endfunction

  function automatic logic [POS_W-1:0] frame_length(input logic [2:0] kind);
    if (kind == KIND_WRITE) return POS_W'(WRITE_BITS);
    if (kind == KIND_READ || kind == KIND_STEP) return POS_W'(READ_BITS);
    return POS_W'(FAST_BITS);
  endfunction

  // STREAM CHOICE
  logic [      1:0][           2:0] kind;
  logic [      1:0][ CHIP_ID_W-1:0] chip;
  logic [      1:0][REG_ADDR_W-1:0] addr;
  logic [      1:0][REG_DATA_W-1:0] data;
  logic [POS_W-1:0]                 gap;
  logic [      1:0][     POS_W-1:0] last;  // crossing of the last bit of each frame
  logic [      1:0][     POS_W-1:0] last_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind <= kind_in;
      chip <= chip_in;
      addr <= addr_in;
      data <= data_in;
      gap  <= gap_in;
      flip <= flip_in;
      last <= last_in;
    end
  end

  // LINE
  // The whole stream is built once in reset and then shifted out, which keeps the unrolled
  // proof free of any per-crossing bit selection. The decoder leaves reset in the idle guard,
  // so every stream opens with the guard's idle crossings.
  logic [          1:0][FRAME_MAX-1:0] image;
  logic [          1:0][    POS_W-1:0] start_in;
  logic [LINE_BITS-1:0]                line_in;
  logic [LINE_BITS-1:0]                line;  // bits still to be sent, the next one on top

  for (genvar k = 0; k < 2; k++) begin : g_frame
    assign image[k]   = frame_image(kind_in[k], chip_in[k], addr_in[k], data_in[k]);
    assign last_in[k] = start_in[k] + frame_length(kind_in[k]) - 1'b1;
  end

  assign start_in[0] = POS_W'(IDLE_GUARD) + pre_in;
  assign start_in[1] = last_in[0] + gap_in + 1'b1;

  always_comb begin
    line_in = ({image[0], (LINE_BITS - FRAME_MAX)'(0)} >> start_in[0]) |
        ({image[1], (LINE_BITS - FRAME_MAX)'(0)} >> start_in[1]);
    line_in = line_in ^ ({flip_in, (LINE_BITS - 1)'(0)} >> flip_pos_in);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line     <= line_in;
      position <= '0;
    end else if (xing) begin
      line <= {line[LINE_BITS-2:0], 1'b0};
      if (position != '1) position <= position + 1'b1;
    end
  end

  assign cmd_in       = line[LINE_BITS-1];
  assign frame_end[0] = position == last[0];
  assign frame_end[1] = position == last[1];
  assign tail_end     = position == last[1] + POS_W'(TAIL_CROSSINGS);

  // INTENDED COMMANDS
  for (genvar k = 0; k < 2; k++) begin : g_expect
    assign exp_fast[k] = {
      kind[k] == KIND_NSTART, kind[k] == KIND_SRESET, kind[k] == KIND_ECR, kind[k] == KIND_BCR
    };
    assign exp_wr[k] = (kind[k] == KIND_WRITE) && (chip[k] == chip_id);
    assign exp_rd[k] = (kind[k] == KIND_READ) && (chip[k] == chip_id);
    assign exp_addr[k] = addr[k];
    assign exp_data[k] = data[k];
    assign exp_scan[k] = kind[k] == KIND_STEP;
    assign exp_step[k] = data[k][STEP_W-1:0];
  end

  // A read of any chip makes the line busy, so a second read too close behind it is refused.
  assign exp_taken[0] = exp_fast[0] != '0 || exp_wr[0] || exp_rd[0] || exp_scan[0];
  assign exp_taken[1] = exp_fast[1] != '0 || exp_wr[1] || exp_scan[1] ||
      (exp_rd[1] && !(kind[0] == KIND_READ && gap + POS_W'(READ_BITS) < POS_W'(READ_GAP_MIN)));

endmodule
