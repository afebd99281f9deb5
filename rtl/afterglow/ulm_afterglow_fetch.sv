// Coefficient and filling-mask fetch of the afterglow unit, with their checks.
module ulm_afterglow_fetch
  import ulm_pkg::*;
#(
    parameter int RING_W    = 5,
    parameter int H_COUNT_W = $clog2(H_WORDS + 1),
    parameter int FILL_W    = $clog2(FILL_WORDS + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,
    input  logic                                idle,
    input  logic                                loading,       // coefficient load
    input  logic                                fetching,      // filling-mask words wanted
    input  logic              [        K_W-1:0] k,
    input  logic              [     RING_W-1:0] ring_last,
    input  logic              [      LEN_W-1:0] len,
    input  logic              [  H_COUNT_W-1:0] h_words,
    input  logic              [     FILL_W-1:0] fill_words,
    input  logic                                result_write,
    input  logic              [    BUNCH_W-1:0] result_bunch,
           ulm_coef_if.client                   coef,
    output logic                                h_loaded,
    output logic                                load,
    output logic              [      TPL_W-1:0] load_tpl,
    output logic                                load_odd,
    output logic              [     RING_W-1:0] load_pos,
    output logic              [        H_W-1:0] load_high,
    output logic                                fill_ready,    // first filling-mask word held
    output logic                                empty,         // the result's bunch is empty
    output logic                                coef_event,
    output logic              [COEF_ADDR_W-1:0] coef_addr,
    output logic                                illegal,
    output logic                                fill_error
);

  localparam int BIT_W = $clog2(REG_DATA_W);

  logic coef_req_q;
  logic [COEF_ADDR_W-1:0] coef_addr_q;
  logic coef_fill_q;
  logic coef_live_q;
  logic coef_req_next;
  logic coef_live_next;
  logic [COEF_ADDR_W-1:0] coef_addr_next;
  logic coef_fill_next;
  logic fetch_parity_q;
  logic [H_COUNT_W-1:0] h_next_q;  // word of the template being loaded
  logic [TPL_W-1:0] tpl_q;
  logic [TPL_W-1:0] tpl_next;
  logic template_done;
  logic [FILL_W-1:0] fill_next_word_q;
  logic [H_COUNT_W-1:0] h_next_next;
  logic [FILL_W-1:0] fill_next_word_next;
  logic [REG_DATA_W-1:0] fill_cur_q;
  logic [REG_DATA_W-1:0] fill_next_q;
  logic fill_cur_parity_q;
  logic fill_next_parity_q;
  logic fill_cur_valid_q;
  logic fill_next_valid_q;
  logic fill_cur_valid_next;
  logic fill_next_valid_next;
  logic load_parity_q;
  logic fill_data_parity;
  logic want_h;
  logic want_fill;
  logic fill_ack;
  logic fill_consume;
  logic [H_COUNT_W-2:0] h_word;
  logic fetch_error;
  logic load_error;
  logic order_error;

  assign template_done = h_next_q == h_words;
  assign h_loaded = template_done && tpl_q == TPL_W'(NUM_TEMPLATES - 1);
  assign fill_ready = fill_cur_valid_q;
  assign empty = !fill_cur_q[result_bunch[BIT_W-1:0]];
  assign coef_addr = coef_addr_q;

  // COEFFICIENT FETCH
  // A request is dropped for one cycle after its ack, so the store never
  // takes the held request for a second one.
  assign want_h = loading && !template_done;
  assign want_fill = fetching && fill_next_word_q < fill_words
                     && !(fill_cur_valid_q && fill_next_valid_q);
  assign load = coef.ack && coef_req_q && coef_live_q && !coef_fill_q;
  assign fill_ack = coef.ack && coef_req_q && coef_live_q && coef_fill_q;
  assign h_word = h_next_q[H_COUNT_W-2:0];
  assign load_tpl = tpl_q;
  assign load_odd = h_word[0];
  assign load_pos = ring_last - RING_W'(h_word >> 1);
  assign load_high = (K_W'({h_word, 1'b0}) + K_W'(2) > k) ? '0 : coef.rdata[REG_DATA_W-1:H_W];

  always_comb begin
    coef_req_next  = coef_req_q;
    coef_live_next = coef_live_q;
    coef_addr_next = coef_addr_q;
    coef_fill_next = coef_fill_q;
    if (coef_req_q && coef.ack) begin
      coef_req_next = 1'b0;
    end else if (!coef_req_q && !flush && (want_h || want_fill)) begin
      coef_req_next  = 1'b1;
      coef_live_next = 1'b1;
    end
    if (flush) begin
      coef_live_next = 1'b0;
    end
    if (!coef_req_q) begin
      if (want_h) begin
        coef_addr_next = coef_h_addr(tpl_q, h_word);
        coef_fill_next = 1'b0;
      end else begin
        coef_addr_next = COEF_ADDR_W'(COEF_FILL_BASE) + COEF_ADDR_W'(fill_next_word_q);
        coef_fill_next = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_req_q <= 1'b0;
      coef_live_q <= 1'b0;
      coef_addr_q <= '0;
      coef_fill_q <= 1'b0;
      fetch_parity_q <= 1'b0;
    end else begin
      coef_req_q <= coef_req_next;
      coef_live_q <= coef_live_next;
      coef_addr_q <= coef_addr_next;
      coef_fill_q <= coef_fill_next;
      fetch_parity_q <= ^{coef_req_next, coef_live_next, coef_addr_next, coef_fill_next};
    end
  end

  assign coef.req = coef_req_q;
  assign coef.addr = coef_addr_q;

  // FILLING MASK
  assign fill_consume = result_write && (result_bunch[BIT_W-1:0] == '1);
  assign fill_data_parity = ^coef.rdata;

  always_comb begin
    h_next_next = h_next_q;
    tpl_next = tpl_q;
    fill_next_word_next = fill_next_word_q;
    fill_cur_valid_next = fill_cur_valid_q;
    fill_next_valid_next = fill_next_valid_q;
    if (idle) begin
      h_next_next = '0;
      tpl_next = '0;
      fill_next_word_next = '0;
      fill_cur_valid_next = 1'b0;
      fill_next_valid_next = 1'b0;
    end else begin
      if (load) begin
        h_next_next = h_next_q + 1'b1;
      end else if (loading && template_done && !h_loaded) begin
        h_next_next = '0;
        tpl_next = tpl_q + 1'b1;
      end
      if (fill_ack) begin
        fill_next_word_next = fill_next_word_q + 1'b1;
      end
      if (fill_consume) begin
        fill_cur_valid_next  = fill_next_valid_q || fill_ack;
        fill_next_valid_next = fill_next_valid_q && fill_ack;
      end else if (fill_ack) begin
        fill_cur_valid_next  = 1'b1;
        fill_next_valid_next = fill_cur_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      h_next_q <= '0;
      tpl_q <= '0;
      fill_next_word_q <= '0;
      fill_cur_valid_q <= 1'b0;
      fill_next_valid_q <= 1'b0;
      load_parity_q <= 1'b0;
    end else begin
      h_next_q <= h_next_next;
      tpl_q <= tpl_next;
      fill_next_word_q <= fill_next_word_next;
      fill_cur_valid_q <= fill_cur_valid_next;
      fill_next_valid_q <= fill_next_valid_next;
      load_parity_q <= ^{h_next_next, tpl_next, fill_next_word_next, fill_cur_valid_next,
                         fill_next_valid_next};
    end
  end

  always_ff @(posedge clk) begin
    if (fill_consume) begin
      if (fill_next_valid_q) begin
        fill_cur_q <= fill_next_q;
        fill_cur_parity_q <= fill_next_parity_q;
        if (fill_ack) begin
          fill_next_q <= coef.rdata;
          fill_next_parity_q <= fill_data_parity;
        end
      end else if (fill_ack) begin
        fill_cur_q <= coef.rdata;
        fill_cur_parity_q <= fill_data_parity;
      end
    end else if (fill_ack) begin
      if (fill_cur_valid_q) begin
        fill_next_q <= coef.rdata;
        fill_next_parity_q <= fill_data_parity;
      end else begin
        fill_cur_q <= coef.rdata;
        fill_cur_parity_q <= fill_data_parity;
      end
    end
  end

  // CHECKS
  assign coef_event = coef.ack && coef_req_q && coef_live_q && coef.disagree;
  assign fetch_error = ^{fetch_parity_q, coef_req_q, coef_live_q, coef_addr_q, coef_fill_q};
  assign load_error = ^{load_parity_q, h_next_q, tpl_q, fill_next_word_q, fill_cur_valid_q,
                        fill_next_valid_q};
  assign order_error = (fill_next_valid_q && !fill_cur_valid_q) ||
      (fill_consume && !fill_cur_valid_q) ||
      (fill_consume && LEN_W'(result_bunch) < len - 1'b1 && !fill_next_valid_q) ||
      h_next_q > h_words || (load && template_done);
  assign illegal = fetch_error || load_error || order_error;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_error <= 1'b0;
    end else begin
      fill_error <= (fill_cur_valid_q && (^{fill_cur_parity_q, fill_cur_q})) ||
                    (fill_next_valid_q && (^{fill_next_parity_q, fill_next_q}));
    end
  end

endmodule
