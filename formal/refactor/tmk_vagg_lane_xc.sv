// Lane of this tree behind the lane ports of release 1.0, with the right
// column of step xc at offset 0, {0, xc}
module tmk_vagg_lane_xc
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t    Cfg    = TmkDefaultCfg,
    parameter int unsigned Stages = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic   [ LaneWidth-1:0] lane_i,
    input  logic                    flush_i,
    input  logic                    write_i,
    input  logic                    row_start_i,
    input  logic   [GroupWidth-1:0] write_slot_i,
    input  code_t  [WindowSize-1:0] column_i,
    input  logic                    issue_i,
    input  logic   [GroupWidth-1:0] group_i,
    input  coord_t                  xc_i,
    input  logic   [ CostWidth-1:0] census_count_i,
    input  code_t  [WindowSize-1:0] code_left_i,
    input  wcode_t [WindowSize-1:0] weight_i,
    input  logic   [    Stages-1:0] stage_valid_i,
    output vsum_t                   sum_o
);

  tmk_vagg_lane #(
      .Cfg   (Cfg),
      .Stages(Stages)
  ) u_lane (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lane_i        (lane_i),
      .flush_i       (flush_i),
      .write_i       (write_i),
      .row_start_i   (row_start_i),
      .write_slot_i  (write_slot_i),
      .column_i      (column_i),
      .issue_i       (issue_i),
      .group_i       (group_i),
      .right_x_i     ({1'b0, xc_i}),
      .census_count_i(census_count_i),
      .code_left_i   (code_left_i),
      .weight_i      (weight_i),
      .stage_valid_i (stage_valid_i),
      .sum_o         (sum_o)
  );

endmodule
