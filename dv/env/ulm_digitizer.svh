class ulm_digitizer;

  ulm_cfg cfg;
  int unsigned rate_permille = 0;  // random hits per channel and crossing, in 1/1000, any bin
  real group_scale[TB_GROUPS];

  // Particles crossing two groups at once, in their in-time windows
  int pair_a = -1;
  int pair_b = -1;
  int unsigned pair_permille = 0;
  bit particle_at[longint];

  // Edges past bin 7 land in the port's next crossing
  bit [TB_HIT_W-1:0] spill[TB_PORTS];

  // Data each port delivers, held until its context crossing
  bit [TB_HIT_W-1:0] ring_hits[TB_PORTS][64];
  bit [TB_TAG_W-1:0] ring_tag[TB_PORTS][64];
  bit ring_parity[TB_PORTS][64];

  // Faults armed for a context crossing
  longint parity_fault_at[TB_PORTS];
  longint tag_fault_at[TB_PORTS];

  // Inputs of the crossing being driven
  bit [TB_HIT_W-1:0] drive_hits[TB_PORTS];
  bit [TB_TAG_W-1:0] drive_tag[TB_PORTS];
  bit drive_parity[TB_PORTS];

  // Inputs of the crossing before
  bit [TB_HIT_W-1:0] last_hits[TB_PORTS];
  bit [TB_TAG_W-1:0] last_tag[TB_PORTS];
  bit last_parity[TB_PORTS];

  longint unsigned channel_hits;  // channels with at least one bin set
  longint unsigned channel_samples;

  function new(ulm_cfg settings);
    cfg = settings;
    foreach (group_scale[g]) group_scale[g] = 1.0;
    for (int p = 0; p < TB_PORTS; p++) begin
      parity_fault_at[p] = -1;
      tag_fault_at[p] = -1;
      drive_hits[p] = '0;
      drive_tag[p] = '0;
      drive_parity[p] = 0;
      spill[p] = '0;
    end
  endfunction

  static function real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  static function int unsigned poisson(real mean);
    real limit;
    real product = 1.0;
    int unsigned count = 0;
    if (mean <= 0.0) return 0;
    limit = $exp(-mean);
    forever begin
      product *= uniform();
      if (product <= limit) return count;
      count++;
    end
  endfunction

  // Pulse of one to two bins starting at a chosen bin
  static function bit [7:0] pulse(int unsigned start, int unsigned width);
    bit [7:0] shape = '0;
    for (int b = int'(start); b < int'(start + width) && b < TB_BINS; b++) shape[b] = 1;
    return shape;
  endfunction

  // Drift time in bins after the port's clock phase: most edges in the first bin, a tail of three
  static function int unsigned drift();
    int unsigned draw = $urandom_range(0, 99);
    if (draw < 55) return 0;
    if (draw < 85) return 1;
    if (draw < 95) return 2;
    return 3;
  endfunction

  // Pulse of a drifted edge; the bins past 7 go to the next crossing of the port
  function void drifted_pulse(int unsigned port, int unsigned channel, inout bit [TB_HIT_W-1:0] word);
    int unsigned start = cfg.phase_offset[port] + drift();
    int unsigned width = $urandom_range(1, 2);
    for (int b = int'(start); b < int'(start + width); b++) begin
      if (b < TB_BINS) word[8*channel+b] = 1;
      else if (b < 2 * TB_BINS) spill[port][8*channel+b-TB_BINS] = 1;
    end
  endfunction

  // Channel of the group, among those the port uses when it has one
  function int unsigned group_channel(int unsigned group);
    int unsigned port = group / TB_GROUPS_PER_PORT;
    int unsigned choices[$];
    for (int ch = 0; ch < TB_CHANNELS; ch++) begin
      if (cfg.group_mask[group][ch] && cfg.chan_mask[port][ch]) choices.push_back(ch);
    end
    if (choices.size() == 0) return 4 * (group % 4);
    return choices[$urandom_range(0, choices.size() - 1)];
  endfunction

  function bit particle(longint target);
    if (!particle_at.exists(target)) begin
      particle_at[target] = $urandom_range(0, 999) < pair_permille;
      if (particle_at.exists(target - 128)) particle_at.delete(target - 128);
    end
    return particle_at[target];
  endfunction

  function bit [TB_HIT_W-1:0] physics(int unsigned port, int unsigned bunch, longint target = 0);
    bit [TB_HIT_W-1:0] word = spill[port];
    real mean[TB_TEMPLATES];
    bit known[TB_TEMPLATES] = '{default: 0};
    int unsigned first = cfg.le_first[port];
    int unsigned last = cfg.le_last[port];
    spill[port] = '0;

    // Interactions seen by each group, with the afterglow of the group's template
    for (int j = 0; j < TB_GROUPS_PER_PORT; j++) begin
      int unsigned glow = cfg.glow_template(4 * port + j);
      int unsigned interactions;
      if (!known[glow]) begin
        mean[glow] = cfg.true_mu(bunch, glow);
        known[glow] = 1;
      end
      interactions = poisson(mean[glow] * group_scale[4*port+j]);
      for (int i = 0; i < int'(interactions); i++) begin
        int unsigned channel = 4 * j + $urandom_range(0, 3);
        int unsigned start = (last >= first) ? $urandom_range(first, last) : first;
        if (cfg.drift_edges) drifted_pulse(port, channel, word);
        else word[8*channel+:8] = word[8*channel+:8] | pulse(start, $urandom_range(1, 2));
      end
    end

    // One particle through both groups of the pair, in their windows
    if (pair_permille != 0 && pair_a >= 0 && particle(target)) begin
      for (int side = 0; side < 2; side++) begin
        int unsigned group = side == 0 ? pair_a : pair_b;
        if (group / TB_GROUPS_PER_PORT == port) begin
          int unsigned channel = group_channel(group);
          word[8*channel+:8] = word[8*channel+:8] | pulse(first, 1);
        end
      end
    end

    // Noise kept out of the window so that it never adds a count
    for (int ch = 0; ch < TB_CHANNELS; ch++) begin
      if (cfg.noise_rate > 0.0 && uniform() < cfg.noise_rate && last < 6) begin
        word[8*ch+:8] = word[8*ch+:8] | pulse($urandom_range(last + 2, 7), 1);
      end
    end

    // Near 20 MHz per channel, any bin
    if (rate_permille != 0) begin
      for (int ch = 0; ch < TB_CHANNELS; ch++) begin
        if ($urandom_range(0, 999) < rate_permille) begin
          word[8*ch+:8] = word[8*ch+:8] | pulse($urandom_range(0, 7), $urandom_range(1, 3));
        end
      end
    end
    return word;
  endfunction

  // Data leaving the digitizers in input crossing x, aimed at context crossing x + delay
  function void generate_crossing(longint crossing, int unsigned bunch, int unsigned orbit_len);
    for (int p = 0; p < TB_PORTS; p++) begin
      longint target = crossing + cfg.port_delay[p];
      int unsigned target_bunch = (bunch + cfg.port_delay[p]) % orbit_len;
      int unsigned slot = int'(target % 64);
      bit [TB_HIT_W-1:0] hits = physics(p, target_bunch, target);
      bit [TB_TAG_W-1:0] tag = TB_TAG_W'(target_bunch);
      bit parity;
      if (tag_fault_at[p] == target) begin
        tag = tag ^ TB_TAG_W'(1 << $urandom_range(0, TB_TAG_W - 1));
        tag_fault_at[p] = -1;
      end
      parity = (^hits) ^ (^tag);
      if (parity_fault_at[p] == target) begin
        parity = !parity;
        parity_fault_at[p] = -1;
      end
      for (int ch = 0; ch < TB_CHANNELS; ch++) if (hits[8*ch+:8] != 0) channel_hits++;
      channel_samples += TB_CHANNELS;
      last_hits[p] = drive_hits[p];
      last_tag[p] = drive_tag[p];
      last_parity[p] = drive_parity[p];
      ring_hits[p][slot] = hits;
      ring_tag[p][slot] = tag;
      ring_parity[p][slot] = parity;
      drive_hits[p] = hits;
      drive_tag[p] = tag;
      drive_parity[p] = parity;
    end
  endfunction

  // The block sampled the inputs of the crossing before in place of this crossing's
  function void sample_previous(longint crossing);
    for (int p = 0; p < TB_PORTS; p++) begin
      int unsigned slot = int'((crossing + cfg.port_delay[p]) % 64);
      ring_hits[p][slot] = last_hits[p];
      ring_tag[p][slot] = last_tag[p];
      ring_parity[p][slot] = last_parity[p];
    end
  endfunction

  // Flip a bit of the stored word {hits, tag, parity} for context crossings first to last
  function void flip_stored(int unsigned port, longint first, longint last, int unsigned bit_index);
    for (longint target = first; target <= last; target++) begin
      int unsigned slot = int'(target % 64);
      if (bit_index == 0) ring_parity[port][slot] = !ring_parity[port][slot];
      else if (bit_index <= TB_TAG_W) ring_tag[port][slot][bit_index-1] = !ring_tag[port][slot][bit_index-1];
      else ring_hits[port][slot][bit_index-1-TB_TAG_W] = !ring_hits[port][slot][bit_index-1-TB_TAG_W];
    end
  endfunction

  function bit [TB_HIT_W+TB_TAG_W:0] stored_word(int unsigned port, longint target);
    int unsigned slot = int'(target % 64);
    return {ring_hits[port][slot], ring_tag[port][slot], ring_parity[port][slot]};
  endfunction

  function void context_data(longint crossing, output bit [TB_HIT_W-1:0] hits[TB_PORTS],
                             output bit [TB_TAG_W-1:0] tag[TB_PORTS], output bit parity[TB_PORTS]);
    for (int p = 0; p < TB_PORTS; p++) begin
      int unsigned slot = int'(crossing % 64);
      hits[p] = ring_hits[p][slot];
      tag[p] = ring_tag[p][slot];
      parity[p] = ring_parity[p][slot];
    end
  endfunction

endclass
