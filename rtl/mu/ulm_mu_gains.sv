// Run start, gain loads and the working copy of the group gains with parity per gain.
module ulm_mu_gains
  import ulm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic xing,
    input logic run,  // crossing context
    input logic restart,
    input logic [NTAG_W-1:0] tag,
    input logic flush,
    input logic nibble_start,
    input logic [NTAG_W-1:0] start_tag,
    input logic nibble_end,
    input logic unit_free,  // no readout uses the copy
    output logic run_start,
    output logic gains_ready,
    output logic loading,
    output logic [NUM_GROUPS-1:0][GAIN_W-1:0] gains,
    output logic [NUM_GROUPS-1:0] gain_parity,
    output logic event_valid,  // a copy disagreed on a load
    output ulm_event_t event_data,
    output logic illegal,
    output logic mismatch,
    ulm_coef_if.client coef
);

  localparam int GAIN_INDEX_W = $clog2(GAIN_WORDS);

  // SCHEDULE
  typedef struct packed {
    logic run_seen;
    logic restart_prev;  // previous crossing was in a run's restart orbit
    logic load_pending;
    logic [NTAG_W-1:0] pending_tag;
  } schedule_t;

  schedule_t schedule;
  schedule_t schedule_next;
  logic schedule_mismatch;
  logic load_start;

  always_comb begin
    schedule_next = schedule;
    if (xing) begin
      schedule_next.run_seen     = run;
      schedule_next.restart_prev = restart && run;
    end
    // only a run's restart orbit counts, since the store may hold no coefficients before
    if (xing && schedule.restart_prev && run && !restart) begin
      schedule_next.load_pending = 1'b1;
      schedule_next.pending_tag  = tag;
    end else if (load_start && !nibble_start) begin
      schedule_next.load_pending = 1'b0;
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(schedule_t))
  ) u_schedule (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (schedule_next),
      .q       (schedule),
      .mismatch(schedule_mismatch)
  );

  assign run_start = xing && run && !schedule.run_seen;

  // LOADER
  // Load the working copy after each restart orbit, once the previous readout is finished,
  // so that the next readout never waits on the store. A readout that finds no fresh copy
  // loads one first and holds its words in the input buffer meanwhile. A faulted unit still
  // loads, because a load takes longer than the gap between the reinit and the readout.
  typedef struct packed {
    logic loading;
    logic load_abort;
    logic gains_ready;
    logic [GAIN_INDEX_W-1:0] gain_index;
  } loader_t;

  loader_t loader;
  loader_t loader_next;
  logic loader_mismatch;
  logic load_abort;
  logic [GAIN_INDEX_W-1:0] gain_index;
  logic [NTAG_W-1:0] load_tag;
  logic load_tag_error;

  assign load_start = !loading && !flush
      && (nibble_start ? !gains_ready : (schedule.load_pending && unit_free));

  always_comb begin
    loader_next = loader;
    if (load_start) begin
      loader_next = '{loading: 1'b1, load_abort: 1'b0, gains_ready: 1'b0, gain_index: '0};
    end else begin
      if (flush || nibble_end) loader_next.gains_ready = 1'b0;
      if (flush && loading) loader_next.load_abort = 1'b1;
      if (loading && coef.ack) begin
        loader_next.gain_index = gain_index + GAIN_INDEX_W'(1);
        if (load_abort || flush || gain_index == GAIN_INDEX_W'(GAIN_WORDS - 1)) begin
          loader_next = '{
              loading: 1'b0,
              load_abort: 1'b0,
              gains_ready: !(load_abort || flush),
              gain_index: '0
          };
        end
      end
    end
  end

  ulm_tmr_reg #(
      .WIDTH($bits(loader_t))
  ) u_loader (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .wdata   (loader_next),
      .q       (loader),
      .mismatch(loader_mismatch)
  );

  assign loading = loader.loading;
  assign load_abort = loader.load_abort;
  assign gains_ready = loader.gains_ready;
  assign gain_index = loader.gain_index;
  assign mismatch = schedule_mismatch || loader_mismatch;

  // A load ends with its index back at 0.
  assign illegal = (loading && gains_ready) || (load_abort && !loading)
      || (!loading && gain_index != '0) || load_tag_error;

  ulm_mu_parity_reg #(
      .WIDTH(NTAG_W)
  ) u_load_tag (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .d    (load_start ? (nibble_start ? start_tag : schedule.pending_tag) : load_tag),
      .q    (load_tag),
      .error(load_tag_error)
  );

  // WORKING COPY
  always_ff @(posedge clk) begin
    if (loading && coef.ack) begin
      gains[2*gain_index]         <= coef.rdata[GAIN_W-1:0];
      gains[2*gain_index+1]       <= coef.rdata[2*GAIN_W-1:GAIN_W];
      gain_parity[2*gain_index]   <= ^coef.rdata[GAIN_W-1:0];
      gain_parity[2*gain_index+1] <= ^coef.rdata[2*GAIN_W-1:GAIN_W];
    end
  end

  assign coef.req = loading;
  assign coef.addr = COEF_ADDR_W'(COEF_GAIN_BASE) + COEF_ADDR_W'(gain_index);

  assign event_valid = loading && coef.ack && coef.disagree;
  assign event_data = '{code: EV_COEF_LOAD, tag: load_tag, a: 32'(coef.addr), b: '0};

endmodule
