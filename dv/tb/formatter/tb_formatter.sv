// Record formatter test with a software model of the record and CRC.
module tb_formatter;
  import ulm_pkg::*;

  localparam int WATCHDOG = 2_000_000;
  localparam int SLOT_W = $clog2(NUM_REC_SLOTS);
  localparam logic [CHIP_ID_W-1:0] CHIP = 5'h13;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycles = 0;
  int   records = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: test did not finish after %0d cycles", WATCHDOG);
  end

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // DESIGN UNDER TEST
  ulm_ctx_if ctx_bus ();
  ulm_cfg_if cfg_bus ();
  ulm_fill_if fill ();
  ulm_slot_if slot_mu ();
  ulm_slot_if slot_ag ();
  ulm_job_if job ();
  ulm_map_if map_bus ();
  ulm_err_if err_fmt ();
  ulm_stat_if stat ();
  ulm_ardo_if ardo ();
  ulm_brdo_if brdo ();
  ulm_bist_if #(.NUM_RAMS(2 * NUM_REC_SLOTS)) bist ();
  ulm_rcv_if rcv ();
  logic        rcv_hold = 1'b0;

  logic [31:0] m_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic        m_axis_tlast;

  ulm_formatter dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .chip_id      (CHIP),
      .ctx          (ctx_bus),
      .cfg          (cfg_bus),
      .fill         (fill),
      .slot_mu      (slot_mu),
      .slot_ag      (slot_ag),
      .ardo         (ardo),
      .brdo         (brdo),
      .job          (job),
      .map          (map_bus),
      .err          (err_fmt),
      .stat         (stat),
      .bist         (bist),
      .rcv          (rcv),
      .rcv_hold     (rcv_hold),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

  // CRC-32 MODEL
  function automatic logic [31:0] crc_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] c;
    c = crc ^ {24'b0, data};
    for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    return c;
  endfunction

  function automatic logic [31:0] crc_string(input string text);
    logic [31:0] c;
    c = '1;
    for (int i = 0; i < text.len(); i++) c = crc_byte(c, text[i]);
    return ~c;
  endfunction

  function automatic logic [31:0] crc_words(input logic [31:0] words[$], input int count);
    logic [31:0] c;
    c = '1;
    for (int i = 0; i < count; i++) begin
      for (int b = 0; b < 4; b++) c = crc_byte(c, words[i][8*b+:8]);
    end
    return ~c;
  endfunction

  function automatic logic [15:0] sat16(input int value);
    if (value > 32767) return 16'h7FFF;
    if (value < -32768) return 16'h8000;
    return value[15:0];
  endfunction

  // SECDED MODEL
  // Data bit j sits at the j-th code position that is not a power of two. The top check bit is
  // the parity of the whole codeword.
  function automatic logic [6:0] code_position(input int bit_idx);
    int pos;
    pos = 0;
    for (int j = 0; j <= bit_idx; j++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
    end
    return 7'(pos);
  endfunction

  function automatic logic [7:0] secded_check(input logic [79:0] data, input int width);
    logic [6:0] ham;
    ham = '0;
    for (int j = 0; j < width; j++) if (data[j]) ham ^= code_position(j);
    return {^{data, ham}, ham};
  endfunction

  function automatic void secded_decode(input logic [79:0] data, input logic [7:0] check,
                                        input int width, output logic [79:0] fixed,
                                        output logic sbe, output logic dbe);
    logic [6:0] syndrome;
    logic odd;
    syndrome = check[6:0] ^ secded_check(data, width)[6:0];
    odd = ^{data, check};
    fixed = data;
    sbe = 1'b0;
    dbe = 1'b0;
    if (!odd) begin
      dbe = syndrome != '0;
    end else if ((syndrome & (syndrome - 1'b1)) == '0) begin
      sbe = 1'b1;
    end else begin
      dbe = 1'b1;
      for (int j = 0; j < width; j++) begin
        if (code_position(j) == syndrome) begin
          fixed[j] = ~fixed[j];
          sbe = 1'b1;
          dbe = 1'b0;
        end
      end
    end
  endfunction

  // Builds the auxiliary word of the histogram from its fields.
  function automatic ulm_aux_word_t aux_encode(input logic [159:0] bin_values, input logic [51:0] coinc,
                                               input logic [19:0] oot);
    ulm_aux_word_t word;
    word.data0 = bin_values[79:0];
    word.data1 = bin_values[159:80];
    word.data2.coinc = coinc;
    word.data2.oot = oot;
    word.check0 = secded_check(80'(word.data0), AUX_CW01_DATA_W);
    word.check1 = secded_check(80'(word.data1), AUX_CW01_DATA_W);
    word.check2 = secded_check(80'(word.data2), AUX_CW2_DATA_W);
    return word;
  endfunction

  // The eight record words of one auxiliary word, decoded again with their status.
  function automatic void aux_record_words(input ulm_aux_word_t word, output logic [31:0] out[8]);
    logic [79:0] fixed[3];
    logic sbe[3];
    logic dbe[3];
    logic [159:0] bin_values;
    ulm_aux_cw2_t counts;
    logic saturated;
    logic [1:0] status;
    secded_decode(80'(word.data0), word.check0, AUX_CW01_DATA_W, fixed[0], sbe[0], dbe[0]);
    secded_decode(80'(word.data1), word.check1, AUX_CW01_DATA_W, fixed[1], sbe[1], dbe[1]);
    secded_decode(80'(word.data2), word.check2, AUX_CW2_DATA_W, fixed[2], sbe[2], dbe[2]);
    bin_values = {fixed[1], fixed[0]};
    counts = fixed[2][AUX_CW2_DATA_W-1:0];
    saturated = counts.oot == '1;
    for (int k = 0; k < 8; k++) if (bin_values[20*k+:20] == '1) saturated = 1'b1;
    for (int j = 0; j < 4; j++) if (counts.coinc[j] == '1) saturated = 1'b1;
    if (dbe[0] || dbe[1] || dbe[2]) status = 2'(ECC_UNCORR);
    else if (saturated) status = 2'(ECC_POISON);
    else if (sbe[0] || sbe[1] || sbe[2]) status = 2'(ECC_CORR);
    else status = 2'(ECC_OK);
    for (int i = 0; i < 5; i++) out[i] = bin_values[32*i+:32];
    out[5] = {3'b0, counts.coinc[1], 3'b0, counts.coinc[0]};
    out[6] = {3'b0, counts.coinc[3], 3'b0, counts.coinc[2]};
    out[7] = {status, 10'b0, counts.oot};
  endfunction

  // NIBBLE AND RECORD MODEL
  class nibble_c;
    int id;
    logic [NTAG_W-1:0] tag;
    int slot;
    logic [31:0] skip;
    int len;
    logic [NSIZE_W-1:0] nsize;
    logic [K_W-1:0] k;
    logic [31:0] mask;
    logic [15:0] raw[];
    logic [15:0] muc[];
    logic mu_flag[];
    logic ag_flag[];
    logic [31:0] integral[64];
    logic [15:0] pedestal;
    logic [31:0] map_words[13];  // nibble, first orbit, record words 7 to 17
    logic aux_on;  // record carries the auxiliary section
    ulm_aux_word_t aux_word[];  // as driven on the readout, flips included
    logic [1:0] aux_status[];  // status expected for each bunch
    int aux_lost[$];  // bunches sent as after a read that did not return
    logic bkg_on;  // record carries the background section
    logic [31:0] bkg_word[NUM_GROUPS];  // sums as the record sends them
    int bkg_events[$];  // groups whose sum fails its check when sent
    logic header_parity;  // trailer bits expected after an upset
    logic integral_parity;
    logic bkg_parity;
    int ones_words[$];  // untrusted words sent as all ones
    int sbe_bunch[$];  // one flipped bit each
    int sbe_bit[$];
    int dbe_bunch[$];  // two flipped data bits each
    int dbe_bit0[$];
    int dbe_bit1[$];
    logic [31:0] words[$];

    function new(int id_value, int len_value);
      id = id_value;
      tag = NTAG_W'(id_value);
      len = len_value;
      nsize = NSIZE_W'($urandom_range(NSIZE_MIN, NSIZE_MAX));
      k = K_W'($urandom_range(0, 128));
      mask = $urandom();
      raw = new[len];
      muc = new[len];
      mu_flag = new[len];
      ag_flag = new[len];
      for (int b = 0; b < len; b++) begin
        raw[b] = 16'($urandom());
        muc[b] = ($urandom_range(0, 9) == 0) ?
            {$urandom_range(0, 1) ? 2'b10 : 2'b01, 14'($urandom())} : 16'($urandom());
        mu_flag[b] = $urandom_range(0, 9) == 0;
        ag_flag[b] = $urandom_range(0, 19) == 0;
      end
      for (int i = 0; i < 64; i++) integral[i] = $urandom();
      aux_on = 1'b0;
      aux_word = new[len];
      aux_status = new[len];
      for (int b = 0; b < len; b++) begin
        logic [159:0] bin_values;
        logic [51:0] coinc;
        for (int k = 0; k < 8; k++) bin_values[20*k+:20] = 20'($urandom_range(0, 128 * 4097));
        for (int j = 0; j < 4; j++) coinc[13*j+:13] = 13'($urandom_range(0, 4097));
        aux_word[b] = aux_encode(bin_values, coinc, AUX_BIN_W'($urandom_range(0, 128 * 4097)));
      end
      pedestal = ($urandom_range(0, 3) == 0) ? 16'h8000 + 16'($urandom_range(0, 3)) :
          16'($urandom());
      header_parity = 1'b0;
      integral_parity = 1'b0;
      bkg_on = 1'b0;
      bkg_parity = 1'b0;
      foreach (bkg_word[g]) bkg_word[g] = BKG_POISON;
    endfunction

    // A held sum that fails its check is sent as BKG_POISON, with the trailer bit and one event.
    function void bkg_fails(input int group);
      bkg_word[group] = BKG_POISON;
      bkg_parity = 1'b1;
      bkg_events.push_back(group);
    endfunction

    function void build(input logic [CHIP_ID_W-1:0] chip);
      logic [31:0] crc;
      logic [31:0] data;
      int sbe_count;
      int dbe_count;
      int first_dbe;
      int untrusted_words;
      words.delete();
      words.push_back({8'hA7, 4'h2, 3'b0, chip, 10'b0, bkg_on, aux_on});
      words.push_back(map_words[0]);
      words.push_back(map_words[1]);
      words.push_back({k, 4'b0, nsize, 3'b0, 13'(len)});
      words.push_back(mask);
      words.push_back(skip);
      words.push_back({{16{pedestal[15]}}, pedestal});
      for (int w = 0; w < 11; w++) words.push_back(map_words[2+w]);
      sbe_count = 0;
      dbe_count = 0;
      first_dbe = -1;
      for (int b = 0; b < len; b++) begin
        data = {muc[b], raw[b]};
        foreach (sbe_bunch[i]) if (b == sbe_bunch[i]) sbe_count++;
        foreach (dbe_bunch[i]) begin
          if (b == dbe_bunch[i]) begin
            data[dbe_bit0[i]] = ~data[dbe_bit0[i]];
            data[dbe_bit1[i]] = ~data[dbe_bit1[i]];
            dbe_count++;
            if (first_dbe < 0) first_dbe = b;
          end
        end
        words.push_back({sat16(int'(signed'(data[31:16])) - int'(signed'(pedestal))), data[15:0]});
      end
      untrusted_words = (len + 31) / 32;
      for (int w = 0; w < untrusted_words; w++) begin
        data = '0;
        for (int i = 0; i < 32; i++) begin
          if ((32 * w + i) < len) begin
            data[i] = mu_flag[32*w+i] | ag_flag[32*w+i];
            foreach (ones_words[j]) if (ones_words[j] == w) data[i] = 1'b1;
          end
        end
        words.push_back(data);
      end
      for (int i = 0; i < 64; i++) words.push_back(integral[i]);
      for (int b = 0; aux_on && b < len; b++) begin
        logic [31:0] aux_out[8];
        aux_record_words(aux_word[b], aux_out);
        foreach (aux_lost[i]) if (aux_lost[i] == b) aux_out[7][31:30] = 2'(ECC_UNCORR);
        aux_status[b] = aux_out[7][31:30];
        for (int i = 0; i < 8; i++) words.push_back(aux_out[i]);
      end
      for (int g = 0; bkg_on && g < NUM_GROUPS; g++) words.push_back(bkg_word[g]);
      words.push_back({16'(dbe_count), 16'(sbe_count)});
      words.push_back({
                      first_dbe >= 0,
                      header_parity,
                      integral_parity,
                      bkg_parity,
                      16'b0,
                      (first_dbe >= 0) ? 12'(first_dbe) : 12'b0
                      });
      crc = '1;
      foreach (words[i]) begin
        for (int byte_idx = 0; byte_idx < 4; byte_idx++) begin
          crc = crc_byte(crc, words[i][8*byte_idx+:8]);
        end
      end
      words.push_back(~crc);
    endfunction
  endclass

  nibble_c slot_nibble[NUM_REC_SLOTS];
  nibble_c send_order[$];
  nibble_c sending;
  logic [31:0] skip_model = 0;
  int nibble_id = 0;

  // CROSSINGS AND SOFT RESET
  logic soft_request = 1'b0;
  int phase_count = 0;

  always @(posedge clk) begin
    phase_count <= (phase_count == NUM_PHASES - 1) ? 0 : phase_count + 1;
    ctx_bus.xing <= rst_n && (phase_count == NUM_PHASES - 1);
    ctx_bus.phase <= PHASE_W'((phase_count == NUM_PHASES - 1) ? 0 : phase_count + 1);
    ctx_bus.soft_reset <= rst_n && (phase_count == NUM_PHASES - 1) && soft_request;
    if (phase_count == NUM_PHASES - 1) soft_request <= 1'b0;
  end

  // The design drops every slot not in SEND at the edge that samples the pulse.
  always @(posedge clk) begin
    if (rst_n && ctx_bus.soft_reset) begin
      for (int s = 0; s < NUM_REC_SLOTS; s++) begin
        if ((slot_nibble[s] != null) && (slot_nibble[s] != sending)) begin
          for (int i = send_order.size() - 1; i >= 0; i--) begin
            if (send_order[i] == slot_nibble[s]) send_order.delete(i);
          end
          slot_nibble[s] = null;
        end
      end
      skip_model = 0;
    end
  end

  // SINK
  int   ready_percent = 100;
  logic stall = 1'b0;

  always @(posedge clk) begin
    m_axis_tready <= !stall && ($urandom_range(0, 99) < ready_percent);
  end

  // RECORD MONITOR
  logic [31:0] received[$];
  logic cut_expected = 1'b0;  // the next record ends early in a CRC of the words sent
  logic crc_fail_expected = 1'b0;  // the next record has one word wrong and its CRC word inverted
  int cut_words = 0;
  int freed_slot = -1;
  int freed_records = 0;
  int first_cycle;
  logic sink_held;
  int full_rate_records = 0;

  always @(posedge clk) begin
    if (rst_n && (received.size() != 0) && !m_axis_tready) sink_held = 1'b1;
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      if (received.size() == 0) begin
        first_cycle = cycles;
        sink_held   = 1'b0;
      end
      received.push_back(m_axis_tdata);
      if (m_axis_tlast) begin
        nibble_c n;
        if (send_order.size() == 0) begin
          fail("record received with none expected");
        end else begin
          int mismatches;
          bit was_cut;
          n = send_order.pop_front();
          n.build(CHIP);
          mismatches = 0;
          was_cut = cut_expected;
          if (crc_fail_expected) begin
            int wrong;
            wrong = 0;
            crc_fail_expected = 1'b0;
            was_cut = 1'b1;
            if (received.size() != n.words.size()) begin
              fail($sformatf("record %0d with a failed word has %0d words, expected %0d", n.id,
                             received.size(), n.words.size()));
            end
            if (received[received.size()-1] !== ~crc_words(received, received.size() - 1)) begin
              fail($sformatf("record %0d with a failed word ends in %08h, not the inverted CRC %08h",
                             n.id, received[received.size()-1],
                             ~crc_words(received, received.size() - 1)));
            end
            for (int i = 0; i < received.size() - 1 && i < n.words.size(); i++) begin
              if (received[i] !== n.words[i]) begin
                wrong++;
                $display("record %0d word %0d is %08h, expected %08h", n.id, i, received[i], n.words[i]);
              end
            end
            if (wrong > 1) fail($sformatf("record %0d with a failed word has %0d wrong words", n.id, wrong));
          end
          if (cut_expected && !crc_fail_expected) begin
            cut_expected = 1'b0;
            cut_words = received.size();
            skip_model += n.skip + 1;
            if (received.size() >= n.words.size()) begin
              fail($sformatf(
                   "cut record %0d has %0d words, full length %0d",
                   n.id,
                   received.size(),
                   n.words.size()
                   ));
            end
            if (received[received.size()-1] !== crc_words(received, received.size() - 1)) begin
              fail($sformatf(
                   "cut record %0d ends in %08h, CRC of the words sent is %08h",
                   n.id,
                   received[received.size()-1],
                   crc_words(
                       received, received.size() - 1
                   )
                   ));
            end
            for (int i = 0; i < received.size() - 1; i++) begin
              if (received[i] !== n.words[i]) begin
                mismatches++;
                if (mismatches <= 5) begin
                  fail($sformatf(
                       "cut record %0d word %0d is %08h, expected %08h",
                       n.id,
                       i,
                       received[i],
                       n.words[i]
                       ));
                end
              end
            end
          end else if (received.size() != n.words.size()) begin
            fail($sformatf(
                 "record %0d has %0d words, expected %0d", n.id, received.size(), n.words.size()));
          end
          for (int i = 0; !was_cut && i < received.size() && i < n.words.size(); i++) begin
            if (received[i] !== n.words[i]) begin
              mismatches++;
              if (mismatches <= 5) begin
                fail($sformatf(
                     "record %0d word %0d is %08h, expected %08h", n.id, i, received[i], n.words[i]
                     ));
              end
            end
          end
          if (!sink_held && !was_cut) begin
            full_rate_records++;
            if (cycles - first_cycle != received.size() - 1) begin
              fail($sformatf(
                   "record %0d took %0d cycles for %0d words with the sink ready",
                   n.id,
                   cycles - first_cycle + 1,
                   received.size()
                   ));
            end
          end
          if (n != sending) fail($sformatf("record %0d sent out of order", n.id));
          freed_slot = n.slot;
          sending = null;
          records++;
        end
        received.delete();
      end
    end
  end

  // The slot is FREE one cycle after the last handshake, so the model follows mid-cycle.
  always @(negedge clk) begin
    if (records != freed_records) begin
      slot_nibble[freed_slot] = null;
      freed_records = records;
    end
  end

  // ERROR MAP RESPONDER
  logic map_hold = 1'b0;
  logic map_wrong_tag = 1'b0;  // answer the next request with the map of another tag

  always @(posedge clk) begin
    if (rst_n && map_bus.req) begin
      nibble_c n;
      logic [NTAG_W-1:0] tag;
      tag = map_bus.tag;
      n   = (send_order.size() != 0) ? send_order[0] : null;
      if ((n == null) || (n.tag != tag)) begin
        fail($sformatf("map request for tag %0d out of order", tag));
      end else begin
        repeat ($urandom_range(0, 20)) @(posedge clk);
        while (map_hold) @(posedge clk);
        // a request abandoned by a soft reset gets no answer
        if ((send_order.size() != 0) && (send_order[0] == n)) begin
          for (int w = 0; w < 13; w++) n.map_words[w] = $urandom();
          n.map_words[0][NTAG_W-1:0] = n.tag;
          if ($urandom_range(0, 3) == 0) n.map_words[12] = '0;
          if (map_wrong_tag) begin
            n.map_words[0][NTAG_W-1:0] = n.tag + 1'b1;
            n.header_parity = 1'b1;
            map_wrong_tag = 1'b0;
          end
          map_bus.ack <= 1'b1;
          map_bus.map <= {
            n.map_words[0],
            n.map_words[1],
            n.map_words[2],
            n.map_words[3],
            n.map_words[4],
            n.map_words[5],
            n.map_words[6],
            n.map_words[7],
            n.map_words[8],
            n.map_words[9],
            n.map_words[10],
            n.map_words[11],
            n.map_words[12]
          };
          sending = n;
          @(posedge clk);
          map_bus.ack <= 1'b0;
        end
      end
    end
  end

  // SLOT READ LATENCY
  logic [SLOT_DATA_W-1:0] ag_expect[$];
  logic [SLOT_DATA_W-1:0] mu_expect[$];
  int ag_issued[$];
  logic [SLOT_DATA_W-1:0] ag_data[$];
  int mu_issued[$];
  logic [SLOT_DATA_W-1:0] mu_data[$];

  always @(posedge clk) begin
    if (rst_n && slot_ag.req && !slot_ag.we) begin
      ag_issued.push_back(cycles);
      ag_data.push_back(ag_expect.pop_front());
    end
    if (rst_n && slot_mu.req && !slot_mu.we) begin
      mu_issued.push_back(cycles);
      mu_data.push_back(mu_expect.pop_front());
    end
    if (rst_n && slot_ag.rvalid) begin
      int issued;
      logic [SLOT_DATA_W-1:0] data;
      issued = ag_issued.pop_front();
      data   = ag_data.pop_front();
      if (cycles - issued != SLOT_RD_LAT)
        fail($sformatf("afterglow read took %0d cycles", cycles - issued));
      if (slot_ag.rdata !== data)
        fail($sformatf("afterglow read %08h, expected %08h", slot_ag.rdata, data));
      if (slot_ag.rsbe || slot_ag.rdbe) fail("afterglow read flagged an error");
    end
    if (rst_n && slot_mu.rvalid) begin
      int issued;
      logic [SLOT_DATA_W-1:0] data;
      issued = mu_issued.pop_front();
      data   = mu_data.pop_front();
      if (cycles - issued != SLOT_RD_LAT)
        fail($sformatf("mu read took %0d cycles", cycles - issued));
      if (slot_mu.rdata !== data)
        fail($sformatf("mu read %08h, expected %08h", slot_mu.rdata, data));
    end
  end

  // SLOT RAM FAULTS
  task automatic flip(input int slot, input int addr, input int bit_idx);
    if (slot == 0)
      dut.g_slot[0].u_ram.u_ram.g_macro.g_row[0].g_col[0].g_k1.u_macro.u_core.flip(addr, bit_idx);
    else
      dut.g_slot[1].u_ram.u_ram.g_macro.g_row[0].g_col[0].g_k1.u_macro.u_core.flip(addr, bit_idx);
  endtask

  // AFTERGLOW EMULATOR
  // It stops at a soft reset or reinit, in the same edge as the design, as the afterglow unit does.
  logic ag_aborted;
  logic ag_hold = 1'b0;
  int   ag_aborts = 0;

  task automatic ag_cycle();
    @(posedge clk);
    if (ctx_bus.soft_reset || rcv.reinit) ag_aborted = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && job.start) begin
      nibble_c n;
      int slot;
      int wait_cycles;
      slot = int'(job.slot);
      n = slot_nibble[slot];
      ag_aborted = 1'b0;
      if ((n == null) || (n.tag != job.tag)) begin
        fail($sformatf("job start for slot %0d tag %0d unexpected", slot, job.tag));
      end else begin
        job.busy <= 1'b1;
        while (ag_hold && !ag_aborted) ag_cycle();
        wait_cycles = $urandom_range(1, 10);
        for (int i = 0; i < wait_cycles && !ag_aborted; i++) ag_cycle();
        for (int b = 0; b < n.len && !ag_aborted; b++) begin
          slot_ag.req  <= 1'b1;
          slot_ag.we   <= 1'b0;
          slot_ag.slot <= SLOT_W'(slot);
          slot_ag.addr <= BUNCH_W'(b);
          ag_expect.push_back({16'h0, n.raw[b]});
          ag_cycle();
        end
        slot_ag.req <= 1'b0;
        for (int i = 0; i < 4 && !ag_aborted; i++) ag_cycle();
        for (int b = 0; b < n.len && !ag_aborted; b++) begin
          slot_ag.req   <= 1'b1;
          slot_ag.we    <= 1'b1;
          slot_ag.addr  <= BUNCH_W'(b);
          slot_ag.wdata <= {n.muc[b], n.raw[b]};
          slot_ag.wflag <= n.ag_flag[b];
          ag_cycle();
        end
        slot_ag.req <= 1'b0;
        for (int i = 0; i < 4 && !ag_aborted; i++) ag_cycle();
        if (ag_aborted) begin
          ag_aborts++;
        end else begin
          foreach (n.sbe_bunch[i]) flip(slot, n.sbe_bunch[i], n.sbe_bit[i]);
          foreach (n.dbe_bunch[i]) begin
            flip(slot, n.dbe_bunch[i], n.dbe_bit0[i]);
            flip(slot, n.dbe_bunch[i], n.dbe_bit1[i]);
          end
          job.done     <= 1'b1;
          job.pedestal <= n.pedestal;
          @(posedge clk);
          job.done <= 1'b0;
        end
        job.busy <= 1'b0;
      end
    end
  end

  // MU DRIVER
  // The drivers set the interfaces between edges with blocking assignments. Verilator gave every
  // inlined call of a nonblocking assignment its own commit flag, checked in every cycle, and the
  // flags took most of the run time.
  task automatic low_phase();
    if (clk) @(negedge clk);
  endtask

  task automatic claim(input nibble_c n, output logic taken);
    int occupied;
    int lowest_free;
    low_phase();
    fill.claim     = 1'b1;
    fill.claim_tag = n.tag;
    @(posedge clk);
    occupied = 0;
    lowest_free = -1;
    for (int s = NUM_REC_SLOTS - 1; s >= 0; s--) begin
      if (slot_nibble[s] != null) occupied++;
      else lowest_free = s;
    end
    taken = fill.avail;
    if (fill.avail != (occupied < NUM_REC_SLOTS)) begin
      fail($sformatf("avail %0d with %0d slots in use", fill.avail, occupied));
    end
    if (taken) begin
      if (int'(fill.free_slot) != lowest_free) fail("free_slot is not the lowest free slot");
      n.slot = int'(fill.free_slot);
      n.skip = skip_model;
      n.len = int'(cfg_bus.cfg.orbit_len);
      n.nsize = cfg_bus.cfg.nibble_size;
      n.k = cfg_bus.cfg.afterglow_k;
      n.aux_on = cfg_bus.cfg.sec_aux;
      n.bkg_on = cfg_bus.cfg.sec_bkg;
      skip_model = 0;
      slot_nibble[n.slot] = n;
      send_order.push_back(n);
    end else begin
      skip_model++;
    end
    low_phase();
    fill.claim = 1'b0;
  endtask

  task automatic write_bunches(input nibble_c n, input int first, input int last);
    for (int b = first; b <= last; b++) begin
      low_phase();
      slot_mu.req   = 1'b1;
      slot_mu.we    = 1'b1;
      slot_mu.slot  = SLOT_W'(n.slot);
      slot_mu.addr  = BUNCH_W'(b);
      slot_mu.wdata = {16'h0, n.raw[b]};
      slot_mu.wflag = n.mu_flag[b];
      @(posedge clk);
    end
    low_phase();
    slot_mu.req = 1'b0;
  endtask

  task automatic finish_fill(input nibble_c n);
    for (int b = 0; b < 4; b++) begin
      low_phase();
      slot_mu.req  = 1'b1;
      slot_mu.we   = 1'b0;
      slot_mu.slot = SLOT_W'(n.slot);
      slot_mu.addr = BUNCH_W'(b);
      mu_expect.push_back({16'h0, n.raw[b]});
      @(posedge clk);
    end
    low_phase();
    slot_mu.req = 1'b0;
    for (int i = 0; i < 64; i++) begin
      low_phase();
      fill.int_wr   = 1'b1;
      fill.int_idx  = 7'(i);
      fill.int_data = n.integral[i];
      @(posedge clk);
    end
    low_phase();
    fill.int_wr    = 1'b0;
    fill.done      = 1'b1;
    fill.done_slot = SLOT_W'(n.slot);
    fill.done_mask = n.mask;
    @(posedge clk);
    low_phase();
    fill.done = 1'b0;
  endtask

  // AUXILIARY READOUT DRIVER
  // Words of another tag are mixed in at random and must be dropped.
  int aux_stray_percent = 0;
  int aux_late = 0;  // last words of a nibble sent after its fill, in CORRECT

  task automatic drive_aux(input nibble_c n, input int first, input int last);
    for (int b = first; b <= last; b++) begin
      int gap;
      if ($urandom_range(0, 99) < aux_stray_percent) begin
        low_phase();
        ardo.valid = 1'b1;
        ardo.tag   = n.tag + 2'd2;
        ardo.bunch = BUNCH_W'(b);
        ardo.word  = ~n.aux_word[b];
        @(posedge clk);
      end
      low_phase();
      ardo.valid = 1'b1;
      ardo.tag   = n.tag;
      ardo.bunch = BUNCH_W'(b);
      ardo.word  = n.aux_word[b];
      @(posedge clk);
      gap = $urandom_range(0, 2);
      if (gap > 0) begin
        low_phase();
        ardo.valid = 1'b0;
        repeat (gap) @(posedge clk);
      end
    end
    low_phase();
    ardo.valid = 1'b0;
  endtask

  // BACKGROUND HAND-OVER DRIVER
  // Sums of another tag follow some of the nibble's own, for the same group, and must be dropped.
  // Some groups are never sent and stay BKG_POISON, and the group in bkg_flip_group is sent with its
  // parity bit inverted.
  localparam int BKG_MAX = 16 * 4096 * 4097;

  int bkg_stray_percent = 0;
  int bkg_skip_percent = 6;
  int bkg_flip_group = -1;
  int bkg_late = 0;  // last groups sent after the fill, in CORRECT

  // Sends one sum; the expected record changes only while the nibble holds a slot with the section.
  task automatic send_sum(input nibble_c n, input int group, input logic [31:0] sum, input logic bad);
    low_phase();
    brdo.valid  = 1'b1;
    brdo.tag    = n.tag;
    brdo.group  = 5'(group);
    brdo.sum    = sum;
    brdo.parity = (^sum) ^ bad;
    if (n.bkg_on) begin
      n.bkg_word[group] = sum;
      if (bad) n.bkg_fails(group);
    end
    @(posedge clk);
  endtask

  task automatic bkg_quiet();
    low_phase();
    brdo.valid = 1'b0;
  endtask

  task automatic drive_bkg(input nibble_c n, input int first, input int last);
    for (int g = first; g <= last; g++) begin
      int gap;
      if ($urandom_range(0, 99) < bkg_skip_percent) continue;
      send_sum(n, g, 32'($urandom_range(0, BKG_MAX)), g == bkg_flip_group);
      if ($urandom_range(0, 99) < bkg_stray_percent) begin
        low_phase();
        brdo.valid  = 1'b1;
        brdo.tag    = n.tag + 2'd2;
        brdo.group  = 5'(g);
        brdo.sum    = $urandom();
        brdo.parity = 1'($urandom());
        @(posedge clk);
      end
      gap = $urandom_range(0, 2);
      if (gap > 0) begin
        bkg_quiet();
        repeat (gap) @(posedge clk);
      end
    end
    bkg_quiet();
  endtask

  task automatic flip_aux(input int slot, input int addr, input int bit_idx);
    if (slot == 0)
      dut.g_slot[0].u_aux_ram.g_macro.g_row[0].g_col[0].g_k4.u_macro.u_core.flip(addr, bit_idx);
    else
      dut.g_slot[1].u_aux_ram.g_macro.g_row[0].g_col[0].g_k4.u_macro.u_core.flip(addr, bit_idx);
  endtask

  // Claims a slot for a new nibble and fills it; a dropped nibble writes nothing. The auxiliary
  // words and background sums are sent whatever the section, because the formatter must drop them
  // while it is off. One process does the work for every caller, so that Verilator compiles the
  // drivers once and not at each of the fifty calls.
  nibble_c served_nibble;
  logic    served_taken;
  bit      nibble_request = 1'b0;

  always begin
    int late;
    int sums_late;
    wait (nibble_request);
    served_nibble = new(nibble_id, int'(cfg_bus.cfg.orbit_len));
    nibble_id++;
    late = aux_late;
    sums_late = bkg_late;
    claim(served_nibble, served_taken);
    if (served_taken) begin
      fork
        write_bunches(served_nibble, 0, served_nibble.len - 1);
        drive_aux(served_nibble, 0, served_nibble.len - 1 - late);
        drive_bkg(served_nibble, 0, NUM_GROUPS - 1 - sums_late);
      join
      finish_fill(served_nibble);
      fork
        if (late > 0) drive_aux(served_nibble, served_nibble.len - late, served_nibble.len - 1);
        if (sums_late > 0) drive_bkg(served_nibble, NUM_GROUPS - sums_late, NUM_GROUPS - 1);
      join
    end else begin
      fork
        drive_aux(served_nibble, 0, served_nibble.len - 1);
        drive_bkg(served_nibble, 0, NUM_GROUPS - 1);
      join
    end
    nibble_request = 1'b0;
  end

  task automatic run_nibble(output nibble_c n, output logic taken);
    nibble_request = 1'b1;
    wait (!nibble_request);
    n     = served_nibble;
    taken = served_taken;
  endtask

  task automatic set_geometry(input int len);
    cfg_bus.cfg.orbit_len   <= LEN_W'(len);
    cfg_bus.cfg.nibble_size <= NSIZE_W'($urandom_range(NSIZE_MIN, NSIZE_MAX));
    cfg_bus.cfg.afterglow_k <= K_W'($urandom_range(0, 128));
    @(posedge clk);
  endtask

  task automatic wait_records(input int count);
    int limit;
    limit = cycles + 400_000;
    while ((records < count) && (cycles < limit)) @(posedge clk);
    if (records < count) fail($sformatf("only %0d of %0d records arrived", records, count));
  endtask

  task automatic wait_state(input int slot, input logic [1:0] code);
    int limit;
    limit = cycles + 50_000;
    while ((stat.fmt_slot_state[2*slot+:2] != code) && (cycles < limit)) @(posedge clk);
    if (stat.fmt_slot_state[2*slot+:2] != code)
      fail($sformatf("slot %0d never reached state %0d", slot, code));
  endtask

  // EVENTS AND RECOVERY
  localparam logic [3:0] FIELD_HEADER = 4'd1;
  localparam logic [3:0] FIELD_INTEGRAL = 4'd2;
  localparam logic [3:0] FIELD_UNTRUSTED = 4'd3;
  localparam logic [3:0] FIELD_SENDER = 4'd4;
  localparam logic [3:0] FIELD_WORD = 4'd5;
  localparam logic [3:0] FIELD_BKG = 4'd6;
  localparam int GROUP_BITS = $clog2(NUM_GROUPS);

  ulm_event_t events[$];

  always @(posedge clk) begin
    if (rst_n && err_fmt.valid) events.push_back(err_fmt.ev);
  end

  // Removes one event of the formatter with this code, tag, field and index.
  task automatic expect_event(input ulm_ev_e code, input logic [NTAG_W-1:0] tag,
                              input logic [3:0] field, input int index, input string what);
    int found;
    found = -1;
    foreach (events[i]) begin
      if ((found < 0) && (events[i].code == code) && (events[i].tag == tag) &&
          ((code != EV_PARITY) || (events[i].a[31:28] == UNIT_FMT)) &&
          ((code == EV_PARITY) || (events[i].a == 32'(UNIT_FMT))) &&
          ((code != EV_PARITY) || ((events[i].a[27:24] == field) &&
                                   ((index < 0) || (events[i].a[23:0] == 24'(index))))))
        found = i;
    end
    if (found < 0) begin
      fail($sformatf("%s: no event %s tag %0d field %0d", what, code.name(), tag, field));
      foreach (events[i])
      $display("  event %s tag %0d a %08h", events[i].code.name(), events[i].tag, events[i].a);
    end else events.delete(found);
  endtask

  // Removes one slot word event with this code, tag and bunch.
  task automatic expect_slot_event(input ulm_ev_e code, input logic [NTAG_W-1:0] tag,
                                   input int bunch, input string what);
    int found;
    found = -1;
    foreach (events[i]) begin
      if ((found < 0) && (events[i].code == code) && (events[i].tag == tag) &&
          (events[i].a == 32'(bunch)))
        found = i;
    end
    if (found < 0) begin
      fail($sformatf("%s: no event %s tag %0d bunch %0d", what, code.name(), tag, bunch));
      foreach (events[i])
      $display("  event %s tag %0d a %08h", events[i].code.name(), events[i].tag, events[i].a);
    end else events.delete(found);
  endtask

  // Removes one event for each sum of the record that failed its check.
  task automatic expect_bkg_events(input nibble_c n, input string what);
    foreach (n.bkg_events[i]) begin
      expect_event(EV_PARITY, n.tag, FIELD_BKG, n.bkg_events[i], $sformatf("%s, group %0d", what,
                                                                           n.bkg_events[i]));
    end
    n.bkg_events.delete();
  endtask

  // Every slot in FILL or CORRECT, and every illegal one, is dropped and counted.
  task automatic reinit_units();
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      if ((slot_nibble[s] != null) && (slot_nibble[s] != sending) &&
          (stat.fmt_slot_state[2*s+:2] == 2'd1)) begin
        for (int i = send_order.size() - 1; i >= 0; i--) begin
          if (send_order[i] == slot_nibble[s]) send_order.delete(i);
        end
        skip_model += slot_nibble[s].skip + 1;
        slot_nibble[s] = null;
      end
    end
    rcv.reinit <= 1'b1;
    @(posedge clk);
    rcv.reinit <= 1'b0;
  endtask

  task automatic wait_fault(input int limit_cycles, input logic timeout,
                            input logic [NTAG_W-1:0] tag, input string what);
    int limit;
    limit = cycles + limit_cycles;
    while (!rcv.fault && (cycles < limit)) @(posedge clk);
    if (!rcv.fault) fail($sformatf("%s: no fault after %0d cycles", what, limit_cycles));
    else if ((rcv.timeout !== timeout) || (rcv.tag !== tag))
      fail($sformatf(
           "%s: fault with timeout %0b tag %0d, expected %0b and %0d",
           what,
           rcv.timeout,
           rcv.tag,
           timeout,
           tag
           ));
  endtask

  // Sets one field of a bunch's auxiliary word to its maximum: a bin, a coincidence count or the
  // out-of-time sum.
  task automatic aux_poison(input nibble_c n, input int bunch, input int index, input logic [1:0] kind);
    logic [159:0] bin_values;
    logic [51:0] coinc;
    logic [19:0] oot;
    bin_values  = {n.aux_word[bunch].data1, n.aux_word[bunch].data0};
    coinc = n.aux_word[bunch].data2.coinc;
    oot   = n.aux_word[bunch].data2.oot;
    case (kind)
      2'd0: bin_values[20*index+:20] = '1;
      2'd1: coinc[13*index+:13] = '1;
      default: oot = '1;
    endcase
    n.aux_word[bunch] = aux_encode(bin_values, coinc, oot);
  endtask

  // FLAG THAT THE AUXILIARY READ RETURNED
  // The sender's states in the order a record passes them: idle, the sections before the auxiliary
  // one, three points where the words of a bunch arrive, the trailer while auxiliary words are still
  // in the read pipeline, and the end of the record after the last of them.
  localparam int AUX_FLAG_POINTS = 10;
  localparam int AUX_FLAG_VOTED = 3;  // strike number of the voted value, after the three copies
  localparam logic [4:0] SENDER_IDLE = 5'b00000;
  localparam logic [4:0] SENDER_HEADER = 5'b00011;
  localparam logic [4:0] SENDER_BUNCH = 5'b00101;
  localparam logic [4:0] SENDER_UNTRUSTED = 5'b00110;
  localparam logic [4:0] SENDER_INTEGRAL = 5'b01001;
  localparam logic [4:0] SENDER_TRAILER = 5'b01010;
  localparam logic [4:0] SENDER_CRC = 5'b01100;
  localparam logic [4:0] SENDER_AUX = 5'b01111;
  localparam logic [4:0] SENDER_BKG = 5'b10001;

  function automatic string aux_flag_point_name(input int point);
    case (point)
      0: return "idle";
      1: return "header";
      2: return "bunch words";
      3: return "untrusted bitmap";
      4: return "integrals";
      5: return "first auxiliary word";
      6: return "middle of a bunch";
      7: return "next bunch loaded";
      8: return "trailer with auxiliary words in flight";
      default: return "after the last auxiliary word";
    endcase
  endfunction

  // The voted value is in use from the first codeword load to the arrival of the last auxiliary word.
  function automatic logic aux_flag_in_use(input int point);
    return (point >= 5) && (point <= 8);
  endfunction

  function automatic logic aux_in_flight();
    for (int s = 1; s <= SLOT_RD_LAT; s++) begin
      if ((dut.u_sender.desc[s].valid === 1'b1) && (dut.u_sender.desc[s].section === SENDER_AUX)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic aux_flag_point_reached(input int point);
    logic [4:0] section;
    logic arrives;
    section = dut.u_sender.section;
    arrives = (dut.u_sender.arrive.valid === 1'b1) && (dut.u_sender.arrive.section === SENDER_AUX);
    case (point)
      0: return (dut.u_sender.record_open === 1'b0) && (section === SENDER_IDLE);
      1: return (dut.u_sender.record_open === 1'b1) && (section === SENDER_HEADER);
      2: return section === SENDER_BUNCH;
      3: return section === SENDER_UNTRUSTED;
      4: return section === SENDER_INTEGRAL;
      5: return arrives && (dut.u_sender.arrive.idx === '0);
      6: return arrives && (dut.u_sender.arrive.idx[2:0] === 3'd4) && ((dut.u_sender.arrive.idx >> 3) >= 1);
      7: return arrives && (dut.u_sender.arrive.idx[2:0] === 3'd7) && (dut.u_sender.aux_hold_load === 1'b1) &&
             ((dut.u_sender.fetch.idx >> 3) >= 2);
      8: return ((section === SENDER_TRAILER) || (section === SENDER_CRC)) && aux_in_flight();
      default:
      return (dut.u_sender.record_open === 1'b1) && !aux_in_flight() &&
          ((section === SENDER_TRAILER) || (section === SENDER_CRC) || (section === SENDER_IDLE));
    endcase
  endfunction

  task automatic aux_flag_wait(input int point);
    int limit;
    limit = cycles + 20_000;
    do @(negedge clk); while (!aux_flag_point_reached(point) && (cycles < limit));
    if (!aux_flag_point_reached(point)) fail($sformatf("sender never reached: %s", aux_flag_point_name(point)));
  endtask

  // Flips copy 0, 1 or 2 between two edges, or the voted value for one edge, as if all three copies
  // flipped together.
  logic aux_flag_forced;

  task automatic aux_flag_strike(input int copy, input int point);
    logic voted;
    logic [2:0] copies;
    voted = dut.u_sender.aux_hold_ok;
    aux_flag_forced = ~voted;
    case (copy)
      0: dut.u_sender.u_aux_hold_ok.g_copy[0].u_copy.state = ~dut.u_sender.u_aux_hold_ok.g_copy[0].u_copy.state;
      1: dut.u_sender.u_aux_hold_ok.g_copy[1].u_copy.state = ~dut.u_sender.u_aux_hold_ok.g_copy[1].u_copy.state;
      2: dut.u_sender.u_aux_hold_ok.g_copy[2].u_copy.state = ~dut.u_sender.u_aux_hold_ok.g_copy[2].u_copy.state;
      default: force dut.u_sender.u_aux_hold_ok.q = aux_flag_forced;
    endcase
    #0;
    if ((copy < AUX_FLAG_VOTED) && (dut.u_sender.aux_hold_ok !== voted))
      fail($sformatf("%s: one flipped copy changed the voted flag to %b", aux_flag_point_name(point),
                     dut.u_sender.aux_hold_ok));
    if ((copy == AUX_FLAG_VOTED) && (dut.u_sender.aux_hold_ok !== ~voted))
      fail($sformatf("%s: the voted flag was not flipped", aux_flag_point_name(point)));
    @(negedge clk);
    if (copy == AUX_FLAG_VOTED) release dut.u_sender.u_aux_hold_ok.q;
    copies = {dut.u_sender.u_aux_hold_ok.g_copy[2].u_copy.state, dut.u_sender.u_aux_hold_ok.g_copy[1].u_copy.state,
              dut.u_sender.u_aux_hold_ok.g_copy[0].u_copy.state};
    if ((copy < AUX_FLAG_VOTED) && (copies !== {3{dut.u_sender.aux_hold_ok}}))
      fail($sformatf("%s: flipped copy not rewritten, copies %b", aux_flag_point_name(point), copies));
    $display("auxiliary read flag: %s flipped from %b at cycle %0d, %s, copies then %b",
             (copy < AUX_FLAG_VOTED) ? $sformatf("copy %0d", copy) : "voted value", voted, cycles,
             aux_flag_point_name(point), copies);
  endtask

  // TEST SEQUENCE
  int ready_percent_list[4] = '{100, 60, 10, 35};
  int lengths[4] = '{100, MIN_ORBIT, 129, NUM_SLOTS};
  int aux_ready_list[3] = '{100, 60, 10};
  int aux_lengths[3] = '{NUM_SLOTS, MIN_ORBIT, 129};

  initial begin
    nibble_c n;
    nibble_c held;
    logic taken;
    int expected_records;
    logic [31:0] skip_before;
    int aux_bunch;
    int aux_start;
    int correct_bound;

    cfg_bus.cfg = '0;
    cfg_bus.ctrl = '0;
    bist.cmd = '0;
    fill.claim = 1'b0;
    fill.claim_tag = '0;
    fill.int_wr = 1'b0;
    fill.int_idx = '0;
    fill.int_data = '0;
    fill.done = 1'b0;
    fill.done_slot = '0;
    fill.done_mask = '0;
    slot_mu.req = 1'b0;
    slot_mu.we = 1'b0;
    slot_mu.slot = '0;
    slot_mu.addr = '0;
    slot_mu.wdata = '0;
    slot_mu.wflag = 1'b0;
    slot_ag.req = 1'b0;
    slot_ag.we = 1'b0;
    slot_ag.slot = '0;
    slot_ag.addr = '0;
    slot_ag.wdata = '0;
    slot_ag.wflag = 1'b0;
    job.busy = 1'b0;
    job.done = 1'b0;
    job.pedestal = '0;
    map_bus.ack = 1'b0;
    map_bus.map = '0;
    ctx_bus.ctx = '0;
    rcv.reinit = 1'b0;
    ardo.valid = 1'b0;
    ardo.tag = '0;
    ardo.bunch = '0;
    ardo.word = '0;
    brdo.valid = 1'b0;
    brdo.tag = '0;
    brdo.group = '0;
    brdo.sum = '0;
    brdo.parity = 1'b0;

    if (crc_string("123456789") != 32'hCBF4_3926) fail("CRC model fails its check value");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!stat.fmt_idle || !fill.avail) fail("not idle after reset");
    expected_records = 0;

    // NORMAL RECORDS UNDER BACKPRESSURE
    foreach (ready_percent_list[i]) begin
      ready_percent = ready_percent_list[i];
      set_geometry(lengths[i]);
      run_nibble(n, taken);
      if (!taken) fail("claim refused with free slots");
      expected_records++;
      if (i == 2) begin
        repeat (60) @(posedge clk);
        stall = 1'b1;
        repeat (5000) @(posedge clk);
        stall = 1'b0;
      end
      wait_records(expected_records);
    end

    // AUXILIARY SECTION UNDER BACKPRESSURE
    // Words of another tag come between the nibble's own, and the last ones arrive in CORRECT.
    cfg_bus.cfg.sec_aux <= 1'b1;
    aux_stray_percent = 20;
    foreach (aux_ready_list[i]) begin
      ready_percent = aux_ready_list[i];
      aux_late = (i == 1) ? 5 : 0;
      set_geometry(aux_lengths[i]);
      if (i == 0) begin
        // a restart orbit opens the readout, so the claim order checker is armed
        ctx_bus.ctx.restart <= 1'b1;
        ctx_bus.ctx.tag <= NTAG_W'(nibble_id + 1);
        @(posedge ctx_bus.xing);
        @(posedge clk);
      end
      run_nibble(n, taken);
      if (!taken) fail("claim refused with free slots");
      ctx_bus.ctx.restart <= 1'b0;
      expected_records++;
      if (i == 2) begin
        repeat (60) @(posedge clk);
        stall = 1'b1;
        repeat (3000) @(posedge clk);
        stall = 1'b0;
      end
      wait_records(expected_records);
    end
    aux_late = 0;
    aux_stray_percent = 0;
    if (events.size() != 0) fail($sformatf("%0d events after clean auxiliary words", events.size()));

    // FLIPPED AND POISONED AUXILIARY CODEWORDS
    // Bits are flipped in the readout words and, while the record waits, in the slot RAM.
    set_geometry(NUM_SLOTS);
    ready_percent = 70;
    map_hold = 1'b1;
    n = new(nibble_id, NUM_SLOTS);
    nibble_id++;
    n.aux_word[0][3] = ~n.aux_word[0][3];
    n.aux_word[1][170] = ~n.aux_word[1][170];
    n.aux_word[2][180] = ~n.aux_word[2][180];
    n.aux_word[2][230] = ~n.aux_word[2][230];
    aux_poison(n, 3, 5, 2'd0);
    aux_poison(n, 4, 2, 2'd1);
    aux_poison(n, 5, 0, 2'd2);
    n.aux_word[5][200] = ~n.aux_word[5][200];
    n.aux_word[6][10] = ~n.aux_word[6][10];
    n.aux_word[6][100] = ~n.aux_word[6][100];
    n.aux_word[6][101] = ~n.aux_word[6][101];
    n.aux_word[7][252] = ~n.aux_word[7][252];
    n.aux_word[7][253] = ~n.aux_word[7][253];
    aux_poison(n, NUM_SLOTS - 1, 0, 2'd1);
    n.aux_word[NUM_SLOTS-1][0] = ~n.aux_word[NUM_SLOTS-1][0];
    n.aux_word[NUM_SLOTS-1][79] = ~n.aux_word[NUM_SLOTS-1][79];
    claim(n, taken);
    fork
      write_bunches(n, 0, n.len - 1);
      drive_aux(n, 0, n.len - 1);
    join
    finish_fill(n);
    wait_state(n.slot, 2'd2);
    @(negedge clk);
    flip_aux(n.slot, 8, 60);
    n.aux_word[8][60] = ~n.aux_word[8][60];
    flip_aux(n.slot, 9, 90);
    flip_aux(n.slot, 9, 150);
    n.aux_word[9][90] = ~n.aux_word[9][90];
    n.aux_word[9][150] = ~n.aux_word[9][150];
    flip_aux(n.slot, 10, 255);
    n.aux_word[10][255] = ~n.aux_word[10][255];
    map_hold = 1'b0;
    expected_records++;
    wait_records(expected_records);
    begin
      logic [1:0] expected_status[11];
      expected_status = '{2'd1, 2'd1, 2'd2, 2'd3, 2'd3, 2'd3, 2'd2, 2'd2, 2'd1, 2'd2, 2'd1};
      foreach (expected_status[b]) begin
        if (n.aux_status[b] != expected_status[b])
          fail($sformatf("model gives bunch %0d status %0d, test meant %0d", b, n.aux_status[b],
                         expected_status[b]));
      end
      if (n.aux_status[NUM_SLOTS-1] != 2'd2) fail("model misses the poisoned uncorrectable word");
      if (n.aux_status[11] != 2'd0) fail("model flags a clean auxiliary word");
    end
    if (events.size() != 0) fail($sformatf("%0d events after auxiliary codeword errors", events.size()));

    // BOTH SLOTS FULL, THIRD AND FOURTH CLAIMS DROPPED
    // The dropped nibbles' auxiliary words, and words with the tag of a waiting slot, go nowhere.
    set_geometry(100);
    stall = 1'b1;
    run_nibble(n, taken);
    wait_state(n.slot, 2'd3);
    run_nibble(n, taken);
    wait_state(n.slot, 2'd2);
    run_nibble(n, taken);
    if (taken) fail("third claim taken with both slots full");
    run_nibble(n, taken);
    if (taken) fail("fourth claim taken with both slots full");
    for (int s = 0; s < NUM_REC_SLOTS; s++) begin
      nibble_c waiting;
      waiting = new(slot_nibble[s].id, slot_nibble[s].len);
      drive_aux(waiting, 0, waiting.len - 1);
    end
    ready_percent = 10;
    stall = 1'b0;
    expected_records += 2;
    wait_records(expected_records);
    ready_percent = 70;
    run_nibble(n, taken);
    if (n.skip != 2) fail($sformatf("skip field %0d after two dropped nibbles", n.skip));
    expected_records++;
    wait_records(expected_records);

    // SECTION OFF AGAIN
    // The slots last held records with the section, and the words sent now are dropped.
    cfg_bus.cfg.sec_aux <= 1'b0;
    for (int i = 0; i < 2; i++) begin
      run_nibble(n, taken);
      if (n.aux_on) fail("section still on after RECORD_SECTIONS cleared");
      expected_records++;
      wait_records(expected_records);
    end

    // BACKGROUND SECTION UNDER BACKPRESSURE
    // Sums of another tag come between the nibble's own, some groups never arrive, the last ones
    // arrive in CORRECT, and one sum comes with its parity bit inverted.
    cfg_bus.cfg.sec_bkg <= 1'b1;
    bkg_stray_percent = 20;
    foreach (aux_ready_list[i]) begin
      ready_percent = aux_ready_list[i];
      bkg_late = (i == 1) ? 6 : 0;
      bkg_flip_group = (i == 2) ? 0 : ((i == 1) ? NUM_GROUPS - 1 : 17);
      set_geometry(aux_lengths[i]);
      run_nibble(n, taken);
      if (!taken) fail("claim refused with free slots");
      if (!n.bkg_on) fail("background section off with RECORD_SECTIONS bit 1 set");
      expected_records++;
      wait_records(expected_records);
      expect_bkg_events(n, "sum handed over with bad parity");
    end
    bkg_late = 0;
    bkg_flip_group = -1;
    bkg_stray_percent = 0;
    if (events.size() != 0) fail($sformatf("%0d events after the background section", events.size()));

    // both sections, with the sink always ready
    cfg_bus.cfg.sec_aux <= 1'b1;
    ready_percent = 100;
    set_geometry(MIN_ORBIT);
    run_nibble(n, taken);
    expected_records++;
    wait_records(expected_records);
    if (!n.aux_on || !n.bkg_on) fail("both sections not on");
    cfg_bus.cfg.sec_aux <= 1'b0;

    // HELD SUMS OF EACH SLOT
    // Slot 0 waits in SEND behind a stalled sink and slot 1 in READY. A sum bit of slot 0 and a
    // parity bit of slot 1 are flipped, and sums of both tags handed over now are dropped.
    set_geometry(100);
    stall = 1'b1;
    run_nibble(held, taken);
    wait_state(held.slot, 2'd3);
    run_nibble(n, taken);
    wait_state(n.slot, 2'd2);
    if ((held.slot != 0) || (n.slot != 1)) fail("slots not taken in order");
    @(negedge clk);
    dut.bkg_sum[0][3][17] = ~dut.bkg_sum[0][3][17];
    held.bkg_fails(3);
    dut.bkg_parity[1][30] = ~dut.bkg_parity[1][30];
    n.bkg_fails(30);
    @(posedge clk);
    begin
      nibble_c stale;
      stale = new(n.id, n.len);
      send_sum(stale, 7, 32'd12345, 1'b0);
      stale = new(held.id, held.len);
      send_sum(stale, 8, 32'd54321, 1'b0);
      bkg_quiet();
    end
    stall = 1'b0;
    expected_records += 2;
    wait_records(expected_records);
    expect_bkg_events(held, "flipped sum bit in slot 0");
    expect_bkg_events(n, "flipped parity bit in slot 1");
    if (events.size() != 0) fail($sformatf("%0d extra events after held sum flips", events.size()));

    // SENDER UPSETS IN THE BACKGROUND SECTION
    // A flip in the select register fails that sum's check like a flip in the slot. A flip in the
    // fetch register fails the record word and inverts the CRC word, and one in the sender counter
    // cuts the record.
    set_geometry(MIN_ORBIT);
    for (int kind = 0; kind < 3; kind++) begin
      int group;
      int bkg_start;
      ready_percent = 60;
      run_nibble(n, taken);
      bkg_start = REC_HDR_WORDS + n.len + (n.len + 31) / 32 + 64;
      wait_state(n.slot, 2'd3);
      case (kind)
        0: begin
          do @(negedge clk); while (!((dut.bkg_fetch === 1'b1) && (dut.u_sender.fetch.idx >= 10)));
          group = int'(dut.u_sender.fetch.idx[4:0]);
          dut.bkg_selected[5] = ~dut.bkg_selected[5];
          n.bkg_fails(group);
        end
        1: begin
          do @(negedge clk); while (!((dut.bkg_fetch === 1'b1) && (dut.u_sender.fetch.idx >= 20)));
          @(negedge clk);
          dut.u_sender.bkg_sum_q[4] = ~dut.u_sender.bkg_sum_q[4];
          crc_fail_expected = 1'b1;
        end
        default: begin
          wait (received.size() >= bkg_start + 10);
          @(negedge clk);
          if (dut.u_sender.section !== SENDER_BKG) fail("sender not in the background section");
          dut.u_sender.idx[1] = ~dut.u_sender.idx[1];
          cut_expected = 1'b1;
        end
      endcase
      $display("background section sender upset %0d at cycle %0d", kind, cycles);
      expected_records++;
      wait_records(expected_records);
      if (kind == 0) expect_bkg_events(n, "flipped select register");
      if (kind == 1) expect_event(EV_PARITY, n.tag, FIELD_WORD, n.slot, "background fetch register");
      if (kind == 2) begin
        if ((cut_words < bkg_start + 11) || (cut_words > bkg_start + 30))
          fail($sformatf("sender fault in the background section: record cut after %0d words", cut_words));
        expect_event(EV_PARITY, n.tag, FIELD_SENDER, -1, "sender counter in the background section");
        repeat (5) @(posedge clk);
        run_nibble(n, taken);
        if (n.skip != 1) fail($sformatf("sender fault in the background section: skip field %0d", n.skip));
        expected_records++;
        wait_records(expected_records);
      end
      repeat (5) @(posedge clk);
    end
    ready_percent = 100;
    if (events.size() != 0) fail($sformatf("%0d extra events after background sender upsets", events.size()));
    if (rcv.fault) fail("processing fault raised by a background sender upset");

    // ONE COPY OF THE TAKE REGISTER
    // A flipped copy of the group or of the other slot's write bit is outvoted before the write.
    n = new(nibble_id, MIN_ORBIT);
    nibble_id++;
    claim(n, taken);
    write_bunches(n, 0, n.len - 1);
    send_sum(n, 9, 32'h0012_3456, 1'b0);
    bkg_quiet();
    dut.u_bkg_take.g_copy[1].u_copy.state[0] = ~dut.u_bkg_take.g_copy[1].u_copy.state[0];
    @(posedge clk);
    send_sum(n, 20, 32'h0065_4321, 1'b0);
    bkg_quiet();
    dut.u_bkg_take.g_copy[2].u_copy.state[GROUP_BITS + 1 - n.slot] =
        ~dut.u_bkg_take.g_copy[2].u_copy.state[GROUP_BITS + 1 - n.slot];
    @(posedge clk);
    @(negedge clk);
    if ((dut.bkg_sum[n.slot][9] !== 32'h0012_3456) || (dut.bkg_sum[n.slot][8] !== BKG_POISON))
      fail("sum filed under another group after one flipped copy");
    if (dut.bkg_sum[1-n.slot][20] === 32'h0065_4321) fail("sum written into the other slot");
    finish_fill(n);
    expected_records++;
    wait_records(expected_records);

    // SECTION OFF AGAIN
    cfg_bus.cfg.sec_bkg <= 1'b0;
    bkg_flip_group = 5;
    for (int i = 0; i < 2; i++) begin
      run_nibble(n, taken);
      if (n.bkg_on) fail("background section still on after RECORD_SECTIONS cleared");
      expected_records++;
      wait_records(expected_records);
    end
    bkg_flip_group = -1;
    if (events.size() != 0) fail($sformatf("%0d events with the background section off", events.size()));

    // SLOT RAM SINGLE AND DOUBLE BIT ERRORS
    set_geometry(NUM_SLOTS);
    ready_percent = 50;
    n = new(nibble_id, NUM_SLOTS);
    nibble_id++;
    n.sbe_bunch.push_back(7);
    n.sbe_bit.push_back(SLOT_DATA_W + 3);
    claim(n, taken);
    write_bunches(n, 0, n.len - 1);
    finish_fill(n);
    expected_records++;
    wait_records(expected_records);
    expect_slot_event(EV_SLOT_SBE, n.tag, 7, "check bit flipped");
    if (events.size() != 0) fail($sformatf("%0d extra events after one slot error", events.size()));

    // the last bunch word and the first bitmap word both fail, as close as the stream allows
    ready_percent = 100;
    map_hold = 1'b1;
    n = new(nibble_id, NUM_SLOTS);
    nibble_id++;
    n.sbe_bunch.push_back(3);
    n.sbe_bit.push_back(12);
    n.sbe_bunch.push_back(40);
    n.sbe_bit.push_back(31);
    n.dbe_bunch.push_back(NUM_SLOTS - 2);
    n.dbe_bit0.push_back(2);
    n.dbe_bit1.push_back(29);
    n.dbe_bunch.push_back(NUM_SLOTS - 1);
    n.dbe_bit0.push_back(17);
    n.dbe_bit1.push_back(18);
    claim(n, taken);
    write_bunches(n, 0, n.len - 1);
    finish_fill(n);
    wait_state(n.slot, 2'd2);
    @(negedge clk);
    dut.u_fields.untrusted_bits[n.slot][0][5] = ~dut.u_fields.untrusted_bits[n.slot][0][5];
    n.ones_words.push_back(0);
    map_hold = 1'b0;
    expected_records++;
    wait_records(expected_records);
    expect_slot_event(EV_SLOT_SBE, n.tag, 3, "data bit 12 flipped");
    expect_slot_event(EV_SLOT_SBE, n.tag, 40, "data bit 31 flipped");
    expect_slot_event(EV_SLOT_DBE, n.tag, NUM_SLOTS - 2, "data bits 2 and 29 flipped");
    expect_slot_event(EV_SLOT_DBE, n.tag, NUM_SLOTS - 1, "data bits 17 and 18 flipped");
    expect_event(EV_PARITY, n.tag, FIELD_UNTRUSTED, 0, "bitmap word after the last bunch");
    if (events.size() != 0) fail($sformatf("%0d extra events after slot errors", events.size()));

    // SOFT RESET WHILE A RECORD IS SENT
    set_geometry(120);
    ready_percent = 30;
    run_nibble(held, taken);
    wait_state(held.slot, 2'd3);
    repeat (50) @(posedge clk);
    stall = 1'b1;
    n = new(nibble_id, 120);
    nibble_id++;
    claim(n, taken);
    write_bunches(n, 0, 59);
    run_nibble(n, taken);
    if (taken) fail("claim taken with one slot sending and one filling");
    if (stat.fmt_slot_state != {2'd1, 2'd3} && stat.fmt_slot_state != {2'd3, 2'd1}) begin
      fail($sformatf("slot states %b while sending and filling", stat.fmt_slot_state));
    end
    soft_request = 1'b1;
    repeat (2 * NUM_PHASES) @(posedge clk);
    if (skip_model != 0) fail("skip model not cleared");
    if (!fill.avail) fail("no slot free after soft reset");
    ready_percent = 20;
    stall = 1'b0;
    expected_records++;
    wait_records(expected_records);
    ready_percent = 100;
    run_nibble(n, taken);
    if (n.skip != 0) fail($sformatf("skip field %0d after soft reset", n.skip));
    expected_records++;
    wait_records(expected_records);

    // RECORD ORDER WHEN A SLOT IS REUSED WHILE THE OTHER IS STILL IN CORRECTION
    stall = 1'b1;
    run_nibble(n, taken);
    wait_state(n.slot, 2'd3);
    ag_hold = 1'b1;
    run_nibble(n, taken);
    wait_state(n.slot, 2'd1);
    ready_percent = 100;
    stall = 1'b0;
    expected_records++;
    wait_records(expected_records);
    repeat (5) @(posedge clk);
    run_nibble(n, taken);
    if (!taken) fail("claim of the slot freed by the sent record refused");
    repeat (20) @(posedge clk);
    ag_hold = 1'b0;
    expected_records += 2;
    wait_records(expected_records);

    // SOFT RESET DURING THE CORRECTION
    run_nibble(n, taken);
    repeat (60) @(posedge clk);
    if (stat.fmt_slot_state[2*n.slot+:2] != 2'd1) fail("slot not in correction");
    soft_request = 1'b1;
    repeat (2 * NUM_PHASES) @(posedge clk);
    repeat (5) @(posedge clk);
    if (!stat.fmt_idle) fail("slot kept after a soft reset during the correction");
    if (ag_aborts != 1) fail("correction not stopped by the soft reset");
    run_nibble(n, taken);
    expected_records++;
    wait_records(expected_records);

    // SOFT RESET WHILE THE MAP IS REQUESTED
    map_hold = 1'b1;
    run_nibble(n, taken);
    wait_state(n.slot, 2'd2);
    repeat (5) @(posedge clk);
    soft_request = 1'b1;
    repeat (2 * NUM_PHASES) @(posedge clk);
    map_hold = 1'b0;
    repeat (30) @(posedge clk);
    if (!stat.fmt_idle) fail("slot kept after a soft reset during the map request");
    run_nibble(n, taken);
    expected_records++;
    wait_records(expected_records);

    // REINIT DROPS A FILL SLOT AND KEEPS A READY ONE
    skip_before = skip_model;
    set_geometry(100);
    ready_percent = 100;
    map_hold = 1'b1;
    run_nibble(held, taken);
    wait_state(held.slot, 2'd2);
    n = new(nibble_id, 100);
    nibble_id++;
    claim(n, taken);
    write_bunches(n, 0, 49);
    repeat (10) @(posedge clk);
    if (rcv.fault) fail("fault raised by a slot in FILL inside its bound");
    reinit_units();
    repeat (3) @(posedge clk);
    if (stat.fmt_slot_state[2*n.slot+:2] != 2'd0) fail("FILL slot not freed by reinit");
    if (stat.fmt_slot_state[2*held.slot+:2] != 2'd2) fail("READY slot not kept by reinit");
    map_hold = 1'b0;
    expected_records++;
    wait_records(expected_records);

    // REINIT DROPS A SLOT IN CORRECTION
    ag_hold = 1'b1;
    run_nibble(n, taken);
    repeat (20) @(posedge clk);
    if (!job.busy) fail("correction job not started");
    expected_records = ag_aborts;
    reinit_units();
    repeat (5) @(posedge clk);
    ag_hold = 1'b0;
    if (ag_aborts != expected_records + 1) fail("correction not stopped by reinit");
    if (!stat.fmt_idle) fail("slot in correction not freed by reinit");
    expected_records = records;
    run_nibble(n, taken);
    if (n.skip != 2) fail($sformatf("skip field %0d after two nibbles dropped by reinit", n.skip));
    if (n.skip != skip_before + 2) fail("skip count of a dropped nibble lost");
    expected_records++;
    wait_records(expected_records);

    // PROGRESS BOUND OF A SLOT LEFT IN FILL
    n = new(nibble_id, 100);
    nibble_id++;
    claim(n, taken);
    write_bunches(n, 0, 9);
    rcv_hold = 1'b1;
    repeat (32 * (100 + 64) + 100) @(posedge clk);
    if (rcv.fault) fail("progress bound passed while a recovery was pending");
    rcv_hold = 1'b0;
    repeat (32 * (100 + 64) - 200) @(posedge clk);
    if (rcv.fault) fail("progress bound passed early");
    wait_fault(300, 1'b1, n.tag, "slot left in FILL");
    if (job.start) fail("job started");
    reinit_units();
    repeat (2) @(posedge clk);
    if (rcv.fault) fail("fault held after reinit");
    if (!stat.fmt_idle) fail("slot left in FILL not freed by reinit");

    // PROGRESS BOUND OF A SLOT HELD IN CORRECT
    ag_hold = 1'b1;
    run_nibble(n, taken);
    correct_bound = 32 * (2 * n.len + int'(n.k) + 144);
    repeat (correct_bound - 100) @(posedge clk);
    if (!job.busy) fail("correction job not started");
    if (rcv.fault) fail("progress bound of CORRECT passed early");
    wait_fault(300, 1'b1, n.tag, "slot held in CORRECT");
    reinit_units();
    repeat (5) @(posedge clk);
    ag_hold = 1'b0;
    if (rcv.fault) fail("fault held after reinit");
    if (!stat.fmt_idle) fail("slot held in CORRECT not freed by reinit");

    // A NIBBLE IS STILL CORRECTED AND SENT WHILE ANOTHER UNIT'S RECOVERY IS PENDING
    rcv_hold = 1'b1;
    run_nibble(n, taken);
    expected_records++;
    wait_records(expected_records);
    rcv_hold = 1'b0;

    // ILLEGAL STATE OF A WAITING SLOT
    stall = 1'b1;
    run_nibble(held, taken);
    wait_state(held.slot, 2'd3);
    run_nibble(n, taken);
    wait_state(n.slot, 2'd2);
    @(negedge clk);
    dut.slot_state[n.slot][2] = ~dut.slot_state[n.slot][2];
    wait_fault(3, 1'b0, n.tag, "READY slot with a flipped state bit");
    if (stat.fmt_slot_state[2*n.slot+:2] != 2'd1) fail("illegal slot state not shown as busy");
    repeat (20) @(posedge clk);
    reinit_units();
    repeat (2) @(posedge clk);
    if (stat.fmt_slot_state[2*n.slot+:2] != 2'd0) fail("illegal slot not freed by reinit");
    stall = 1'b0;
    expected_records++;
    wait_records(expected_records);

    // SKIP COUNTER, HEADER, INTEGRAL AND BITMAP PARITY AT SEND
    @(negedge clk);
    dut.u_skip.count[4] = ~dut.u_skip.count[4];
    skip_model = skip_model ^ 32'h10;
    map_hold = 1'b1;
    run_nibble(n, taken);
    wait_state(n.slot, 2'd2);
    @(negedge clk);
    dut.u_fields.slot_integral[n.slot][17][9] = ~dut.u_fields.slot_integral[n.slot][17][9];
    dut.u_fields.untrusted_bits[n.slot][1][3] = ~dut.u_fields.untrusted_bits[n.slot][1][3];
    n.header_parity = 1'b1;
    n.integral[17] = INT_POISON;
    n.integral_parity = 1'b1;
    n.ones_words.push_back(1);
    map_hold = 1'b0;
    expected_records++;
    wait_records(expected_records);
    expect_event(EV_PARITY, n.tag, FIELD_HEADER, -1, "skip counter");
    expect_event(EV_PARITY, n.tag, FIELD_INTEGRAL, 17, "integral");
    expect_event(EV_PARITY, n.tag, FIELD_UNTRUSTED, 1, "bitmap word");

    map_hold = 1'b1;
    run_nibble(n, taken);
    wait_state(n.slot, 2'd2);
    @(negedge clk);
    dut.u_fields.slot_mask[n.slot][5] = ~dut.u_fields.slot_mask[n.slot][5];
    n.mask[5] = ~n.mask[5];
    n.header_parity = 1'b1;
    map_hold = 1'b0;
    expected_records++;
    wait_records(expected_records);
    expect_event(EV_PARITY, n.tag, FIELD_HEADER, -1, "valid-group mask");

    // an upset in the map copy after the header has left shows in the trailer
    run_nibble(n, taken);
    wait (received.size() >= 40);
    @(negedge clk);
    dut.u_fields.map_q.jump_pos[3] = ~dut.u_fields.map_q.jump_pos[3];
    n.header_parity = 1'b1;
    expected_records++;
    wait_records(expected_records);
    expect_event(EV_PARITY, n.tag, FIELD_HEADER, -1, "map copy while sending");

    // the scan word is covered by the same check
    run_nibble(n, taken);
    wait (received.size() >= 40);
    @(negedge clk);
    dut.u_fields.map_q.scan.step[7] = ~dut.u_fields.map_q.scan.step[7];
    n.header_parity = 1'b1;
    expected_records++;
    wait_records(expected_records);
    expect_event(EV_PARITY, n.tag, FIELD_HEADER, -1, "scan word of the map copy while sending");

    // a scan word flipped before it leaves goes out as stored, with the trailer bit set
    run_nibble(n, taken);
    wait (received.size() >= 8);
    @(negedge clk);
    dut.u_fields.map_q.scan.step[3] = ~dut.u_fields.map_q.scan.step[3];
    n.map_words[12][3] = ~n.map_words[12][3];
    n.header_parity = 1'b1;
    expected_records++;
    wait_records(expected_records);
    expect_event(EV_PARITY, n.tag, FIELD_HEADER, -1, "scan word before it is sent");

    // the map of another nibble, as after an upset in the request tag
    map_wrong_tag = 1'b1;
    run_nibble(n, taken);
    expected_records++;
    wait_records(expected_records);
    expect_event(EV_PARITY, n.tag, FIELD_HEADER, -1, "map of another tag");
    if (events.size() != 0) fail($sformatf("%0d extra events after parity upsets", events.size()));

    // SENDER FAULTS MID-RECORD
    set_geometry(NUM_SLOTS);
    for (int kind = 0; kind < 2; kind++) begin
      ready_percent = 60;
      run_nibble(n, taken);
      wait_state(n.slot, 2'd3);
      wait (received.size() >= 40);
      @(negedge clk);
      cut_expected = 1'b1;
      if (kind == 0) dut.u_sender.idx[3] = ~dut.u_sender.idx[3];
      else dut.u_sender.section[1] = ~dut.u_sender.section[1];
      expected_records++;
      wait_records(expected_records);
      if ((cut_words < 41) || (cut_words > 60)) begin
        fail($sformatf("sender fault %0d: record cut after %0d words", kind, cut_words));
      end
      if (kind == 0) expect_event(EV_PARITY, n.tag, FIELD_SENDER, -1, "sender counter");
      else expect_event(EV_ILLEGAL, n.tag, 4'd0, -1, "sender state");
      repeat (5) @(posedge clk);
      if (!stat.fmt_idle) fail($sformatf("sender fault %0d: slot not freed", kind));
      ready_percent = 100;
      run_nibble(n, taken);
      if (n.skip != 1) fail($sformatf("sender fault %0d: skip field %0d", kind, n.skip));
      expected_records++;
      wait_records(expected_records);
    end
    if (events.size() != 0) fail($sformatf("%0d extra events after sender faults", events.size()));
    if (rcv.fault) fail("processing fault raised by a sender fault");

    // SENDER UPSETS THAT ARE OUTVOTED OR FAIL THE CRC
    // One copy of the send control, of a descriptor stage or of the word flags is outvoted and the
    // record is exact. A record word register that takes a flip is sent with its CRC word inverted.
    for (int kind = 0; kind < 6; kind++) begin
      ready_percent = 60;
      run_nibble(n, taken);
      wait_state(n.slot, 2'd3);
      wait (received.size() >= 40);
      @(negedge clk);
      case (kind)
        0: dut.u_send_control.g_copy[1].u_copy.state[2] = ~dut.u_send_control.g_copy[1].u_copy.state[2];
        1: dut.u_sender.u_desc.g_copy[0].u_copy.state[5] = ~dut.u_sender.u_desc.g_copy[0].u_copy.state[5];
        2: dut.u_sender.u_word_flags.g_copy[2].u_copy.state[1] =
              ~dut.u_sender.u_word_flags.g_copy[2].u_copy.state[1];
        3: begin
          while (!(dut.u_sender.word_valid === 1'b1 && dut.u_sender.word_is_crc === 1'b0)) @(negedge clk);
          dut.u_sender.word_q[9] = ~dut.u_sender.word_q[9];
          crc_fail_expected = 1'b1;
        end
        4: begin
          while (!(dut.u_sender.word_valid === 1'b1 && dut.u_sender.word_is_crc === 1'b0)) @(negedge clk);
          dut.u_sender.u_word_copy.state[30] = ~dut.u_sender.u_word_copy.state[30];
          crc_fail_expected = 1'b1;
        end
        default: begin
          while (dut.u_sender.integral_fetch !== 1'b1) @(negedge clk);
          @(negedge clk);
          dut.u_sender.integral_q[4] = ~dut.u_sender.integral_q[4];
          crc_fail_expected = 1'b1;
        end
      endcase
      $display("sender upset %0d at cycle %0d", kind, cycles);
      expected_records++;
      wait_records(expected_records);
      if (kind >= 3) expect_event(EV_PARITY, n.tag, FIELD_WORD, n.slot, "record word");
      repeat (5) @(posedge clk);
      ready_percent = 100;
    end
    if (events.size() != 0) fail($sformatf("%0d extra events after sender upsets", events.size()));
    if (rcv.fault) fail("processing fault raised by a sender upset");

    // UPSETS IN THE AUXILIARY SECTION
    // A flip in the sender's codeword register is corrected by the decode and shows as ECC_CORR in
    // that bunch's status word, as the same flip in the stored word would.
    cfg_bus.cfg.sec_aux <= 1'b1;
    set_geometry(NUM_SLOTS);
    ready_percent = 60;
    run_nibble(n, taken);
    wait_state(n.slot, 2'd3);
    @(negedge clk);
    while (!((dut.u_sender.arrive.valid === 1'b1) && (dut.u_sender.arrive.section === SENDER_AUX) &&
             (dut.u_sender.arrive.idx[2:0] === 3'd2) && (dut.u_sender.arrive.idx[15:3] >= 20)))
      @(negedge clk);
    aux_bunch = int'(dut.u_sender.arrive.idx[15:3]);
    dut.u_sender.aux_hold[92] = ~dut.u_sender.aux_hold[92];
    n.aux_word[aux_bunch][92] = ~n.aux_word[aux_bunch][92];
    expected_records++;
    wait_records(expected_records);
    if (n.aux_status[aux_bunch] != 2'd1) fail("model misses the corrected hold register");
    if (events.size() != 0) fail($sformatf("%0d events after a hold register upset", events.size()));

    // a sender counter that fails parity cuts the record inside the section
    aux_start = REC_HDR_WORDS + NUM_SLOTS + (NUM_SLOTS + 31) / 32 + 64;
    run_nibble(n, taken);
    wait_state(n.slot, 2'd3);
    wait (received.size() >= aux_start + 100);
    @(negedge clk);
    cut_expected = 1'b1;
    dut.u_sender.idx[4] = ~dut.u_sender.idx[4];
    expected_records++;
    wait_records(expected_records);
    if ((cut_words < aux_start + 101) || (cut_words > aux_start + 120))
      fail($sformatf("sender fault in the auxiliary section: record cut after %0d words", cut_words));
    expect_event(EV_PARITY, n.tag, FIELD_SENDER, -1, "sender counter in the auxiliary section");
    repeat (5) @(posedge clk);
    if (!stat.fmt_idle) fail("sender fault in the auxiliary section: slot not freed");
    run_nibble(n, taken);
    if (n.skip != 1) fail($sformatf("sender fault in the auxiliary section: skip field %0d", n.skip));
    expected_records++;
    wait_records(expected_records);
    if (events.size() != 0) fail($sformatf("%0d extra events after auxiliary upsets", events.size()));

    // FLAG THAT THE AUXILIARY READ RETURNED
    // The flag is held in three copies with refresh. Each copy in turn is flipped in every state of
    // the sender, idle included, in one record per copy: it is outvoted and rewritten at the next
    // edge, and the record is exact. Then the voted value is flipped for one edge, one record per
    // state, which writes it into all three copies as if they had all flipped. Outside the bunch words
    // of the auxiliary section the next codeword load rewrites it before any word uses it, or no word
    // uses it any more, and the record is exact. While the words of a bunch arrive, a voted 0 marks
    // the bunch as after a read that did not return. That bunch has status ECC_UNCORR, every other
    // word is exact, the CRC word is good and one EV_PARITY (field 5) is raised. The bunch is the one
    // whose words arrive at the strike, or the last one while its words are still in flight.
    set_geometry(MIN_ORBIT);
    ready_percent = 100;
    for (int strike = 0; strike < AUX_FLAG_VOTED + AUX_FLAG_POINTS; strike++) begin
      int copy;
      int only;
      logic flagged;
      copy = (strike < AUX_FLAG_VOTED) ? strike : AUX_FLAG_VOTED;
      only = (strike < AUX_FLAG_VOTED) ? -1 : strike - AUX_FLAG_VOTED;
      flagged = (copy == AUX_FLAG_VOTED) && aux_flag_in_use(only);
      if (only <= 0) begin
        aux_flag_wait(0);
        aux_flag_strike(copy, 0);
      end
      run_nibble(n, taken);
      if (!taken) fail("claim refused with free slots");
      for (int point = 1; point < AUX_FLAG_POINTS; point++) begin
        if ((only >= 0) && (point != only)) continue;
        aux_flag_wait(point);
        if (flagged) begin
          if ((dut.u_sender.arrive.valid === 1'b1) && (dut.u_sender.arrive.section === SENDER_AUX))
            n.aux_lost.push_back(int'(dut.u_sender.arrive.idx >> 3));
          else n.aux_lost.push_back(n.len - 1);
        end
        aux_flag_strike(copy, point);
      end
      expected_records++;
      wait_records(expected_records);
      if (flagged) begin
        $display("auxiliary read flag: bunch %0d of record %0d expected with status ECC_UNCORR", n.aux_lost[0],
                 n.id);
        if (n.aux_status[n.aux_lost[0]] != 2'(ECC_UNCORR)) fail("model did not flag the bunch of the voted flag");
        expect_event(EV_PARITY, n.tag, FIELD_WORD, n.slot, "voted auxiliary read flag");
      end
      if (events.size() != 0) begin
        fail($sformatf("%0d events after the auxiliary read flag's %s %s", events.size(),
                       (copy < AUX_FLAG_VOTED) ? $sformatf("copy %0d", copy) : "voted value",
                       (only < 0) ? "in every state" : aux_flag_point_name(only)));
        events.delete();
      end
    end
    if (rcv.fault) fail("processing fault raised by an auxiliary read flag upset");

    // SOFT RESET INSIDE THE AUXILIARY SECTION
    // The record being sent goes out whole and the nibble filling the other slot is dropped.
    set_geometry(120);
    ready_percent = 30;
    run_nibble(held, taken);
    wait_state(held.slot, 2'd3);
    wait (received.size() >= REC_HDR_WORDS + 120 + 4 + 64 + 20);
    n = new(nibble_id, 120);
    nibble_id++;
    claim(n, taken);
    if (!taken) fail("claim refused with one slot free");
    fork
      write_bunches(n, 0, 59);
      drive_aux(n, 0, 59);
    join
    // set between edges, so the crossing process cannot clear it in the same time step
    @(negedge clk);
    soft_request = 1'b1;
    repeat (2 * NUM_PHASES) @(posedge clk);
    if (!fill.avail) fail("no slot free after a soft reset in the auxiliary section");
    expected_records++;
    wait_records(expected_records);
    ready_percent = 100;
    run_nibble(n, taken);
    if (n.skip != 0) fail($sformatf("skip field %0d after soft reset", n.skip));
    expected_records++;
    wait_records(expected_records);
    cfg_bus.cfg.sec_aux <= 1'b0;

    // HARDWARE RESET IN MID-RECORD, CLAIM IN THE FIRST CYCLE AFTER
    ready_percent = 30;
    run_nibble(n, taken);
    wait_state(n.slot, 2'd3);
    repeat (40) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    send_order.delete();
    foreach (slot_nibble[s]) slot_nibble[s] = null;
    sending = null;
    skip_model = 0;
    received.delete();
    if (m_axis_tvalid || !stat.fmt_idle) fail("record not cut by the hardware reset");
    rst_n <= 1'b1;
    run_nibble(n, taken);
    if (!taken || (n.slot != 0)) fail("claim in the first cycle after reset not taken by slot 0");
    expected_records++;
    wait_records(expected_records);

    repeat (20) @(posedge clk);
    if (!stat.fmt_idle) fail("not idle at the end");
    if (send_order.size() != 0) fail($sformatf("%0d records missing", send_order.size()));
    if (err_fmt.valid !== 1'b0) fail("unexpected event");
    if (events.size() != 0) fail($sformatf("%0d unexpected events", events.size()));
    if (rcv.fault) fail("processing fault at the end");
    if (full_rate_records < 2) fail("fewer than two records sent with the sink always ready");

    $display("%0d records checked in %0d cycles", records, cycles);
    if (errors == 0) $display("RESULT: PASS tb_formatter");
    else $display("RESULT: FAIL tb_formatter (%0d errors)", errors);
    $finish;
  end

endmodule
