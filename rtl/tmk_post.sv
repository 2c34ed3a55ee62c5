// Post-processing and output write manager
//
// Left results pass the left-right check and the 3x3 median, and each output
// pixel goes to the packers of both planes. The write manager sends the
// planes' bursts on AXI and reports the frame end.
module tmk_post
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg      = TmkDefaultCfg,
    parameter type      axi_aw_t = tmk_axi_aw_t,
    parameter type      axi_w_t  = tmk_axi_w_t,
    parameter type      axi_b_t  = tmk_axi_b_t
) (
    input  logic           clk_i,
    // The assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The unit reads only a few fields of the frame configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    input  tmk_left_res_t  left_i,
    input  logic           left_valid_i,
    output logic           left_ready_o,
    input  tmk_right_res_t right_i,
    input  logic           right_valid_i,
    output logic           right_ready_o,
    output axi_aw_t        axi_aw_o,
    output logic           axi_aw_valid_o,
    input  logic           axi_aw_ready_i,
    output axi_w_t         axi_w_o,
    output logic           axi_w_valid_o,
    input  logic           axi_w_ready_i,
    input  axi_b_t         axi_b_i,
    input  logic           axi_b_valid_i,
    output logic           axi_b_ready_o,
    output logic           frame_done_o,
    output logic           idle_o,
    output tmk_err_t       err_o,
    output logic           burst_o,
    output logic           invalid_pixel_o
);

  // Frame start or abort, from the write manager
  logic flush;

  // Left-right check
  logic [OutDispWidth-1:0] checked_disp;
  logic [ConfWidth-1:0] checked_conf;
  coord_t checked_x;
  coord_t checked_y;
  logic checked_last;
  logic checked_valid;
  logic checked_ready;

  tmk_post_lr #(
      .HistoryDepth(Cfg.HistoryDepth),
      .DelayDepth  (Cfg.HistoryDepth)
  ) u_lr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (frame_start_i),
      .drop_i        (frame_abort_i),
      .width_i       (cfg_i.width),
      .height_i      (cfg_i.height),
      .ndisp_i       (cfg_i.ndisp),
      .offset_i      (cfg_i.search_offset),
      .lr_enable_i   (cfg_i.lr_enable),
      .lr_threshold_i(cfg_i.lr_threshold),
      .left_i        (left_i),
      .left_valid_i  (left_valid_i),
      .left_ready_o  (left_ready_o),
      .right_i       (right_i),
      .right_valid_i (right_valid_i),
      .right_ready_o (right_ready_o),
      .disp_o        (checked_disp),
      .conf_o        (checked_conf),
      .x_o           (checked_x),
      .y_o           (checked_y),
      .last_o        (checked_last),
      .valid_o       (checked_valid),
      .ready_i       (checked_ready)
  );

  // Median
  logic [OutDispWidth-1:0] out_disp;
  logic [ConfWidth-1:0] out_conf;
  coord_t out_x;
  coord_t out_y;
  logic out_last;
  logic out_valid;
  logic out_ready;

  tmk_post_median #(
      .MaxWidth (Cfg.MaxWidth),
      .FifoDepth(6)
  ) u_median (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush),
      .width_i (cfg_i.width),
      .height_i(cfg_i.height),
      .enable_i(cfg_i.median_enable),
      .disp_i  (checked_disp),
      .conf_i  (checked_conf),
      .x_i     (checked_x),
      .y_i     (checked_y),
      .last_i  (checked_last),
      .valid_i (checked_valid),
      .ready_o (checked_ready),
      .disp_o  (out_disp),
      .conf_o  (out_conf),
      .x_o     (out_x),
      .y_o     (out_y),
      .last_o  (out_last),
      .valid_o (out_valid),
      .ready_i (out_ready)
  );

  // Plane packers, a pixel enters both at once
  logic [PlaneCount-1:0] pixel_ready;
  logic pixel_take;
  logic [PlaneCount-1:0] burst_valid;
  addr_t [PlaneCount-1:0] burst_addr;
  logic [PlaneCount-1:0][BeatWidth-1:0] burst_len;
  logic [PlaneCount-1:0] burst_take;
  logic [PlaneCount-1:0] plane_done;
  logic [PlaneCount-1:0][DataWidth-1:0] beat;
  logic [PlaneCount-1:0] beat_pop;

  tmk_post_plane #(
      .PixelBytes(2)
  ) u_disp_plane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (frame_start_i),
      .drop_i       (frame_abort_i),
      .base_i       (cfg_i.disp_base),
      .stride_i     (cfg_i.disp_stride),
      .width_i      (cfg_i.width),
      .height_i     (cfg_i.height),
      .pixel_i      (out_disp),
      .pixel_valid_i(pixel_take),
      .pixel_ready_o(pixel_ready[DispPlane]),
      .burst_valid_o(burst_valid[DispPlane]),
      .burst_addr_o (burst_addr[DispPlane]),
      .burst_len_o  (burst_len[DispPlane]),
      .burst_take_i (burst_take[DispPlane]),
      .done_o       (plane_done[DispPlane]),
      .beat_o       (beat[DispPlane]),
      .beat_pop_i   (beat_pop[DispPlane])
  );

  tmk_post_plane #(
      .PixelBytes(1)
  ) u_conf_plane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (frame_start_i),
      .drop_i       (frame_abort_i),
      .base_i       (cfg_i.conf_base),
      .stride_i     (cfg_i.conf_stride),
      .width_i      (cfg_i.width),
      .height_i     (cfg_i.height),
      .pixel_i      (out_conf),
      .pixel_valid_i(pixel_take),
      .pixel_ready_o(pixel_ready[ConfPlane]),
      .burst_valid_o(burst_valid[ConfPlane]),
      .burst_addr_o (burst_addr[ConfPlane]),
      .burst_len_o  (burst_len[ConfPlane]),
      .burst_take_i (burst_take[ConfPlane]),
      .done_o       (plane_done[ConfPlane]),
      .beat_o       (beat[ConfPlane]),
      .beat_pop_i   (beat_pop[ConfPlane])
  );

  // Write manager
  tmk_post_write #(
      .axi_aw_t(axi_aw_t),
      .axi_w_t (axi_w_t),
      .axi_b_t (axi_b_t)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (frame_start_i),
      .frame_abort_i  (frame_abort_i),
      .flush_o        (flush),
      .pixel_disp_i   (out_disp),
      .pixel_valid_i  (out_valid),
      .pixel_ready_o  (out_ready),
      .plane_ready_i  (pixel_ready),
      .plane_valid_o  (pixel_take),
      .burst_valid_i  (burst_valid),
      .burst_addr_i   (burst_addr),
      .burst_len_i    (burst_len),
      .burst_take_o   (burst_take),
      .plane_done_i   (plane_done),
      .beat_i         (beat),
      .beat_pop_o     (beat_pop),
      .axi_aw_o       (axi_aw_o),
      .axi_aw_valid_o (axi_aw_valid_o),
      .axi_aw_ready_i (axi_aw_ready_i),
      .axi_w_o        (axi_w_o),
      .axi_w_valid_o  (axi_w_valid_o),
      .axi_w_ready_i  (axi_w_ready_i),
      .axi_b_i        (axi_b_i),
      .axi_b_valid_i  (axi_b_valid_i),
      .axi_b_ready_o  (axi_b_ready_o),
      .frame_done_o   (frame_done_o),
      .idle_o         (idle_o),
      .err_o          (err_o),
      .burst_o        (burst_o),
      .invalid_pixel_o(invalid_pixel_o)
  );

  // Assertions
`ifndef SYNTHESIS
  coord_t expect_x_q;
  coord_t expect_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_x_q <= '0;
      expect_y_q <= '0;
    end else if (flush) begin
      expect_x_q <= '0;
      expect_y_q <= '0;
    end else if (pixel_take) begin
      expect_x_q <= (expect_x_q == cfg_i.width - 1'b1) ? '0 : expect_x_q + 1'b1;
      expect_y_q <= (expect_x_q == cfg_i.width - 1'b1) ? expect_y_q + 1'b1 : expect_y_q;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_take |-> out_x == expect_x_q && out_y == expect_y_q &&
      out_last == (out_x == cfg_i.width - 1'b1 && out_y == cfg_i.height - 1'b1))
  else $error("tmk_post: output pixel out of raster order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_take && out_disp == DispInvalid |-> out_conf == '0)
  else $error("tmk_post: confidence of an invalid pixel");

  // 8.4 codes up to 0x0FF0, or the invalid code
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_take |-> out_disp == DispInvalid ||
      out_disp <= OutDispWidth'(16 * (SearchRange - 1)))
  else $error("tmk_post: disparity code out of range");
`endif

endmodule
