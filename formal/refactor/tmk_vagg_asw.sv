// tmk_vagg in ASW mode behind the frame configuration port of release 1.0
module tmk_vagg_asw
  import tmk_pkg::*;
  import tmk_asw_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic         [ReleaseCfgWidth-1:0] cfg_i,
    input  logic                               frame_start_i,
    input  logic                               frame_abort_i,
    input  tmk_col_pkt_t                       pkt_i,
    input  logic                               pkt_valid_i,
    output logic                               pkt_ready_o,
    output tmk_vgroup_t                        group_o,
    output logic                               group_valid_o,
    input  logic                               group_ready_i
);

  if (!LaterFieldsLast) begin : gen_layout_check
    $error("tmk_vagg_asw: the fields after 1.0 are not the last of tmk_frame_cfg_t");
  end

  // SGM fields and search offset at 0
  tmk_frame_cfg_t cfg;
  assign cfg = asw_cfg(cfg_i);

  tmk_vagg #(
      .Cfg(Cfg)
  ) u_vagg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .pkt_i        (pkt_i),
      .pkt_valid_i  (pkt_valid_i),
      .pkt_ready_o  (pkt_ready_o),
      .group_o      (group_o),
      .group_valid_o(group_valid_o),
      .group_ready_i(group_ready_i)
  );

endmodule
