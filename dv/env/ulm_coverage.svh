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

  covergroup cg_command;
    cp_kind: coverpoint frame_kind {bins fast = {0}; bins write = {1}; bins read = {2}; bins raw = {3};}
    cp_fast: coverpoint fast_code {
      bins bcr = {8'hC7}; bins ecr = {8'hAD}; bins soft_reset = {8'hF8}; bins nibble_start = {8'hEE};
    }
  endgroup

  covergroup cg_fault;
    cp_bcr: coverpoint bcr_anomaly {bins early = {1}; bins late = {2}; bins missing = {3};}
    cp_port: coverpoint port_error {bins parity = {1}; bins tag = {2};}
  endgroup

  covergroup cg_readout;
    cp_ecc: coverpoint ecc_status {bins ok = {0}; bins corrected = {1}; bins uncorrectable = {2}; bins poison = {3};}
  endgroup

  covergroup cg_record;
    cp_slots: coverpoint slots_busy {bins none = {0}; bins one = {1}; bins both = {2}; bins dropped = {3};}
    cp_stall: coverpoint stall_level {bins ready = {0}; bins light = {[1 : 300]}; bins heavy = {[301 : 899]}; bins max = {[900 : 1000]};}
    cp_size: coverpoint nibble_size {bins size[] = {[8 : 12]};}
    cp_k: coverpoint k_terms {bins zero = {0}; bins short_k = {[1 : 8]}; bins mid = {[9 : 127]}; bins full = {128};}
  endgroup

  function new();
    cg_command = new();
    cg_fault = new();
    cg_readout = new();
    cg_record = new();
  endfunction

  function void sample_frame(ulm_frame frame);
    frame_kind = int'(frame.kind);
    fast_code = frame.kind == FRAME_FAST ? int'(frame.opcode) : -1;
    cg_command.sample();
  endfunction

  function void sample_fault(int bcr, int port);
    bcr_anomaly = bcr;
    port_error = port;
    cg_fault.sample();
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

endclass
