// Column packet skid buffer between tmk_cwgt and tmk_vagg
//
// The ready of tmk_vagg follows its flush, and tmk_cwgt passes that ready on
// to tmk_lbuf in the same cycle, so the packets cross a register here. The
// skid is emptied by the frame start and the abort, as both units are.
module tmk_top_packet_skid
  import tmk_pkg::*;
(
    input  logic         clk_i,
    // The assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         frame_start_i,
    input  logic         frame_abort_i,
    input  tmk_col_pkt_t pkt_i,
    input  logic         pkt_valid_i,
    output logic         pkt_ready_o,
    output tmk_col_pkt_t pkt_o,
    output logic         pkt_valid_o,
    input  logic         pkt_ready_i
);

  logic flush;
  assign flush = frame_start_i || frame_abort_i;

  tmk_skid #(
      .data_t(tmk_col_pkt_t)
  ) u_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .data_i (pkt_i),
      .valid_i(pkt_valid_i),
      .ready_o(pkt_ready_o),
      .data_o (pkt_o),
      .valid_o(pkt_valid_o),
      .ready_i(pkt_ready_i)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      pkt_valid_i && !pkt_ready_o |=> pkt_valid_i && $stable(
      pkt_i
  ))
  else $error("tmk_top_packet_skid: column packet changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |=> !pkt_valid_o)
  else $error("tmk_top_packet_skid: column packet left in the skid after a flush");
`endif

endmodule
