// Readout input, plausibility check, input FIFO, unpacking and the log and gain lanes.
(* keep_hierarchy = "yes" *)
module ulm_mu_front
  import ulm_pkg::*;
  import ulm_mu_pkg::*;
#(
    parameter int INPUT_DEPTH = 16  // readout words
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        restart,        // soft reset or reinit
    input  logic                                        nibble_start,
    input  logic                                        running,        // unit takes readout words
    input  logic                                        gains_ready,
    input  logic           [   NSIZE_W-1:0]             nsize,
    input  logic                                        rdo_valid,
    input  ulm_hdata_t                                  rdo_word,
    input  logic           [   BUNCH_W-1:0]             rdo_bunch,
    input  logic           [    PORT_W-1:0]             rdo_port,
    input  ulm_ecc_e                                    rdo_ecc,
    input  logic           [NUM_GROUPS-1:0][GAIN_W-1:0] gains,
    input  logic           [NUM_GROUPS-1:0]             gain_parity,
    output logic                                        word_valid,
    output logic           [   BUNCH_W-1:0]             word_bunch,
    output logic           [    PORT_W-1:0]             word_port,
    output logic                                        word_excluded,
    output logic                                        input_pop,
    output logic                                        input_full,
    output logic           [$clog2(INPUT_DEPTH+1)-1:0]  input_level,
    output logic                                        busy,           // a word or value before the lanes
    output logic                                        error,          // a counter or pointer failed parity
    output ulm_mu_result_t                              result          [LANES]
);

  localparam int BUFFER_DEPTH = 6;  // unpacked values
  localparam int BUFFER_W = $clog2(BUFFER_DEPTH + 1);

  // READOUT INPUT
  logic read_valid;
  ulm_hdata_t read_data;
  logic [BUNCH_W-1:0] read_bunch;
  logic [PORT_W-1:0] read_port;
  ulm_ecc_e read_ecc;
  logic [PORT_W-1:0] read_count;
  logic read_count_error;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) read_valid <= 1'b0;
    else read_valid <= rdo_valid && running;
  end

  always_ff @(posedge clk) begin
    read_data  <= rdo_word;
    read_bunch <= rdo_bunch;
    read_port  <= rdo_port;
    read_ecc   <= rdo_ecc;
  end

  ulm_mu_parity_reg #(
      .WIDTH(PORT_W)
  ) u_read_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(restart || nibble_start),
      .d    (read_valid ? read_count + PORT_W'(1) : read_count),
      .q    (read_count),
      .error(read_count_error)
  );

  // PLAUSIBILITY
  logic [ZC_W-1:0] orbits;
  logic implausible;

  assign orbits = ZC_W'(1) << nsize;

  always_comb begin
    implausible = (read_ecc == ECC_UNCORR) || (read_ecc == ECC_POISON);
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      logic [ZC_W-1:0] hit_crossings;
      hit_crossings = orbits - read_data[j].zc;
      if (read_data[j].zc > orbits) implausible = 1'b1;
      if (read_data[j].hs < HS_W'(hit_crossings)) implausible = 1'b1;
      if (read_data[j].hs > (HS_W'(hit_crossings) << 4)) implausible = 1'b1;
    end
  end

  // CHECKED WORD
  ulm_mu_word_t word_in;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) word_valid <= 1'b0;
    else word_valid <= read_valid;
  end

  always_ff @(posedge clk) begin
    word_in <= '{
        word: read_data,
        bunch: read_bunch,
        port: read_port,
        excluded: implausible,
        last: (read_count == PORT_W'(NUM_PORTS - 1))
    };
  end

  assign word_bunch = word_in.bunch;
  assign word_port = word_in.port;
  assign word_excluded = word_in.excluded;

  // INPUT FIFO
  logic input_empty;
  logic input_error;
  ulm_mu_word_t head;

  ulm_mu_fifo #(
      .WIDTH($bits(ulm_mu_word_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (restart),
      .push     (word_valid),
      .push_data(word_in),
      .pop      (input_pop),
      .head     (head),
      .empty    (input_empty),
      .full     (input_full),
      .level    (input_level),
      .error    (input_error)
  );

  // UNPACK INTO LANES
  ulm_mu_value_t buffer[BUFFER_DEPTH];
  logic [BUFFER_W-1:0] buffered;
  logic [BUFFER_W-1:0] issued;
  logic [BUFFER_W-1:0] kept;
  ulm_mu_value_t head_values[GROUPS_PER_PORT];
  logic buffered_error;

  assign issued = (buffered > BUFFER_W'(LANES)) ? BUFFER_W'(LANES) : buffered;
  assign kept = buffered - issued;
  assign input_pop = !input_empty && gains_ready
      && (kept <= BUFFER_W'(BUFFER_DEPTH - GROUPS_PER_PORT));

  always_comb begin
    for (int j = 0; j < GROUPS_PER_PORT; j++) begin
      head_values[j] = '{
          zc: head.word[j].zc,
          hs: head.word[j].hs,
          group: GROUP_W'({head.port, 2'(j)}),
          bunch: head.bunch,
          excluded: head.excluded,
          last: head.last && (j == GROUPS_PER_PORT - 1)
      };
    end
  end

  ulm_mu_parity_reg #(
      .WIDTH(BUFFER_W)
  ) u_buffered (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(restart),
      .d    (kept + (input_pop ? BUFFER_W'(GROUPS_PER_PORT) : '0)),
      .q    (buffered),
      .error(buffered_error)
  );

  // Kept values shift down by the number issued and the popped word lands behind them.
  // Every index below is a constant, so no read can pass the end of an array.
  always_ff @(posedge clk) begin
    for (int p = 0; p < BUFFER_DEPTH; p++) begin
      if (BUFFER_W'(p) < kept) begin
        for (int i = 1; i <= LANES; i++) begin
          if (p + i < BUFFER_DEPTH && issued == BUFFER_W'(i)) buffer[p] <= buffer[p+i];
        end
      end else if (input_pop) begin
        for (int j = 0; j < GROUPS_PER_PORT; j++) begin
          if (p >= j && kept == BUFFER_W'(p - j)) buffer[p] <= head_values[j];
        end
      end
    end
  end

  // LOG AND GAIN LANES
  // A soft reset or reinit also drops the values in flight, so none reaches the next readout.
  logic lane_rst_n;

  assign lane_rst_n = rst_n && !restart;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ulm_mu_lane u_lane (
        .clk        (clk),
        .rst_n      (lane_rst_n),
        .in_valid   (BUFFER_W'(l) < issued),
        .nsize      (nsize),
        .in_value   (buffer[l]),
        .gains      (gains),
        .gain_parity(gain_parity),
        .out_result (result[l])
    );
  end

  // STATUS
  assign busy  = read_valid || word_valid || !input_empty || (buffered != '0);
  assign error = read_count_error || buffered_error || input_error;

endmodule
