// Output stage of disparity selection
//
// The finish pipeline cannot stall, so each left result has its FIFO entry
// reserved before it starts. A pixel's last group leaves the input stage only
// while a credit is free, and the credit returns when the result leaves.
// During an abort neither result stream shows a valid or pops an entry.
module tmk_sel_output
  import tmk_pkg::*;
(
    input  logic           clk_i,
    // The assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           flush_i,
    input  logic           frame_abort_i,
    input  logic           head_last_i,
    input  logic           head_advance_i,
    output logic           head_ok_o,
    input  tmk_left_res_t  res_i,
    input  logic           res_valid_i,
    output tmk_left_res_t  left_o,
    output logic           left_valid_o,
    input  logic           left_ready_i,
    input  tmk_right_res_t right_i,
    input  logic           right_valid_i,
    output logic           right_ready_o,
    output tmk_right_res_t right_o,
    output logic           right_valid_o,
    input  logic           right_ready_i
);

  localparam int unsigned LeftDepth = 16;
  localparam int unsigned LeftCountWidth = $clog2(LeftDepth + 1);

  // Left results
  logic left_fifo_valid;
  logic left_fifo_full;
  logic [LeftCountWidth-1:0] left_fifo_count;
  logic left_pop;
  logic [LeftCountWidth-1:0] left_count_q;

  tmk_fifo #(
      .Depth  (LeftDepth),
      .entry_t(tmk_left_res_t)
  ) u_left_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (res_valid_i),
      .data_i (res_i),
      .full_o (left_fifo_full),
      .pop_i  (left_fifo_valid && left_ready_i && !frame_abort_i),
      .valid_o(left_fifo_valid),
      .data_o (left_o),
      .count_o(left_fifo_count)
  );

  assign left_valid_o = left_fifo_valid && !frame_abort_i;
  assign left_pop = left_valid_o && left_ready_i;

  // Every accepted last group owns a left FIFO entry until its result leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_count_q <= '0;
    end else if (flush_i) begin
      left_count_q <= '0;
    end else begin
      left_count_q <= left_count_q + LeftCountWidth'(head_advance_i && head_last_i) -
          LeftCountWidth'(left_pop);
    end
  end

  assign head_ok_o = left_count_q < LeftCountWidth'(LeftDepth);

  // Right results, held in the ring
  assign right_o = right_i;
  assign right_valid_o = right_valid_i && !frame_abort_i;
  assign right_ready_o = right_ready_i && !frame_abort_i;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni || frame_abort_i)
      left_valid_o && !left_ready_i |=> left_valid_o && $stable(
      left_o
  ))
  else $error("tmk_sel_output: left result changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni || frame_abort_i)
      right_valid_o && !right_ready_i |=> right_valid_o && $stable(
      right_o
  ))
  else $error("tmk_sel_output: right result changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      left_count_q <= LeftCountWidth'(LeftDepth))
  else $error("tmk_sel_output: left credit count beyond the FIFO depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      left_fifo_count <= left_count_q && !(res_valid_i && left_fifo_full))
  else $error("tmk_sel_output: left FIFO holds more than its credits");

  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |-> left_count_q != '0)
  else $error("tmk_sel_output: left result without a credit");
`endif

endmodule
