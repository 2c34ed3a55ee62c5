// Cut point for the lanes of tmk_vagg: a lane with the ports of release 1.0,
// black-boxed in both designs of tmk_vagg_asw.eqy
module tmk_vagg_lane_box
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

endmodule
