class ulm_coverage;

  int frame_kind;
  int fast_code;
  int bcr_anomaly;
  int port_error;
  int ecc_status;
  int slots_busy;
  int stall_level;
  int nibble_size;
  int k_terms;
  int fault_kind;
  int fault_position;
  int refusal;
  int refusal_reason;
  int event_code;
  int held_nibbles;
  int reset_slots;
  int reset_skips;
  int reset_run;
  int aux_bin;
  int aux_coinc;
  int aux_oot;
  int aux_status;
  int step_position;
  int step_boundary;
  int step_others;
  int scan_refusal;
  int scan_refused_size;
  int scan_word_kind;
  int class_count;

  covergroup cg_command;
    cp_kind: coverpoint frame_kind {bins fast = {0}; bins write = {1}; bins read = {2}; bins raw = {3}; bins step = {4};}
    cp_fast: coverpoint fast_code {
      bins bcr = {8'hC7}; bins ecr = {8'hAD}; bins soft_reset = {8'hF8}; bins nibble_start = {8'hEE};
    }
  endgroup

  // Refusals by RF counter index, and the reason where one counter has several
  covergroup cg_refusal;
    cp_refusal: coverpoint refusal {
      bins read_busy = {4}; bins write_refused = {5}; bins run_refused = {6}; bins selftest_refused = {7};
      bins bad_addr = {10};
    }
    cp_reason: coverpoint refusal_reason {
      bins write_busy = {1}; bins write_value = {2}; bins run_short_orbit = {3}; bins run_long_orbit = {4};
      bins run_selftest = {5}; bins bad_write = {6}; bins bad_read = {7};
    }
  endgroup

  covergroup cg_fault;
    cp_bcr: coverpoint bcr_anomaly {bins early = {1}; bins late = {2}; bins missing = {3}; bins jump = {4};}
    cp_port: coverpoint port_error {bins parity = {1}; bins tag = {2};}
  endgroup

  // Kind and position codes are those of the top-level random test
  covergroup cg_fault_position;
    cp_fault: coverpoint fault_kind {
      bins port_parity = {0}; bins port_tag = {1}; bins bcr_early = {2}; bins bcr_late = {3};
      bins bcr_missing = {4}; bins strobe_early = {5}; bins strobe_late = {6}; bins hist_sbe = {7};
      bins hist_dbe = {8}; bins coef_copy = {9}; bins command_bit = {10}; bins slot_word = {11};
    }
    cp_position: coverpoint fault_position {
      bins first_crossing = {0}; bins restart_orbit = {1}; bins middle = {2}; bins last_orbit = {3};
      bins last_crossing = {4};
    }
    cx_fault_position: cross cp_fault, cp_position;
  endgroup

  covergroup cg_readout;
    cp_ecc: coverpoint ecc_status {bins ok = {0}; bins corrected = {1}; bins uncorrectable = {2}; bins poison = {3};}
  endgroup

  // Slots as a nibble's readout starts: claim with both free, claim of the second slot, drop
  covergroup cg_record;
    cp_slots: coverpoint slots_busy {bins both_free = {0}; bins both_busy = {1}; bins dropped = {3};}
    cp_stall: coverpoint stall_level {bins ready = {0}; bins light = {[1 : 300]}; bins heavy = {[301 : 899]}; bins max = {[900 : 1000]};}
    cp_size: coverpoint nibble_size {
      bins n4 = {4}; bins n5 = {5}; bins n6 = {6}; bins n7 = {7}; bins n8 = {8}; bins n9 = {9}; bins n10 = {10};
      bins n11 = {11}; bins n12 = {12};
    }
    cp_k: coverpoint k_terms {
      bins zero = {0}; bins one = {1}; bins four = {4}; bins k127 = {127}; bins full = {128};
      bins other = {[2 : 3], [5 : 126]};
    }
  endgroup

  covergroup cg_backpressure;
    cp_held: coverpoint held_nibbles {bins two_nibbles = {2}; bins reopened = {3};}
  endgroup

  // Slots as a soft reset acts: slots busy times two, plus one when a record is on the stream
  covergroup cg_soft_reset;
    cp_slots: coverpoint reset_slots {
      bins free = {0}; bins one_waiting = {2}; bins one_sending = {3}; bins both_waiting = {4};
      bins both_sending = {5};
    }
    cp_skips: coverpoint reset_skips {bins none = {0}; bins dropped = {1};}
    cp_run: coverpoint reset_run {bins stopped = {0}; bins running = {1};}
  endgroup

  covergroup cg_event;
    cp_code: coverpoint event_code {
      bins nib_open = {1}; bins port_parity = {2}; bins port_tag = {3}; bins bcr_early = {4}; bins bcr_late = {5};
      bins bcr_missing = {6}; bins bcr_jump = {7}; bins strobe = {8}; bins hist_sbe = {9}; bins hist_dbe = {10};
      bins hist_poison = {11}; bins excluded = {12}; bins saturated = {13}; bins slot_sbe = {14};
      bins slot_dbe = {15}; bins coef_load = {16}; bins delay_sbe = {17}; bins timeout = {18};
      bins illegal = {19}; bins parity = {20}; bins aux_sbe = {21}; bins aux_dbe = {22}; bins scan_open = {23};
      bins step_uncertain = {24};
    }
  endgroup

  // Where a step's last bit fell: outside a run, restart orbit, ordinary orbit, last orbit, last
  // crossing before a boundary, or with scan mode off
  covergroup cg_step_position;
    cp_position: coverpoint step_position {
      bins outside_run = {0}; bins restart_orbit = {1}; bins ordinary = {2}; bins last_orbit = {3};
      bins last_crossing = {4}; bins scan_off = {5};
    }
  endgroup

  // Other commands acting at the same orbit start, as bits: ECR, soft reset, nibble start, run start,
  // run stop
  covergroup cg_step_acts;
    cp_boundary: coverpoint step_boundary {bins before_boundary = {0}; bins boundary = {1};}
    cp_others: coverpoint step_others {
      bins alone = {0}; bins ecr = {1}; bins soft_reset = {2}; bins nibble_start = {4}; bins run_start = {8};
      bins run_stop = {16};
    }
  endgroup

  // NIBBLE_SIZE refused below 8 without scan mode, SCAN_CONTROL cleared below 8
  covergroup cg_scan_refusal;
    cp_register: coverpoint scan_refusal {bins nibble_size = {0}; bins scan_control = {1};}
    cp_size: coverpoint scan_refused_size {bins scan_range = {[4 : 7]}; bins out_of_range = {[0 : 3], [13 : 15]};}
  endgroup

  // Scan word of each record: scan off, scan on, scan on with the uncertain bit
  covergroup cg_scan_word;
    cp_word: coverpoint scan_word_kind {bins off = {0}; bins scan = {1}; bins uncertain = {2};}
  endgroup

  // Busiest first-edge bin, pair flags and out-of-time count of a run crossing
  covergroup cg_aux;
    cp_bin: coverpoint aux_bin {bins none = {-1}; bins bin[] = {[0 : 7]};}
    cp_coinc: coverpoint aux_coinc {bins pairs[] = {[0 : 15]};}
    cp_oot: coverpoint aux_oot {bins zero = {0}; bins few = {[1 : 7]}; bins many = {[8 : 128]};}
  endgroup

  covergroup cg_aux_readout;
    cp_status: coverpoint aux_status {bins ok = {0}; bins corrected = {1}; bins uncorrectable = {2}; bins poison = {3};}
  endgroup

  // Template classes with a valid group at a bunch of a record
  covergroup cg_classes;
    cp_classes: coverpoint class_count {bins none = {0}; bins one = {1}; bins several = {[2 : 4]};}
  endgroup

  function new();
    cg_classes = new();
    cg_command = new();
    cg_refusal = new();
    cg_fault = new();
    cg_fault_position = new();
    cg_readout = new();
    cg_record = new();
    cg_backpressure = new();
    cg_event = new();
    cg_soft_reset = new();
    cg_aux = new();
    cg_aux_readout = new();
    cg_step_position = new();
    cg_step_acts = new();
    cg_scan_refusal = new();
    cg_scan_word = new();
  endfunction

  function void sample_step_position(int position);
    step_position = position;
    cg_step_position.sample();
  endfunction

  function void sample_step_acts(bit boundary, int others);
    step_boundary = int'(boundary);
    step_others = others;
    cg_step_acts.sample();
  endfunction

  function void sample_scan_refusal(int register, int size);
    scan_refusal = register;
    scan_refused_size = size;
    cg_scan_refusal.sample();
  endfunction

  function void sample_scan_word(bit [31:0] word);
    scan_word_kind = !word[SCAN_FLAG_BIT] ? 0 : word[SCAN_UNCERTAIN_BIT] ? 2 : 1;
    cg_scan_word.sample();
  endfunction

  function void sample_aux(int unsigned le_count[TB_BINS], bit [TB_COINC-1:0] coinc, int unsigned oot_count);
    int unsigned most = 0;
    aux_bin = -1;
    foreach (le_count[k]) begin
      if (le_count[k] > most) begin
        most = le_count[k];
        aux_bin = k;
      end
    end
    aux_coinc = int'(coinc);
    aux_oot = int'(oot_count);
    cg_aux.sample();
  endfunction

  function void sample_aux_status(int status);
    aux_status = status;
    cg_aux_readout.sample();
  endfunction

  function void sample_frame(ulm_frame frame);
    frame_kind = int'(frame.kind);
    fast_code = frame.kind == FRAME_FAST ? int'(frame.opcode) : -1;
    cg_command.sample();
    if (frame.kind == FRAME_READ && frame.refused) sample_refusal(4);
  endfunction

  function void sample_refusal(int counter, int reason = 0);
    refusal = counter;
    refusal_reason = reason;
    cg_refusal.sample();
  endfunction

  function void sample_soft_reset(int busy, bit sending, bit dropped, bit running);
    reset_slots = 2 * busy + int'(sending);
    reset_skips = int'(dropped);
    reset_run = int'(running);
    cg_soft_reset.sample();
  endfunction

  function void sample_fault(int bcr, int port);
    bcr_anomaly = bcr;
    port_error = port;
    cg_fault.sample();
  endfunction

  function void sample_fault_at(int kind, int position);
    fault_kind = kind;
    fault_position = position;
    cg_fault_position.sample();
    if (kind <= 1) sample_fault(0, kind + 1);
  endfunction

  function void sample_ecc(int status);
    ecc_status = status;
    cg_readout.sample();
  endfunction

  function void sample_record(int busy, int stall, int size, int k);
    slots_busy = busy;
    stall_level = stall;
    nibble_size = size;
    k_terms = k;
    cg_record.sample();
  endfunction

  function void sample_backpressure(int nibbles);
    held_nibbles = nibbles;
    cg_backpressure.sample();
  endfunction

  function void sample_classes(int unsigned classes);
    class_count = int'(classes);
    cg_classes.sample();
  endfunction

  function void sample_event(int code);
    event_code = code;
    cg_event.sample();
  endfunction

endclass
