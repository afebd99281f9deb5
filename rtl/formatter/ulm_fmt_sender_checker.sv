// Bound assertions on the record sender's skid FIFO and stream output.
module ulm_fmt_sender_checker #(
    parameter int FIFO_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic push,
    input logic load,
    input logic [$clog2(FIFO_DEPTH):0] fifo_count,
    input logic [$clog2(FIFO_DEPTH):0] reserved,
    input logic bunch_arrives,  // descriptor of a bunch word leaves the read pipeline
    input logic rd_valid,
    input logic aux_returns,  // descriptor of a bunch's first auxiliary word takes the read data
    input logic aux_rd_valid,
    input logic bkg_select,
    input logic bkg_fetch,
    input logic [31:0] m_axis_tdata,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast
);

  localparam int FIFO_AW = $clog2(FIFO_DEPTH);

  // CYCLES SINCE RESET
  logic [1:0] since_reset;

  ulm_reset_age #(.LIMIT(3)) u_since_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .count(since_reset)
  );

  // Disable conditions are read with current values, so an attempt that starts at the edge ending a
  // reset is not disabled. Checks that look forward take the sampled rst_n into their antecedent.

  // SKID FIFO
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> ((fifo_count < (FIFO_AW + 1)'(FIFO_DEPTH)) || load))
  else $error("skid FIFO overflow");

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> (fifo_count != '0))
  else $error("skid FIFO underflow");

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= (FIFO_AW + 1)'(FIFO_DEPTH))
  else $error("more words in flight than FIFO entries");

  // SLOT READS
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) bunch_arrives |-> rd_valid)
  else $error("slot read did not return after %0d cycles", ulm_pkg::SLOT_RD_LAT);

  a_aux_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) aux_returns |-> aux_rd_valid)
  else $error("auxiliary read did not return with its first word");

  // A fetched sum is the one selected in the cycle before.
  a_bkg_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      bkg_fetch |-> since_reset >= 1 && $past(bkg_select))
  else $error("background sum fetched without its select");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("record started while the previous one is in flight");

  // STREAM OUTPUT
  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("TVALID dropped without TREADY");

  a_tdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && !m_axis_tready |=> ($stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  )))
  else $error("TDATA or TLAST changed without TREADY");

endmodule
