// Temuka-SDE stereo depth engine top level
module tmk_top
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg       = TmkDefaultCfg,
    parameter type      apb_req_t = tmk_apb_req_t,
    parameter type      apb_rsp_t = tmk_apb_rsp_t,
    parameter type      axi_req_t = tmk_axi_req_t,
    parameter type      axi_rsp_t = tmk_axi_rsp_t,
    parameter type      axi_ar_t  = tmk_axi_ar_t,
    parameter type      axi_r_t   = tmk_axi_r_t,
    parameter type      axi_aw_t  = tmk_axi_aw_t,
    parameter type      axi_w_t   = tmk_axi_w_t,
    parameter type      axi_b_t   = tmk_axi_b_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    output logic     irq_o
);

  // Frame control
  tmk_frame_cfg_t                  frame_cfg;
  logic                            frame_start;
  logic                            frame_abort;
  logic                            frame_done;
  logic                            rd_idle;
  logic                            wr_idle;
  tmk_err_t                        rd_err;
  tmk_err_t                        wr_err;
  tmk_count_t                      count;
  logic                            miss_left;
  logic                            miss_right;
  logic                            rd_burst;
  logic                            wr_burst;
  logic                            invalid_pixel;

  // Read clients, and their requests after the skid buffers
  tmk_rd_req_t     [RdClients-1:0] client_req;
  logic            [RdClients-1:0] client_req_valid;
  logic            [RdClients-1:0] client_req_ready;
  tmk_rd_req_t     [RdClients-1:0] rd_req;
  logic            [RdClients-1:0] rd_req_valid;
  logic            [RdClients-1:0] rd_req_ready;
  tmk_rd_beat_t                    rd_beat;
  logic            [RdClients-1:0] rd_beat_valid;

  // Front end streams
  tmk_sample_t                     sample_left;
  logic                            sample_left_valid;
  logic                            sample_left_ready;
  tmk_sample_t                     sample_right;
  logic                            sample_right_valid;
  logic                            sample_right_ready;
  tmk_quad_t                       quad_left;
  logic                            quad_left_valid;
  logic                            quad_left_ready;
  tmk_quad_t                       quad_right;
  logic                            quad_right_valid;
  logic                            quad_right_ready;
  tmk_rect_px_t                    rect_px;
  logic                            rect_px_valid;
  logic                            rect_px_ready;

  // Line buffers and census
  tmk_census_col_t                 census_col;
  logic                            census_col_valid;
  logic                            census_col_ready;
  tmk_agg_word_t                   agg_word;
  logic                            agg_word_valid;
  logic                            agg_word_ready;
  tmk_agg_col_t                    agg_col;
  logic                            agg_col_valid;
  logic                            agg_col_ready;

  // Aggregation and selection streams
  tmk_col_pkt_t                    cwgt_pkt;
  logic                            cwgt_pkt_valid;
  logic                            cwgt_pkt_ready;
  tmk_col_pkt_t                    col_pkt;
  logic                            col_pkt_valid;
  logic                            col_pkt_ready;
  tmk_vgroup_t                     vgroup;
  logic                            vgroup_valid;
  logic                            vgroup_ready;
  tmk_hgroup_t                     hgroup;
  logic                            hgroup_valid;
  logic                            hgroup_ready;
  tmk_hgroup_t                     sgm_group;
  logic                            sgm_group_valid;
  logic                            sgm_group_ready;
  tmk_left_res_t                   left_res;
  logic                            left_res_valid;
  logic                            left_res_ready;
  tmk_right_res_t                  right_res;
  logic                            right_res_valid;
  logic                            right_res_ready;

  // AXI channels
  axi_ar_t                         axi_ar;
  axi_aw_t                         axi_aw;
  axi_w_t                          axi_w;

  assign axi_req_o.ar        = axi_ar;
  assign axi_req_o.aw        = axi_aw;
  assign axi_req_o.w         = axi_w;

  assign count.rd_burst      = rd_burst;
  assign count.wr_burst      = wr_burst;
  assign count.miss_left     = miss_left;
  assign count.miss_right    = miss_right;
  assign count.invalid_pixel = invalid_pixel;

  tmk_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .cfg_o        (frame_cfg),
      .frame_start_o(frame_start),
      .frame_abort_o(frame_abort),
      .frame_done_i (frame_done),
      .rd_idle_i    (rd_idle),
      .wr_idle_i    (wr_idle),
      .rd_err_i     (rd_err),
      .wr_err_i     (wr_err),
      .count_i      (count),
      .irq_o        (irq_o)
  );

  // Read request skid buffers and line counts
  tmk_top_read_skid u_read_skid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_abort_i(frame_abort),
      .req_i        (client_req),
      .req_valid_i  (client_req_valid),
      .req_ready_o  (client_req_ready),
      .req_o        (rd_req),
      .req_valid_o  (rd_req_valid),
      .req_ready_i  (rd_req_ready),
      .miss_left_o  (miss_left),
      .miss_right_o (miss_right)
  );

  tmk_rd #(
      .Cfg     (Cfg),
      .axi_ar_t(axi_ar_t),
      .axi_r_t (axi_r_t)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_abort_i (frame_abort),
      .req_i         (rd_req),
      .req_valid_i   (rd_req_valid),
      .req_ready_o   (rd_req_ready),
      .beat_o        (rd_beat),
      .beat_valid_o  (rd_beat_valid),
      .axi_ar_o      (axi_ar),
      .axi_ar_valid_o(axi_req_o.ar_valid),
      .axi_ar_ready_i(axi_rsp_i.ar_ready),
      .axi_r_i       (axi_rsp_i.r),
      .axi_r_valid_i (axi_rsp_i.r_valid),
      .axi_r_ready_o (axi_req_o.r_ready),
      .idle_o        (rd_idle),
      .err_o         (rd_err),
      .burst_o       (rd_burst)
  );

  tmk_mesh #(
      .Cfg(Cfg)
  ) u_mesh (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (frame_cfg),
      .frame_start_i       (frame_start),
      .frame_abort_i       (frame_abort),
      .rd_req_o            (client_req[RdClientMesh]),
      .rd_req_valid_o      (client_req_valid[RdClientMesh]),
      .rd_req_ready_i      (client_req_ready[RdClientMesh]),
      .rd_beat_i           (rd_beat),
      .rd_beat_valid_i     (rd_beat_valid[RdClientMesh]),
      .sample_left_o       (sample_left),
      .sample_left_valid_o (sample_left_valid),
      .sample_left_ready_i (sample_left_ready),
      .sample_right_o      (sample_right),
      .sample_right_valid_o(sample_right_valid),
      .sample_right_ready_i(sample_right_ready)
  );

  tmk_tcache #(
      .Cfg      (Cfg),
      .Right    (1'b0),
      .FifoDepth(Cfg.LeftFifoDepth)
  ) u_tcache_left (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (frame_cfg),
      .frame_start_i  (frame_start),
      .frame_abort_i  (frame_abort),
      .sample_i       (sample_left),
      .sample_valid_i (sample_left_valid),
      .sample_ready_o (sample_left_ready),
      .rd_req_o       (client_req[RdClientLeft]),
      .rd_req_valid_o (client_req_valid[RdClientLeft]),
      .rd_req_ready_i (client_req_ready[RdClientLeft]),
      .rd_beat_i      (rd_beat),
      .rd_beat_valid_i(rd_beat_valid[RdClientLeft]),
      .quad_o         (quad_left),
      .quad_valid_o   (quad_left_valid),
      .quad_ready_i   (quad_left_ready)
  );

  tmk_tcache #(
      .Cfg      (Cfg),
      .Right    (1'b1),
      .FifoDepth(Cfg.RightFifoDepth)
  ) u_tcache_right (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (frame_cfg),
      .frame_start_i  (frame_start),
      .frame_abort_i  (frame_abort),
      .sample_i       (sample_right),
      .sample_valid_i (sample_right_valid),
      .sample_ready_o (sample_right_ready),
      .rd_req_o       (client_req[RdClientRight]),
      .rd_req_valid_o (client_req_valid[RdClientRight]),
      .rd_req_ready_i (client_req_ready[RdClientRight]),
      .rd_beat_i      (rd_beat),
      .rd_beat_valid_i(rd_beat_valid[RdClientRight]),
      .quad_o         (quad_right),
      .quad_valid_o   (quad_right_valid),
      .quad_ready_i   (quad_right_ready)
  );

  tmk_remap #(
      .Cfg(Cfg)
  ) u_remap (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (frame_cfg),
      .frame_start_i     (frame_start),
      .frame_abort_i     (frame_abort),
      .quad_left_i       (quad_left),
      .quad_left_valid_i (quad_left_valid),
      .quad_left_ready_o (quad_left_ready),
      .quad_right_i      (quad_right),
      .quad_right_valid_i(quad_right_valid),
      .quad_right_ready_o(quad_right_ready),
      .px_o              (rect_px),
      .px_valid_o        (rect_px_valid),
      .px_ready_i        (rect_px_ready)
  );

  tmk_lbuf #(
      .Cfg(Cfg)
  ) u_lbuf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (frame_cfg),
      .frame_start_i     (frame_start),
      .frame_abort_i     (frame_abort),
      .px_i              (rect_px),
      .px_valid_i        (rect_px_valid),
      .px_ready_o        (rect_px_ready),
      .census_col_o      (census_col),
      .census_col_valid_o(census_col_valid),
      .census_col_ready_i(census_col_ready),
      .agg_word_i        (agg_word),
      .agg_word_valid_i  (agg_word_valid),
      .agg_word_ready_o  (agg_word_ready),
      .agg_col_o         (agg_col),
      .agg_col_valid_o   (agg_col_valid),
      .agg_col_ready_i   (agg_col_ready)
  );

  tmk_cwgt #(
      .Cfg(Cfg)
  ) u_cwgt (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (frame_cfg),
      .frame_start_i     (frame_start),
      .frame_abort_i     (frame_abort),
      .census_col_i      (census_col),
      .census_col_valid_i(census_col_valid),
      .census_col_ready_o(census_col_ready),
      .agg_word_o        (agg_word),
      .agg_word_valid_o  (agg_word_valid),
      .agg_word_ready_i  (agg_word_ready),
      .agg_col_i         (agg_col),
      .agg_col_valid_i   (agg_col_valid),
      .agg_col_ready_o   (agg_col_ready),
      .pkt_o             (cwgt_pkt),
      .pkt_valid_o       (cwgt_pkt_valid),
      .pkt_ready_i       (cwgt_pkt_ready)
  );

  // Column packet skid buffer
  tmk_top_packet_skid u_packet_skid (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .pkt_i        (cwgt_pkt),
      .pkt_valid_i  (cwgt_pkt_valid),
      .pkt_ready_o  (cwgt_pkt_ready),
      .pkt_o        (col_pkt),
      .pkt_valid_o  (col_pkt_valid),
      .pkt_ready_i  (col_pkt_ready)
  );

  tmk_vagg #(
      .Cfg(Cfg)
  ) u_vagg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (frame_cfg),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .pkt_i        (col_pkt),
      .pkt_valid_i  (col_pkt_valid),
      .pkt_ready_o  (col_pkt_ready),
      .group_o      (vgroup),
      .group_valid_o(vgroup_valid),
      .group_ready_i(vgroup_ready)
  );

  tmk_hagg #(
      .Cfg(Cfg)
  ) u_hagg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (frame_cfg),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .group_i      (vgroup),
      .group_valid_i(vgroup_valid),
      .group_ready_o(vgroup_ready),
      .group_o      (hgroup),
      .group_valid_o(hgroup_valid),
      .group_ready_i(hgroup_ready)
  );

  tmk_sgm #(
      .Cfg(Cfg)
  ) u_sgm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (frame_cfg),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .group_i      (hgroup),
      .group_valid_i(hgroup_valid),
      .group_ready_o(hgroup_ready),
      .group_o      (sgm_group),
      .group_valid_o(sgm_group_valid),
      .group_ready_i(sgm_group_ready)
  );

  tmk_sel #(
      .Cfg(Cfg)
  ) u_sel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (frame_cfg),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .group_i      (sgm_group),
      .group_valid_i(sgm_group_valid),
      .group_ready_o(sgm_group_ready),
      .left_o       (left_res),
      .left_valid_o (left_res_valid),
      .left_ready_i (left_res_ready),
      .right_o      (right_res),
      .right_valid_o(right_res_valid),
      .right_ready_i(right_res_ready)
  );

  tmk_post #(
      .Cfg     (Cfg),
      .axi_aw_t(axi_aw_t),
      .axi_w_t (axi_w_t),
      .axi_b_t (axi_b_t)
  ) u_post (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (frame_cfg),
      .frame_start_i  (frame_start),
      .frame_abort_i  (frame_abort),
      .left_i         (left_res),
      .left_valid_i   (left_res_valid),
      .left_ready_o   (left_res_ready),
      .right_i        (right_res),
      .right_valid_i  (right_res_valid),
      .right_ready_o  (right_res_ready),
      .axi_aw_o       (axi_aw),
      .axi_aw_valid_o (axi_req_o.aw_valid),
      .axi_aw_ready_i (axi_rsp_i.aw_ready),
      .axi_w_o        (axi_w),
      .axi_w_valid_o  (axi_req_o.w_valid),
      .axi_w_ready_i  (axi_rsp_i.w_ready),
      .axi_b_i        (axi_rsp_i.b),
      .axi_b_valid_i  (axi_rsp_i.b_valid),
      .axi_b_ready_o  (axi_req_o.b_ready),
      .frame_done_o   (frame_done),
      .idle_o         (wr_idle),
      .err_o          (wr_err),
      .burst_o        (wr_burst),
      .invalid_pixel_o(invalid_pixel)
  );

  // Assertions
`ifndef SYNTHESIS
  // The read skids and tmk_rd keep their contents across a frame start. A read
  // of the old frame still queued there would be issued in the new frame, and
  // its beats would land in the new frame's row buffers and cache lines.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frame_start && !frame_abort |-> client_req_valid == '0)
  else $error("tmk_top: read request held into a frame start");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frame_start && !frame_abort |-> rd_req_valid == '0 && (&client_req_ready))
  else $error("tmk_top: read request left in a skid buffer at a frame start");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start |-> rd_idle)
  else $error("tmk_top: read outstanding at a frame start");

  // Every read feeds a pixel, so none is requested after the last write
  // response or an abort. This also catches a stale read that would be issued
  // and returned between two frames.
  logic between_frames_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      between_frames_q <= 1'b1;
    end else if (frame_start) begin
      between_frames_q <= 1'b0;
    end else if (frame_done || frame_abort) begin
      between_frames_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    between_frames_q && !frame_abort |-> client_req_valid == '0 && rd_req_valid == '0)
  else $error("tmk_top: read request between frames");

  // A burst decided in the cycle of an abort shows its AW one cycle later, so
  // the write side is checked from the second cycle between frames on
  logic settled_q;
  logic aw_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q    <= 1'b1;
      aw_waiting_q <= 1'b0;
    end else begin
      settled_q    <= between_frames_q;
      aw_waiting_q <= axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    between_frames_q && settled_q && axi_req_o.aw_valid |-> aw_waiting_q)
  else $error("tmk_top: new write burst between frames");
`endif

endmodule
