// Output stage of the horizontal pass: the side information of each group
// through the lane pipeline, and the output FIFO with its credit count.
//
// A group is issued into the lanes only against a free FIFO entry, so the lane
// sums and the total weight are pushed when the last stage is valid and the
// consumer's ready never reaches the lanes. The stage valid bits come from the
// credit count and qualify the bound assertions of the lanes.
module tmk_hagg_out
  import tmk_pkg::*;
#(
    parameter  tmk_cfg_t    Cfg    = TmkDefaultCfg,
    // One register per level of the lane adder tree over the window
    parameter  int unsigned Stages = $clog2(Cfg.Window),
    localparam int unsigned Lanes  = Cfg.Lanes
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         frame_start_i,
    input  logic                         frame_abort_i,
    // Output FIFO credit
    input  logic                         issue_i,
    output logic                         credit_available_o,
    output logic        [    Stages-1:0] stage_valid_o,
    // Group leaving the input register
    input  logic        [GroupWidth-1:0] group_index_i,
    input  logic                         group_last_i,
    input  coord_t                       x_i,
    input  coord_t                       y_i,
    input  logic                         inv_left_i,
    input  logic                         inv_right_i,
    input  logic                         frame_last_i,
    // Lane sums at the last stage
    input  hsum_t       [     Lanes-1:0] lane_sum_i,
    input  hsum_t                        weight_sum_i,
    output tmk_hgroup_t                  group_o,
    output logic                         group_valid_o,
    input  logic                         group_ready_i
);

  localparam int unsigned FifoDepth = Stages + 2;

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_hagg_out: configuration does not match the package widths");
  end

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  group_last;
    coord_t                x;
    coord_t                y;
    logic                  inv_left;
    logic                  inv_right;
    logic                  frame_last;
  } stage_t;

  logic flush;
  assign flush = frame_start_i || frame_abort_i;

  // Stage control, valid bits kept by the output FIFO
  logic   [Stages-1:0] stage_valid;
  stage_t [Stages-1:0] stage_q;

  always_ff @(posedge clk_i) begin
    stage_q[0].group      <= group_index_i;
    stage_q[0].group_last <= group_last_i;
    stage_q[0].x          <= x_i;
    stage_q[0].y          <= y_i;
    stage_q[0].inv_left   <= inv_left_i;
    stage_q[0].inv_right  <= inv_right_i;
    stage_q[0].frame_last <= frame_last_i;
    for (int s = 1; s < Stages; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  assign stage_valid_o = stage_valid;

  // Result of the last stage
  tmk_hgroup_t result;

  always_comb begin
    result.hsum         = lane_sum_i;
    result.total_weight = TotalWeightWidth'(weight_sum_i);
    result.group        = stage_q[Stages-1].group;
    result.group_last   = stage_q[Stages-1].group_last;
    result.x            = stage_q[Stages-1].x;
    result.y            = stage_q[Stages-1].y;
    result.inv_left     = stage_q[Stages-1].inv_left;
    result.inv_right    = stage_q[Stages-1].inv_right;
    result.frame_last   = stage_q[Stages-1].frame_last;
  end

  // Output FIFO, issued into against its free entries
  tmk_credit_fifo #(
      .Latency(Stages),
      .Depth  (FifoDepth),
      .entry_t(tmk_hgroup_t)
  ) u_output (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .issue_i      (issue_i),
      .available_o  (credit_available_o),
      .stage_valid_o(stage_valid),
      .data_i       (result),
      .valid_o      (group_valid_o),
      .data_o       (group_o),
      .ready_i      (group_ready_i)
  );

  // Assertions
`ifndef SYNTHESIS
  // The output handshake is checked in tmk_credit_fifo
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid[Stages-1] |-> weight_sum_i <= HSumWidth'(TotalWeightBound))
  else $error("tmk_hagg_out: Wt = %0d beyond its bound", weight_sum_i);
`endif

endmodule
