// tmk_sel behind the frame configuration port of release 1.0
module tmk_sel_asw
  import tmk_pkg::*;
  import tmk_asw_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                   [ReleaseCfgWidth-1:0] cfg_i,
    input  logic                                         frame_start_i,
    input  logic                                         frame_abort_i,
    input  tmk_hgroup_t                                  group_i,
    input  logic                                         group_valid_i,
    output logic                                         group_ready_o,
    output tmk_release_left_res_t                        left_o,
    output logic                                         left_valid_o,
    input  logic                                         left_ready_i,
    output tmk_release_right_res_t                       right_o,
    output logic                                         right_valid_o,
    input  logic                                         right_ready_i
);

  if (!LaterFieldsLast) begin : gen_layout_check
    $error("tmk_sel_asw: the fields after 1.0 are not the last of tmk_frame_cfg_t");
  end

  // SGM fields and search offset at 0
  tmk_frame_cfg_t cfg;
  assign cfg = asw_cfg(cfg_i);

  tmk_left_res_t  left;
  tmk_right_res_t right;

  assign left_o  = release_left(left);
  assign right_o = release_right(right);

  tmk_sel #(
      .Cfg(Cfg)
  ) u_sel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .group_i      (group_i),
      .group_valid_i(group_valid_i),
      .group_ready_o(group_ready_o),
      .left_o       (left),
      .left_valid_o (left_valid_o),
      .left_ready_i (left_ready_i),
      .right_o      (right),
      .right_valid_o(right_valid_o),
      .right_ready_i(right_ready_i)
  );

endmodule
