// Packet stage of tmk_vagg: holds a column packet while its G groups issue to
// the lanes, one group per cycle, against the credits of the output FIFO.
//
// The right codes of a packet reach the window through the column delay, and
// we only raise the write of lane xr mod 16 for the delayed column
// xr = xc - o. The left codes and weights wait in the packet register. The
// stage registers carry each group's order fields and the column weight Sv
// alongside the lane pipelines.
module tmk_vagg_issue
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t    Cfg    = TmkDefaultCfg,
    parameter int unsigned Stages = VaggStages
) (
    input  logic                                clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [          DispWidth:0] ndisp_i,
    input  logic                                sgm_enable_i,
    input  logic        [SearchOffsetWidth-1:0] offset_i,
    input  logic                                frame_start_i,
    input  logic                                frame_abort_i,
    output logic                                flush_o,
    // Column packet without its right codes
    input  code_t       [       WindowSize-1:0] code_left_i,
    input  wcode_t      [       WindowSize-1:0] weight_i,
    input  coord_t                              xc_i,
    // Row of the packet, used by the assertions only
    input  coord_t                              y_i,
    input  logic                                phantom_i,
    input  tmk_hside_t                          side_i,
    input  logic                                pkt_valid_i,
    output logic                                pkt_ready_o,
    // Column delay: codes of the next step ready, step taken
    input  logic                                column_ready_i,
    output logic                                step_o,
    // Window writes
    output logic        [        Cfg.Lanes-1:0] write_o,
    output logic                                row_start_o,
    output logic        [       GroupWidth-1:0] write_slot_o,
    // Group issue
    input  logic                                credit_available_i,
    output logic                                issue_o,
    output logic                                lane_issue_o,
    output logic        [       GroupWidth-1:0] group_o,
    output logic signed [         CoordWidth:0] right_x_o,
    output code_t       [       WindowSize-1:0] code_left_o,
    output wcode_t      [       WindowSize-1:0] weight_o,
    // Group leaving the last stage
    output logic        [       GroupWidth-1:0] out_group_o,
    output logic                                out_group_last_o,
    output logic        [        LaneWidth-1:0] out_rotate_o,
    output tmk_hside_t                          out_side_o,
    output logic        [   ColWeightWidth-1:0] out_col_weight_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned GroupCountWidth = DispWidth + 1 - LaneWidth;
  localparam int unsigned WeightWidth = 7;
  localparam int unsigned WeightQuads = 8;

  // The Sv adder tree is written for the four lane stages
  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth || Cfg.Window != WindowSize ||
      4 * WeightQuads < WindowSize || Stages != 4) begin : gen_config_check
    $error("tmk_vagg_issue: configuration does not match the package widths");
  end

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  group_last;
    logic [LaneWidth-1:0]  rotate;
    tmk_hside_t            side;
  } stage_t;

  logic flush;
  assign flush   = frame_start_i || frame_abort_i;
  assign flush_o = flush;

  // Groups per step
  logic [GroupCountWidth-1:0] group_count;
  logic [GroupWidth-1:0] group_max;

  assign group_count = ndisp_i[DispWidth:LaneWidth];
  assign group_max   = GroupWidth'(group_count - 1'b1);

  // Packet register and group issue
  logic pkt_valid_q;
  code_t [WindowSize-1:0] code_left_q;
  wcode_t [WindowSize-1:0] weight_q;
  logic signed [CoordWidth:0] right_x_q;
  logic phantom_q;
  tmk_hside_t side_q;
  logic [GroupWidth-1:0] group_q;
  logic last_group;
  logic issue;
  logic accept;

  assign last_group = group_q == group_max;
  assign issue = pkt_valid_q && !flush && credit_available_i;
  assign pkt_ready_o = flush || (column_ready_i && (!pkt_valid_q || (issue && last_group)));
  assign accept = pkt_valid_i && pkt_ready_o && !flush;
  assign step_o = accept;

  // Delayed column of the step, negative while it belongs to an earlier row
  logic signed [CoordWidth:0] step_x;
  logic signed [CoordWidth:0] offset_x;
  logic signed [CoordWidth:0] right_x;

  assign step_x   = {1'b0, xc_i};
  assign offset_x = (CoordWidth + 1)'(offset_i);
  assign right_x  = step_x - offset_x;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_valid_q <= 1'b0;
      group_q     <= '0;
    end else if (flush) begin
      pkt_valid_q <= 1'b0;
      group_q     <= '0;
    end else begin
      if (accept) begin
        pkt_valid_q <= 1'b1;
      end else if (issue && last_group) begin
        pkt_valid_q <= 1'b0;
      end
      if (issue) begin
        group_q <= last_group ? '0 : group_q + 1'b1;
      end
    end
  end

  // A phantom step carries no codes, so its weights are forced to 0
  always_ff @(posedge clk_i) begin
    if (accept) begin
      code_left_q <= code_left_i;
      weight_q    <= phantom_i ? '0 : sgm_enable_i ? SgmCentreWeight : weight_i;
      right_x_q   <= right_x;
      phantom_q   <= phantom_i;
      side_q      <= side_i;
    end
  end

  assign issue_o      = issue;
  assign lane_issue_o = issue && !phantom_q;
  assign group_o      = group_q;
  assign right_x_o    = right_x_q;
  assign code_left_o  = code_left_q;

  // Window write of column xr into lane xr mod 16
  logic column_write;

  assign column_write = accept && !phantom_i && !right_x[CoordWidth];
  assign row_start_o  = right_x == '0;
  assign write_slot_o = right_x[LaneWidth+:GroupWidth];

  for (genvar b = 0; b < Lanes; b++) begin : gen_write
    assign write_o[b] = column_write && right_x[LaneWidth-1:0] == LaneWidth'(b);
  end

  // Stage registers, valid bits kept by the output FIFO
  stage_t [Stages-1:0] stage_q;
  wcode_t [WindowSize-1:0] weight_stage_q;

  always_ff @(posedge clk_i) begin
    stage_q[0].group      <= group_q;
    stage_q[0].group_last <= last_group;
    stage_q[0].rotate     <= right_x_q[LaneWidth-1:0];
    stage_q[0].side       <= side_q;
    weight_stage_q        <= weight_q;
    for (int s = 1; s < Stages; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  assign weight_o         = weight_stage_q;
  assign out_group_o      = stage_q[Stages-1].group;
  assign out_group_last_o = stage_q[Stages-1].group_last;
  assign out_rotate_o     = stage_q[Stages-1].rotate;
  assign out_side_o       = stage_q[Stages-1].side;

  // Column weight Sv through the same stages as the lane sums
  logic [4*WeightQuads-1:0][WeightWidth-1:0] weight_value;
  logic [WeightQuads-1:0][WeightWidth+1:0] weight_quad_q;
  logic [1:0][ColWeightWidth-1:0] weight_half_q;
  logic [ColWeightWidth-1:0] col_weight_q;

  always_comb begin
    weight_value = '0;
    for (int j = 0; j < WindowSize; j++) begin
      if (weight_stage_q[j] != '0) begin
        weight_value[j] = WeightWidth'(1) << (weight_stage_q[j] - 3'd1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < WeightQuads; k++) begin
      weight_quad_q[k] <= ((WeightWidth + 2)'(weight_value[4*k]) +
                           (WeightWidth + 2)'(weight_value[4*k+1])) +
                          ((WeightWidth + 2)'(weight_value[4*k+2]) +
                           (WeightWidth + 2)'(weight_value[4*k+3]));
    end
    for (int k = 0; k < 2; k++) begin
      weight_half_q[k] <= (ColWeightWidth'(weight_quad_q[4*k]) +
                           ColWeightWidth'(weight_quad_q[4*k+1])) +
                          (ColWeightWidth'(weight_quad_q[4*k+2]) +
                           ColWeightWidth'(weight_quad_q[4*k+3]));
    end
    col_weight_q <= weight_half_q[0] + weight_half_q[1];
  end

  assign out_col_weight_o = col_weight_q;

  // Assertions
`ifndef SYNTHESIS
  // Stream order of the column packets
  coord_t last_xc_q;
  coord_t last_y_q;
  logic   seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (flush) begin
      seen_q <= 1'b0;
    end else if (accept) begin
      seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      last_xc_q <= xc_i;
      last_y_q  <= y_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && seen_q && xc_i != '0 |-> xc_i == last_xc_q + 1'b1 && y_i == last_y_q)
  else $error("tmk_vagg_issue: column step out of order");

  // Groups
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_valid_q |-> group_q <= group_max);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_q |-> ndisp_i[LaneWidth-1:0] == '0 && group_count != '0 &&
    group_count <= GroupCountWidth'(2 ** GroupWidth));

  // Search window inside the range, and the delayed column inside its bounds
  logic [SearchOffsetWidth:0] window_end;

  assign window_end = {1'b0, offset_i} + (SearchOffsetWidth + 1)'(ndisp_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_q |-> window_end <= (SearchOffsetWidth + 1)'(SearchRange))
  else $error("tmk_vagg_issue: offset %0d with %0d levels beyond the range", offset_i, ndisp_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_valid_q |-> right_x_q > -$signed(
      (CoordWidth + 1)'(SearchRange)
  ) && right_x_q < $signed(
      (CoordWidth + 1)'(Cfg.MaxWidth + HalfWindowSize)
  ));
`endif

endmodule
