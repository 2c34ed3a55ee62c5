// Horizontal aggregation: adds the vertical sums of the last 31 column steps
// under the horizontal weights of the output pixel, one group per cycle.
//
// tmk_hagg_slot holds the input register, counts the window slot and rotates
// the step's weight codes into slot order for the column-cyclic lane windows.
// The sixteen lanes and the total-weight lane add the window under those
// codes, and tmk_hagg_out carries the side information along the lanes and
// ends in the output FIFO, whose free entries the input register issues
// against, so group_ready_i never reaches the lanes.
module tmk_hagg
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  tmk_frame_cfg_t cfg_i,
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
  localparam int unsigned SlotWidth = $clog2(Columns);
  // One register per level of the lane adder tree over the window
  localparam int unsigned Stages = $clog2(Cfg.Window);

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_hagg: configuration does not match the package widths");
  end

  // Input register and window slot
  logic credit_available;
  logic issue;
  logic write;
  logic step_end;
  logic [SlotWidth-1:0] slot;
  wcode_t [WindowSize-1:0] weight;
  vsum_t [Lanes-1:0] vsum;
  vsum_t col_weight;
  logic [GroupWidth-1:0] group_index;
  logic group_last;
  coord_t x;
  coord_t y;
  logic inv_left;
  logic inv_right;
  logic frame_last;

  tmk_hagg_slot #(
      .Cfg(Cfg)
  ) u_slot (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .frame_start_i     (frame_start_i),
      .frame_abort_i     (frame_abort_i),
      .group_i           (group_i),
      .group_valid_i     (group_valid_i),
      .group_ready_o     (group_ready_o),
      .credit_available_i(credit_available),
      .issue_o           (issue),
      .write_o           (write),
      .step_end_o        (step_end),
      .slot_o            (slot),
      .weight_o          (weight),
      .vsum_o            (vsum),
      .col_weight_o      (col_weight),
      .group_index_o     (group_index),
      .group_last_o      (group_last),
      .x_o               (x),
      .y_o               (y),
      .inv_left_o        (inv_left),
      .inv_right_o       (inv_right),
      .frame_last_o      (frame_last)
  );

  // Lanes
  logic  [Stages-1:0] stage_valid;
  hsum_t [ Lanes-1:0] lane_sum;

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    tmk_hagg_lane #(
        .Cfg   (Cfg),
        .Stages(Stages)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (write),
        .slot_i       (slot),
        .group_i      (group_index),
        .vsum_i       (vsum[l]),
        .weight_i     (weight),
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
      .slot_i       (slot),
      .group_i      (1'b0),
      .vsum_i       (col_weight),
      .weight_i     (weight),
      .stage_valid_i(stage_valid),
      .sum_o        (weight_sum)
  );

  // Side information and output FIFO
  tmk_hagg_out #(
      .Cfg   (Cfg),
      .Stages(Stages)
  ) u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_start_i     (frame_start_i),
      .frame_abort_i     (frame_abort_i),
      .issue_i           (issue),
      .credit_available_o(credit_available),
      .stage_valid_o     (stage_valid),
      .group_index_i     (group_index),
      .group_last_i      (group_last),
      .x_i               (x),
      .y_i               (y),
      .inv_left_i        (inv_left),
      .inv_right_i       (inv_right),
      .frame_last_i      (frame_last),
      .lane_sum_i        (lane_sum),
      .weight_sum_i      (weight_sum),
      .group_o           (group_o),
      .group_valid_o     (group_valid_o),
      .group_ready_i     (group_ready_i)
  );

endmodule
