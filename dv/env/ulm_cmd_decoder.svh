typedef enum int {
  DECODE_NONE,
  DECODE_FRAME,  // a well-formed frame ended in this crossing
  DECODE_FLUSH
} decode_result_e;

// The command line as the decoder reads it, one sampled bit per crossing
class ulm_cmd_decoder;

  localparam int RELEASE_CROSSINGS = 171;

  typedef enum int {
    DEC_READY,
    DEC_FRAME,
    DEC_GUARD
  } decoder_state_e;

  decoder_state_e state;
  bit previous;  // last sample, for the guard count
  int unsigned idle_run;
  int unsigned frame_bits;
  int unsigned frame_length;
  bit [7:0] opcode;
  bit payload[$];

  // RESULT OF THE LAST SAMPLE
  bit [7:0] done_opcode;
  bit [STEP_W-1:0] done_step;
  int flush_counter;  // RF counter index of the last flush

  // COUNTS SINCE HARDWARE RESET
  int unsigned opcode_errors;
  int unsigned parity_errors;
  int unsigned release_errors;
  int unsigned guard_hits;
  int unsigned steps;

  function new();
    reset();
  endfunction

  function void reset();
    state = DEC_GUARD;
    previous = 0;
    idle_run = 0;
    opcode_errors = 0;
    parity_errors = 0;
    release_errors = 0;
    guard_hits = 0;
    steps = 0;
  endfunction

  function void clear_counts();
    opcode_errors = 0;
    parity_errors = 0;
    release_errors = 0;
    guard_hits = 0;
  endfunction

  static function int unsigned length_of(bit [7:0] code);
    case (code)
      OPC_BCR, OPC_ECR, OPC_SOFT_RESET, OPC_NIBBLE_START: return 8;
      OPC_WRITE: return 64;
      OPC_READ, OPC_STEP: return 32;
      default: return 0;
    endcase
  endfunction

  // Payload index of the first pad and of the parity bit
  static function int unsigned first_pad(bit [7:0] code);
    case (code)
      OPC_WRITE: return 48;
      OPC_READ: return 16;
      default: return 17;
    endcase
  endfunction

  function decode_result_e sample(bit value);
    decode_result_e result = DECODE_NONE;
    case (state)
      DEC_GUARD: begin
        if (value) begin
          if (!previous) guard_hits++;
          idle_run = 0;
        end else begin
          idle_run++;
          if (idle_run == IDLE_GUARD) state = DEC_READY;
        end
      end
      DEC_READY: begin
        if (value) begin
          state = DEC_FRAME;
          frame_bits = 1;
          opcode = 8'h01;
          payload.delete();
        end
      end
      default: begin
        frame_bits++;
        if (frame_bits <= 8) begin
          opcode = {opcode[6:0], value};
          if (frame_bits == 8) begin
            frame_length = length_of(opcode);
            if (frame_length == 0) result = flush(RFC_CMD_OPCODE);
            else if (frame_length == 8) result = accept();
          end
        end else begin
          int unsigned position = frame_bits - 9;
          if (position % 8 == 0) begin
            if (!value) result = flush(RFC_CMD_PARITY);
          end else begin
            int unsigned index = payload.size();
            payload.push_back(value);
            if (index >= first_pad(opcode) && value) result = flush(RFC_CMD_PARITY);
          end
          if (result == DECODE_NONE && frame_bits == frame_length) begin
            if (!parity_good()) result = flush(RFC_CMD_PARITY);
            else result = accept();
          end
        end
        if (result == DECODE_NONE && frame_bits >= RELEASE_CROSSINGS) result = flush(RFC_CMD_RELEASE);
      end
    endcase
    previous = value;
    return result;
  endfunction

  // Even parity over the fields before the parity bit, which sits right before the first pad
  function bit parity_good();
    bit sum = 0;
    int unsigned parity_index = first_pad(opcode) - 1;
    for (int i = 0; i <= int'(parity_index); i++) sum ^= payload[i];
    return sum == 0;
  endfunction

  function decode_result_e accept();
    done_opcode = opcode;
    if (opcode == OPC_STEP) begin
      for (int i = 0; i < STEP_W; i++) done_step[STEP_W-1-i] = payload[i];
      steps++;
    end
    state = DEC_READY;
    return DECODE_FRAME;
  endfunction

  function decode_result_e flush(int counter);
    flush_counter = counter;
    case (counter)
      RFC_CMD_OPCODE: opcode_errors++;
      RFC_CMD_PARITY: parity_errors++;
      default: release_errors++;
    endcase
    state = DEC_GUARD;
    idle_run = 0;
    return DECODE_FLUSH;
  endfunction

endclass
