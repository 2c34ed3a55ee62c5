// Horizontal aggregation: adds the vertical sums of the last 31 column steps
// under the horizontal weights of the output pixel, one group per cycle.
//
// Every group is written into the lane windows when it leaves the input
// register. The windows are column-cyclic: a step writes slot slot_q and the
// data never moves, so we rotate the step's weight codes into slot order
// instead, once per step, and share them with every lane. Only the groups of
// steps with out_valid take a pipeline slot, issued against free output FIFO
// entries, so group_ready_i never reaches the lanes.
module tmk_hagg
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only ndisp is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    input  tmk_vgroup_t    group_i,
    input  logic           group_valid_i,
    output logic           group_ready_o,
    output tmk_hgroup_t    group_o,
    output logic           group_valid_o,
    input  logic           group_ready_i
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Columns = WindowSize - 1;
  localparam int unsigned SeenWidth = $clog2(Columns + 1);
  localparam int unsigned SlotWidth = $clog2(Columns);
  localparam int unsigned Stages = 5;
  localparam int unsigned FifoDepth = Stages + 2;
  localparam int unsigned GroupCountWidth = DispWidth + 1 - LaneWidth;

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_hagg: configuration does not match the package widths");
  end

  typedef wcode_t [WindowSize-1:0] weights_t;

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

  // Groups per step
  logic [GroupCountWidth-1:0] group_count;
  logic [GroupWidth-1:0] group_max;

  assign group_count = cfg_i.ndisp[DispWidth:LaneWidth];
  assign group_max   = GroupWidth'(group_count - 1'b1);

  // Input register
  logic in_valid_q;
  tmk_vgroup_t in_q;
  logic credit_available;
  logic advance;
  logic issue;
  logic accept;
  logic step_end;

  assign advance = in_valid_q && !flush && (!in_q.side.out_valid || credit_available);
  assign issue = advance && in_q.side.out_valid;
  assign step_end = advance && in_q.group_last;
  assign group_ready_o = flush || !in_valid_q || advance;
  assign accept = group_valid_i && group_ready_o && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (flush) begin
      in_valid_q <= 1'b0;
    end else if (accept) begin
      in_valid_q <= 1'b1;
    end else if (advance) begin
      in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_q <= group_i;
    end
  end

  // Steps entered since frame start, up to a full window, and the window slot
  // that the step in the input register writes
  logic [SeenWidth-1:0] seen_q;
  logic [SeenWidth-1:0] seen_d;
  logic [SlotWidth-1:0] slot_q;
  logic [SlotWidth-1:0] slot_d;

  assign seen_d = (step_end && seen_q != SeenWidth'(Columns)) ? seen_q + 1'b1 : seen_q;
  assign slot_d = !step_end ? slot_q : (slot_q == SlotWidth'(Columns - 1)) ? '0 : slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      slot_q <= '0;
    end else if (flush) begin
      seen_q <= '0;
      slot_q <= '0;
    end else begin
      seen_q <= seen_d;
      slot_q <= slot_d;
    end
  end

  // Window column i is the step 30 - i back. It exists once 30 - i steps have
  // entered, and older columns hold another frame or reset values. Slot k of
  // the window holds column (k - slot) mod 30, where slot holds the oldest.
  function automatic weights_t slot_order(weights_t wh, logic [SeenWidth-1:0] seen,
                                          logic [SlotWidth-1:0] slot);
    weights_t masked;
    weights_t ordered;
    logic [SlotWidth-1:0] column;
    for (int i = 0; i < Columns; i++) begin
      masked[i] = (seen >= SeenWidth'(Columns - i)) ? wh[i] : '0;
    end
    for (int k = 0; k < Columns; k++) begin
      column = SlotWidth'(k) - slot + ((SlotWidth'(k) < slot) ? SlotWidth'(Columns) : '0);
      ordered[k] = masked[column];
    end
    ordered[Columns] = wh[Columns];
    return ordered;
  endfunction

  // Weights in slot order, taken once per step with its first group
  weights_t weight_q;

  always_ff @(posedge clk_i) begin
    if (accept && group_i.group == '0) begin
      weight_q <= slot_order(group_i.side.wh, seen_d, slot_d);
    end
  end

  // Stage control, valid bits kept by the output FIFO
  logic   [Stages-1:0] stage_valid;
  stage_t [Stages-1:0] stage_q;

  always_ff @(posedge clk_i) begin
    stage_q[0].group      <= in_q.group;
    stage_q[0].group_last <= in_q.group_last;
    stage_q[0].x          <= in_q.side.out_x;
    stage_q[0].y          <= in_q.side.out_y;
    stage_q[0].inv_left   <= in_q.side.inv_left;
    stage_q[0].inv_right  <= in_q.side.inv_right;
    stage_q[0].frame_last <= in_q.side.frame_last;
    for (int s = 1; s < Stages; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  // Lanes
  hsum_t [Lanes-1:0] lane_sum;

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    tmk_hagg_lane #(
        .Cfg   (Cfg),
        .Stages(Stages)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (advance),
        .slot_i       (slot_q),
        .group_i      (in_q.group),
        .vsum_i       (in_q.vsum[l]),
        .weight_i     (weight_q),
        .stage_valid_i(stage_valid),
        .sum_o        (lane_sum[l])
    );
  end

  // Total weight Wt, from a lane of one group that takes Sv once per step
  hsum_t weight_sum;

  tmk_hagg_lane #(
      .Cfg   (Cfg),
      .Stages(Stages),
      .Groups(1)
  ) u_weight_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (step_end),
      .slot_i       (slot_q),
      .group_i      (1'b0),
      .vsum_i       (VSumWidth'(in_q.col_weight)),
      .weight_i     (weight_q),
      .stage_valid_i(stage_valid),
      .sum_o        (weight_sum)
  );

  tmk_hgroup_t result;

  always_comb begin
    result.hsum         = lane_sum;
    result.total_weight = TotalWeightWidth'(weight_sum);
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
      .issue_i      (issue),
      .available_o  (credit_available),
      .stage_valid_o(stage_valid),
      .data_i       (result),
      .valid_o      (group_valid_o),
      .data_o       (group_o),
      .ready_i      (group_ready_i)
  );

  // Assertions
`ifndef SYNTHESIS
  // Groups of a step arrive in order 0 to G-1
  logic [GroupWidth-1:0] expected_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_group_q <= '0;
    end else if (flush) begin
      expected_group_q <= '0;
    end else if (advance) begin
      expected_group_q <= in_q.group_last ? '0 : expected_group_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q && !flush |-> in_q.group == expected_group_q &&
    in_q.group_last == (in_q.group == group_max))
  else $error("tmk_hagg: group %0d out of order", in_q.group);

  // The weights taken with the first group are those of the step in process
  weights_t step_weight;
  assign step_weight = slot_order(in_q.side.wh, seen_q, slot_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_q |-> weight_q == step_weight)
  else $error("tmk_hagg: weights out of step at slot %0d", slot_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q |-> in_q.col_weight <= ColWeightWidth'(ColWeightBound));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid[Stages-1] |-> weight_sum <= HSumWidth'(TotalWeightBound))
  else $error("tmk_hagg: Wt = %0d beyond its bound", weight_sum);

  // Input handshake, the output one is checked in tmk_credit_fifo
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_i && !group_ready_o && !flush |=> flush || group_valid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_i && !group_ready_o && !flush |=> flush || $stable(
      group_i
  ));

  // Step count, window slot and groups
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_q <= SeenWidth'(Columns));

  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_q < SlotWidth'(Columns));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q |-> cfg_i.ndisp[LaneWidth-1:0] == '0 && group_count != '0 &&
    group_count <= GroupCountWidth'(2 ** GroupWidth));
`endif

endmodule
