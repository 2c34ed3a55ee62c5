// Vertical aggregation: turns each column packet into G groups of 16 vertical
// sums, one group per cycle, in disparity order.
//
// tmk_vagg_issue holds the packet and issues its groups, tmk_vagg_delay holds
// back the right codes by the search offset o, the sixteen lanes own the
// right-census window and the sums, and tmk_vagg_out rotates the sums back to
// window order into the output FIFO. Groups are issued only against free
// output FIFO entries, so group_ready_i never reaches the lane pipelines.
module tmk_vagg
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only ndisp, the census point count, the mode and the offset are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    input  tmk_col_pkt_t   pkt_i,
    input  logic           pkt_valid_i,
    output logic           pkt_ready_o,
    output tmk_vgroup_t    group_o,
    output logic           group_valid_o,
    input  logic           group_ready_i
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Stages = VaggStages;

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_vagg: configuration does not match the package widths");
  end

  // Packet stage
  logic flush;
  logic column_ready;
  logic step;
  code_t [WindowSize-1:0] column;
  logic [Lanes-1:0] write;
  logic row_start;
  logic [GroupWidth-1:0] write_slot;
  logic credit_available;
  logic issue;
  logic lane_issue;
  logic [GroupWidth-1:0] group;
  logic signed [CoordWidth:0] right_x;
  code_t [WindowSize-1:0] code_left;
  wcode_t [WindowSize-1:0] weight;
  logic [GroupWidth-1:0] out_group;
  logic out_group_last;
  logic [LaneWidth-1:0] out_rotate;
  tmk_hside_t out_side;
  logic [ColWeightWidth-1:0] out_col_weight;

  tmk_vagg_issue #(
      .Cfg   (Cfg),
      .Stages(Stages)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ndisp_i           (cfg_i.ndisp),
      .sgm_enable_i      (cfg_i.sgm_enable),
      .offset_i          (cfg_i.search_offset),
      .frame_start_i     (frame_start_i),
      .frame_abort_i     (frame_abort_i),
      .flush_o           (flush),
      .code_left_i       (pkt_i.code_left),
      .weight_i          (pkt_i.wv),
      .xc_i              (pkt_i.xc),
      .y_i               (pkt_i.y),
      .phantom_i         (pkt_i.phantom),
      .side_i            (pkt_i.side),
      .pkt_valid_i       (pkt_valid_i),
      .pkt_ready_o       (pkt_ready_o),
      .column_ready_i    (column_ready),
      .step_o            (step),
      .write_o           (write),
      .row_start_o       (row_start),
      .write_slot_o      (write_slot),
      .credit_available_i(credit_available),
      .issue_o           (issue),
      .lane_issue_o      (lane_issue),
      .group_o           (group),
      .right_x_o         (right_x),
      .code_left_o       (code_left),
      .weight_o          (weight),
      .out_group_o       (out_group),
      .out_group_last_o  (out_group_last),
      .out_rotate_o      (out_rotate),
      .out_side_o        (out_side),
      .out_col_weight_o  (out_col_weight)
  );

  // Right-column delay
  tmk_vagg_delay #(
      .Depth(SearchRange)
  ) u_delay (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush),
      .offset_i(cfg_i.search_offset),
      .column_i(pkt_i.code_right),
      .step_i  (step),
      .ready_o (column_ready),
      .column_o(column)
  );

  // Lanes
  logic  [Stages-1:0] stage_valid;
  vsum_t [ Lanes-1:0] lane_sum;

  for (genvar b = 0; b < Lanes; b++) begin : gen_lane
    tmk_vagg_lane #(
        .Cfg   (Cfg),
        .Stages(Stages)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .lane_i        (LaneWidth'(b)),
        .flush_i       (flush),
        .write_i       (write[b]),
        .row_start_i   (row_start),
        .write_slot_i  (write_slot),
        .column_i      (column),
        .issue_i       (lane_issue),
        .group_i       (group),
        .right_x_i     (right_x),
        .census_count_i(cfg_i.census_count),
        .code_left_i   (code_left),
        .weight_i      (weight),
        .stage_valid_i (stage_valid),
        .sum_o         (lane_sum[b])
    );
  end

  // Output stage
  tmk_vagg_out #(
      .Cfg   (Cfg),
      .Stages(Stages)
  ) u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .ndisp_i           (cfg_i.ndisp),
      .issue_i           (issue),
      .credit_available_o(credit_available),
      .stage_valid_o     (stage_valid),
      .lane_sum_i        (lane_sum),
      .group_i           (out_group),
      .group_last_i      (out_group_last),
      .rotate_i          (out_rotate),
      .side_i            (out_side),
      .col_weight_i      (out_col_weight),
      .group_o           (group_o),
      .group_valid_o     (group_valid_o),
      .group_ready_i     (group_ready_i)
  );

  // Assertions
`ifndef SYNTHESIS
  // Input handshake, the output one is checked in tmk_credit_fifo. The whole
  // packet is checked here, because its right codes bypass tmk_vagg_issue.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_i && !pkt_ready_o && !flush |=> flush || pkt_valid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_i && !pkt_ready_o && !flush |=> flush || $stable(
      pkt_i
  ));
`endif

endmodule
