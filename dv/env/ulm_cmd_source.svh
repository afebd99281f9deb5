class ulm_cmd_source;

  ulm_cfg cfg;
  bit bcr_enable;
  int bcr_shift;  // crossings added to the position of the next BCR only
  bit bcr_skip_next;
  ulm_frame pending[$];
  ulm_frame current;
  int unsigned position;
  longint busy_until = -1;
  longint current_crossing;  // last crossing of the read-back line's busy window

  // Frames whose last bit went out in the current crossing
  ulm_frame finished[$];

  int unsigned frames_sent[frame_kind_e];
  int unsigned fast_sent[bit [7:0]];

  function new(ulm_cfg settings);
    cfg = settings;
  endfunction

  function void push(ulm_frame frame);
    pending.push_back(frame);
  endfunction

  function bit idle();
    return current == null && pending.size() == 0;
  endfunction

  function bit in_bcr_window(int unsigned bunch, int unsigned orbit_len);
    int unsigned start = (cfg.bc_offset + 2 * orbit_len - 8 + bcr_shift) % orbit_len;
    return ((bunch + orbit_len - start) % orbit_len) < 8;
  endfunction

  // A frame fits when it stays clear of the BCR and ends at least two crossings before an orbit start
  function bit fits(ulm_frame frame, int unsigned bunch, int unsigned orbit_len);
    int unsigned last = (bunch + frame.chain_length() - 1) % orbit_len;
    if (!frame.free_position && last > orbit_len - 3) return 0;
    if (frame.not_before > current_crossing) return 0;
    if (!bcr_enable) return 1;
    for (int i = 0; i < int'(frame.chain_length()); i++) begin
      if (in_bcr_window((bunch + i) % orbit_len, orbit_len)) return 0;
    end
    return 1;
  endfunction

  function bit next_bit(longint crossing, int unsigned bunch, int unsigned orbit_len);
    bit value;
    current_crossing = crossing;
    finished.delete();
    if (current == null) begin
      int unsigned bcr_start = (cfg.bc_offset + 2 * orbit_len - 8 + bcr_shift) % orbit_len;
      if (bcr_enable && bunch == bcr_start) begin
        if (bcr_skip_next) begin
          bcr_skip_next = 0;
          bcr_shift = 0;
        end else begin
          current = ulm_frame::fast(OPC_BCR);
          bcr_shift = 0;
        end
      end else if (pending.size() != 0 && fits(pending[0], bunch, orbit_len)) begin
        current = pending.pop_front();
      end
      if (current != null) begin
        current.start_crossing = crossing;
        position = 0;
      end
    end
    if (current == null) return 1'b0;
    value = current.bits[position];
    position++;
    if (position == current.length()) begin
      current.last_crossing = crossing;
      current.sent = 1;
      if (current.kind == FRAME_READ) begin
        if (crossing + RDBK_DELAY <= busy_until) current.refused = 1;
        else busy_until = crossing + RDBK_BUSY;
      end
      if (!frames_sent.exists(current.kind)) frames_sent[current.kind] = 0;
      frames_sent[current.kind]++;
      if (current.kind == FRAME_FAST) begin
        if (!fast_sent.exists(current.opcode)) fast_sent[current.opcode] = 0;
        fast_sent[current.opcode]++;
      end
      finished.push_back(current);
      current = current.follower;
      if (current != null) begin
        current.start_crossing = crossing + 1;
        position = 0;
      end
    end
    return value;
  endfunction

endclass
