// Afterglow submodules without logic, whose outputs the proof makes shared inputs.
module ulm_afterglow_datapath
  import ulm_pkg::*;
#(
    parameter int RING_W = 5
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     clear,
    input  logic                     load,
    input  logic                     load_odd,
    input  logic        [RING_W-1:0] load_pos,
    input  logic        [   H_W-1:0] load_low,
    input  logic        [   H_W-1:0] load_high,
    input  logic        [RING_W-1:0] ring_last,
    input  logic                     issue,
    input  logic                     issue_first,
    input  logic                     issue_last,
    input  logic        [RING_W-1:0] group,
    input  logic        [  MU_W-1:0] x,
    output logic signed [   Y_W-1:0] y,
    output logic                     y_valid,
    output logic                     coef_error,
    output logic                     hist_error,
    output logic                     pipe_error,
    output logic                     sum_error
);
endmodule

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
    input  logic                                loading,
    input  logic                                fetching,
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
    output logic                                fill_ready,
    output logic                                empty,
    output logic                                coef_event,
    output logic              [COEF_ADDR_W-1:0] coef_addr,
    output logic                                illegal,
    output logic                                fill_error
);
endmodule

module ulm_afterglow_pedestal_copy #(
    parameter int VALUE_W = 16,
    parameter int SUM_W   = 29,
    parameter int COUNT_W = 13
) (
    input  logic                      clk,
    input  logic                      reset,
    input  logic                      clear,
    input  logic                      load,
    input  logic                      add_next,
    input  logic signed [VALUE_W-1:0] value_next,
    output logic signed [  SUM_W-1:0] sum,
    output logic        [COUNT_W-1:0] count
);
endmodule

module ulm_afterglow_divider
  import ulm_pkg::*;
#(
    parameter int SUM_W   = 29,
    parameter int COUNT_W = 13
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      start,
    input  logic signed [  SUM_W-1:0] sum,
    input  logic        [COUNT_W-1:0] count,
    output logic                      done,
    output logic        [  MUC_W-1:0] quotient,
    output logic                      busy,
    output logic                      illegal
);
endmodule

module ulm_afterglow_guard
  import ulm_pkg::*;
#(
    parameter int RING_W = 5
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         start,
    input  logic                         active,
    input  logic       [      LEN_W-1:0] len,
    input  logic       [     RING_W-1:0] ring_last,
    input  logic       [        K_W-1:0] k,
    output logic                         timeout,
    input  logic       [     NTAG_W-1:0] tag,
    input  logic       [    BUNCH_W-1:0] bunch,
    input  logic                         slot_event,
    input  logic                         slot_rdbe,
    input  logic                         coef_event,
    input  logic       [COEF_ADDR_W-1:0] coef_addr,
    input  logic                         parity_fail,
    input  logic       [            3:0] parity_field,
    input  logic       [NUM_TEMPLATES-1:0] series_fail,
    output logic                         events_quiet,
    output logic                         err_valid,
    output ulm_event_t                   err_ev
);
endmodule

module ulm_afterglow_class
  import ulm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
           ulm_cls_if.ag           cls,
           ulm_bist_if.ram         bist,
    input  logic                   read,
    input  logic [    BUNCH_W-1:0] read_bunch,
    output logic                   collision,
    output logic                   rvalid,
    output ulm_cls_t               rdata,
    output logic                   rsbe,
    output logic                   rdbe,
    output logic [     NTAG_W-1:0] writer_tag
);
endmodule

module ulm_afterglow_combine
  import ulm_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         reset,
    input  logic                                         in_valid,
    input  logic signed [                       Y_W-1:0] y        [NUM_TEMPLATES],
    input  logic        [NUM_TEMPLATES-1:0][CLS_N_W-1:0] n,
    input  logic                                         dbe,
    input  logic                                         n_parity,
    output logic        [                           5:0] stages,
    output logic                                         out_valid,
    output logic        [                     MUC_W-1:0] muc,
    output logic        [             NUM_TEMPLATES-1:0] took,
    output logic                                         out_dbe,
    output logic                                         n_error
);
endmodule
