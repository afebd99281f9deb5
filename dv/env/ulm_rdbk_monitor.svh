class ulm_rdbk_monitor;

  bit [4:0] chip_id;
  ulm_frame reads[$];  // accepted reads addressed to this chip, oldest first
  int unsigned errors;
  int unsigned readbacks;

  function void expect_read(ulm_frame frame);
    if (frame.refused || frame.chip_id != chip_id) return;
    reads.push_back(frame);
  endfunction

  // Line state as seen late in crossing x
  function void sample(longint crossing, bit oe, bit out);
    bit expect_oe = 0;
    bit expect_out = 0;
    ulm_frame owner = null;
    foreach (reads[i]) begin
      longint offset = crossing - reads[i].last_crossing;
      if (offset >= RDBK_DELAY && offset < RDBK_DELAY + RDBK_BITS) begin
        owner = reads[i];
        expect_oe = 1;
        if (offset < RDBK_DELAY + 3) expect_out = (offset != RDBK_DELAY + 1);
        else begin
          expect_out = out;
          owner.readback = {owner.readback[30:0], out};
          if (offset == RDBK_DELAY + RDBK_BITS - 1) begin
            owner.readback_done = 1;
            readbacks++;
          end
        end
      end
    end
    if (oe !== expect_oe || out !== expect_out || (!oe && out)) begin
      errors++;
      $error("read-back line in crossing %0d: oe %b out %b, expected oe %b out %b", crossing, oe, out,
             expect_oe, expect_out);
    end
    while (reads.size() != 0 && crossing > reads[0].last_crossing + RDBK_DELAY + RDBK_BITS) begin
      void'(reads.pop_front());
    end
  endfunction

endclass
