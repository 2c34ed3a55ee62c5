// Input stage of disparity selection
//
// We hold one group of horizontal sums in the input register and turn its
// lanes into sort keys, with every lane that cannot win masked to the largest
// key. Lane k is a candidate when k < ndisp and its right pixel x - o - k lies
// in the frame, so a pixel with x < o has none. A group moves on into the
// tree at once, except the last group of a pixel, which waits until the left
// FIFO and the right ring both have room for the pixel's results.
module tmk_sel_head
  import tmk_pkg::*;
#(
    parameter int unsigned KeyWidth = HSumWidth + 1
) (
    input  logic                                               clk_i,
    // The assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                               frame_start_i,
    input  logic                                               frame_abort_i,
    input  logic        [          DispWidth:0]                ndisp_i,
    input  logic        [SearchOffsetWidth-1:0]                offset_i,
    input  tmk_hgroup_t                                        group_i,
    input  logic                                               group_valid_i,
    output logic                                               group_ready_o,
    input  logic                                               left_ok_i,
    input  logic                                               ring_ok_i,
    output logic                                               flush_o,
    output logic                                               advance_o,
    output tmk_hgroup_t                                        head_o,
    output logic        [        LaneCount-1:0]                candidate_o,
    output logic        [        LaneCount-1:0][ KeyWidth-1:0] key_o,
    output logic        [        LaneCount-1:0][DispWidth-1:0] disparity_o
);

  typedef logic [DispWidth-1:0] disp_t;
  typedef logic [KeyWidth-1:0] key_t;

  logic flush;
  assign flush = frame_start_i || frame_abort_i;

  // Input register, with the reach x - o of the pixel formed on the way in
  tmk_hgroup_t head_q;
  coord_t reach_q;
  logic none_q;
  logic head_valid_q;
  logic advance;
  logic [CoordWidth:0] reach;

  assign reach = {1'b0, group_i.x} - (CoordWidth + 1)'(offset_i);

  assign advance = head_valid_q && !flush && (!head_q.group_last || (left_ok_i && ring_ok_i));
  assign group_ready_o = !head_valid_q || advance || flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (flush) begin
      head_valid_q <= 1'b0;
    end else if (group_ready_o) begin
      head_valid_q <= group_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_ready_o && group_valid_i) begin
      head_q  <= group_i;
      reach_q <= reach[CoordWidth-1:0];
      none_q  <= reach[CoordWidth];
    end
  end

  // Candidate masks, o + k <= x and k < ndisp
  logic  [LaneCount-1:0] candidate;
  key_t  [LaneCount-1:0] key;
  disp_t [LaneCount-1:0] disparity;

  always_comb begin
    for (int l = 0; l < LaneCount; l++) begin
      disparity[l] = {head_q.group, LaneWidth'(l)};
      candidate[l] = !none_q && (coord_t'(disparity[l]) <= reach_q) &&
          ({1'b0, disparity[l]} < ndisp_i);
      key[l] = candidate[l] ? {1'b0, head_q.hsum[l]} : '1;
    end
  end

  assign flush_o     = flush;
  assign advance_o   = advance;
  assign head_o      = head_q;
  assign candidate_o = candidate;
  assign key_o       = key;
  assign disparity_o = disparity;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      group_valid_i && !group_ready_o |=> group_valid_i && $stable(
      group_i
  ))
  else $error("tmk_sel_head: input group changed before ready");

  for (genvar l = 0; l < LaneCount; l++) begin : gen_bound_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        advance && candidate[l] |-> head_q.hsum[l] <= hsum_t'(HSumBound))
    else $error("tmk_sel_head: cost beyond its bound in lane %0d", l);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> (head_q.group_last == (head_q.group == GroupWidth'((ndisp_i >> 4) - 1'b1))))
  else $error("tmk_sel_head: group_last does not match ndisp");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> candidate[0] == !none_q || head_q.group != '0)
  else $error("tmk_sel_head: window index 0 masked at a pixel with a candidate");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> none_q == (head_q.x < coord_t'(offset_i)))
  else $error("tmk_sel_head: no-candidate flag does not match x < o");

  assert property (@(posedge clk_i) disable iff (!rst_ni) advance && none_q |-> candidate == '0)
  else $error("tmk_sel_head: candidate at a pixel with x < o");
`endif

endmodule
