typedef enum int {
  FRAME_FAST,
  FRAME_WRITE,
  FRAME_READ,
  FRAME_RAW,
  FRAME_STEP
} frame_kind_e;

class ulm_frame;

  frame_kind_e kind;
  bit [7:0] opcode;
  bit [4:0] chip_id;
  bit [9:0] addr;
  bit [31:0] data;
  bit [STEP_W-1:0] step;
  int flipped = -1;  // bit sent inverted, or -1
  bit bits[$];
  bit free_position;  // may end anywhere in the orbit
  longint not_before = -1;  // earliest crossing of its first bit
  longint start_crossing = -1;
  longint last_crossing = -1;
  bit sent;
  bit refused;  // read refused for a busy line
  bit [31:0] readback;
  bit readback_done;
  ulm_frame follower;  // sent with no idle crossing after this one

  function void add_field(bit [63:0] value, int width);
    for (int i = width - 1; i >= 0; i--) bits.push_back(value[i]);
  endfunction

  // Opcode then groups of a 1 marker and 7 payload bits
  function void pack(bit payload[$]);
    add_field(opcode, 8);
    for (int i = 0; i < payload.size(); i++) begin
      if (i % 7 == 0) bits.push_back(1'b1);
      bits.push_back(payload[i]);
    end
  endfunction

  static function ulm_frame fast(bit [7:0] code);
    ulm_frame frame = new();
    frame.kind = FRAME_FAST;
    frame.opcode = code;
    frame.add_field(code, 8);
    return frame;
  endfunction

  static function ulm_frame write(bit [4:0] chip, bit [9:0] address, bit [31:0] value,
                                  bit bad_parity = 0);
    ulm_frame frame = new();
    bit payload[$];
    bit parity = (^chip) ^ (^address) ^ (^value) ^ bad_parity;
    frame.kind = FRAME_WRITE;
    frame.opcode = OPC_WRITE;
    frame.chip_id = chip;
    frame.addr = address;
    frame.data = value;
    for (int i = 4; i >= 0; i--) payload.push_back(chip[i]);
    for (int i = 9; i >= 0; i--) payload.push_back(address[i]);
    for (int i = 31; i >= 0; i--) payload.push_back(value[i]);
    payload.push_back(parity);
    payload.push_back(1'b0);
    frame.pack(payload);
    return frame;
  endfunction

  static function ulm_frame read(bit [4:0] chip, bit [9:0] address);
    ulm_frame frame = new();
    bit payload[$];
    bit parity = (^chip) ^ (^address);
    frame.kind = FRAME_READ;
    frame.opcode = OPC_READ;
    frame.chip_id = chip;
    frame.addr = address;
    for (int i = 4; i >= 0; i--) payload.push_back(chip[i]);
    for (int i = 9; i >= 0; i--) payload.push_back(address[i]);
    payload.push_back(parity);
    repeat (5) payload.push_back(1'b0);
    frame.pack(payload);
    return frame;
  endfunction

  // A step frame, with one bit sent inverted when `flip` is 0 to 31
  static function ulm_frame scan_step(bit [STEP_W-1:0] number, int flip = -1);
    ulm_frame frame = new();
    bit payload[$];
    frame.kind = FRAME_STEP;
    frame.opcode = OPC_STEP;
    frame.step = number;
    for (int i = STEP_W - 1; i >= 0; i--) payload.push_back(number[i]);
    payload.push_back(^number);
    repeat (4) payload.push_back(1'b0);
    frame.pack(payload);
    if (flip >= 0) begin
      frame.flipped = flip;
      frame.bits[flip] = !frame.bits[flip];
    end
    return frame;
  endfunction

  function int unsigned length();
    return bits.size();
  endfunction

  function int unsigned chain_length();
    return bits.size() + (follower == null ? 0 : follower.chain_length());
  endfunction

endclass

