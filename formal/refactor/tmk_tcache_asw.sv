// tmk_tcache behind the frame configuration port of release 1.0
module tmk_tcache_asw
  import tmk_pkg::*;
  import tmk_asw_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg,
    parameter logic Right = 1'b0,
    parameter int unsigned FifoDepth = Cfg.LeftFifoDepth
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic         [ReleaseCfgWidth-1:0] cfg_i,
    input  logic                               frame_start_i,
    input  logic                               frame_abort_i,
    input  tmk_sample_t                        sample_i,
    input  logic                               sample_valid_i,
    output logic                               sample_ready_o,
    output tmk_rd_req_t                        rd_req_o,
    output logic                               rd_req_valid_o,
    input  logic                               rd_req_ready_i,
    input  tmk_rd_beat_t                       rd_beat_i,
    input  logic                               rd_beat_valid_i,
    output tmk_quad_t                          quad_o,
    output logic                               quad_valid_o,
    input  logic                               quad_ready_i
);

  if (!LaterFieldsLast) begin : gen_layout_check
    $error("tmk_tcache_asw: the fields after 1.0 are not the last of tmk_frame_cfg_t");
  end

  // SGM fields and search offset at 0
  tmk_frame_cfg_t cfg;
  assign cfg = asw_cfg(cfg_i);

  tmk_tcache #(
      .Cfg      (Cfg),
      .Right    (Right),
      .FifoDepth(FifoDepth)
  ) u_tcache (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .frame_start_i  (frame_start_i),
      .frame_abort_i  (frame_abort_i),
      .sample_i       (sample_i),
      .sample_valid_i (sample_valid_i),
      .sample_ready_o (sample_ready_o),
      .rd_req_o       (rd_req_o),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_beat_i      (rd_beat_i),
      .rd_beat_valid_i(rd_beat_valid_i),
      .quad_o         (quad_o),
      .quad_valid_o   (quad_valid_o),
      .quad_ready_i   (quad_ready_i)
  );

endmodule
