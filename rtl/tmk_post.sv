// Post-processing and output write manager
//
// Left results pass the left-right check and the 3x3 median, and each output
// pixel goes to the packers of both planes. A burst is offered to AW only once
// all its beats are queued, so its W beats go out in AW order from that cycle.
// An abort stops new AWs, while every burst already raised or issued still
// sends all its beats.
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
    // Only the response is used, writes carry ID 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_b_t         axi_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           axi_b_valid_i,
    output logic           axi_b_ready_o,
    output logic           frame_done_o,
    output logic           idle_o,
    output tmk_err_t       err_o,
    output logic           burst_o,
    output logic           invalid_pixel_o
);

  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OutstandingWidth = 8;
  localparam int unsigned PlaneCount = 2;
  localparam int unsigned DispPlane = 0;
  localparam int unsigned ConfPlane = 1;

  typedef struct packed {
    logic                 plane;
    logic [BeatWidth-1:0] len;
  } order_t;

  logic flush;
  assign flush = frame_start_i || frame_abort_i;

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

  assign out_ready  = (&pixel_ready) || frame_abort_i;
  assign pixel_take = out_valid && (&pixel_ready) && !frame_abort_i;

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

  // AW, alternating between the planes when both have a burst ready
  logic aw_valid_q;
  addr_t aw_addr_q;
  logic [BeatWidth-1:0] aw_len_q;
  logic last_plane_q;
  logic aw_load;
  logic pick;
  logic aw_handshake;
  logic order_full;
  logic [OutstandingWidth-1:0] outstanding_q;

  assign aw_handshake = aw_valid_q && axi_aw_ready_i;
  assign aw_load = !aw_valid_q && !frame_start_i && (|burst_valid) &&
      !order_full && (outstanding_q != '1);
  assign pick = (&burst_valid) ? !last_plane_q : burst_valid[ConfPlane];
  assign burst_take[DispPlane] = aw_load && !pick;
  assign burst_take[ConfPlane] = aw_load && pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q   <= 1'b0;
      last_plane_q <= 1'b1;
    end else if (aw_load) begin
      aw_valid_q   <= 1'b1;
      last_plane_q <= pick;
    end else if (aw_handshake) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_addr_q <= burst_addr[pick];
      aw_len_q  <= burst_len[pick];
    end
  end

  always_comb begin
    axi_aw_o        = '0;
    axi_aw_o.id     = '0;
    axi_aw_o.addr   = aw_addr_q;
    axi_aw_o.len    = 8'(aw_len_q);
    axi_aw_o.size   = AxiSize16;
    axi_aw_o.burst  = AxiBurstIncr;
    axi_aw_o.lock   = 1'b0;
    axi_aw_o.cache  = AxiCacheModifiable;
    axi_aw_o.prot   = '0;
    axi_aw_o.qos    = '0;
    axi_aw_o.region = '0;
  end

  assign axi_aw_valid_o = aw_valid_q;
  assign burst_o = aw_handshake;

  // W beats in AW order
  order_t order_head;
  order_t order_in;
  logic order_valid;
  logic [BeatWidth-1:0] beat_count_q;
  logic w_handshake;
  logic w_last;
  logic [$clog2(OrderDepth+1)-1:0] order_count;

  tmk_fifo #(
      .Depth  (OrderDepth),
      .entry_t(order_t)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (aw_load),
      .data_i (order_in),
      .full_o (order_full),
      .pop_i  (w_handshake && w_last),
      .valid_o(order_valid),
      .data_o (order_head),
      .count_o(order_count)
  );

  // Queued when the AW is loaded, because a subordinate may wait for WVALID
  // before it raises AWREADY
  assign order_in = '{plane: pick, len: burst_len[pick]};
  assign w_last = beat_count_q == order_head.len;
  assign w_handshake = order_valid && axi_w_ready_i;
  assign beat_pop[DispPlane] = w_handshake && (order_head.plane == 1'(DispPlane));
  assign beat_pop[ConfPlane] = w_handshake && (order_head.plane == 1'(ConfPlane));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (w_handshake) begin
      beat_count_q <= w_last ? '0 : beat_count_q + 1'b1;
    end
  end

  always_comb begin
    axi_w_o      = '0;
    axi_w_o.data = beat[order_head.plane];
    axi_w_o.strb = '1;
    axi_w_o.last = w_last;
  end

  assign axi_w_valid_o = order_valid;

  // B responses
  logic b_ready_q;
  logic b_handshake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign axi_b_ready_o = b_ready_q;
  assign b_handshake   = axi_b_valid_i && b_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(aw_handshake) -
          OutstandingWidth'(b_handshake);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (b_handshake) begin
        err_o.wr_slverr <= (axi_b_i.resp == AxiRespSlvErr) || (axi_b_i.resp == AxiRespExOkay);
        err_o.wr_decerr <= axi_b_i.resp == AxiRespDecErr;
      end
    end
  end

  // Frame end and idle
  logic active_q;
  logic nothing_owed;

  assign nothing_owed = (outstanding_q == '0) && !aw_valid_q && !order_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      frame_done_o <= 1'b0;
    end else begin
      frame_done_o <= 1'b0;
      if (frame_start_i) begin
        active_q <= 1'b1;
      end else if (frame_abort_i) begin
        active_q <= 1'b0;
      end else if (active_q && (&plane_done) && nothing_owed) begin
        active_q     <= 1'b0;
        frame_done_o <= 1'b1;
      end
    end
  end

  assign idle_o = nothing_owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      invalid_pixel_o <= 1'b0;
    end else begin
      invalid_pixel_o <= pixel_take && (out_disp == DispInvalid);
    end
  end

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

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_aw_valid_o && !axi_aw_ready_i |=> axi_aw_valid_o && $stable(
      axi_aw_o
  ))
  else $error("tmk_post: AW changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_w_valid_o && !axi_w_ready_i |=> axi_w_valid_o && $stable(
      axi_w_o
  ))
  else $error("tmk_post: W changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_aw_valid_o && !$past(
      axi_aw_valid_o
  ) |-> !$past(
      frame_abort_i
  ))
  else $error("tmk_post: new AW during an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_handshake |-> beat_count_q <= order_head.len)
  else $error("tmk_post: W beats beyond the AW length");

  // Beats owed by every AW raised, against the W beats sent
  localparam int unsigned OwedWidth = $clog2(OrderDepth * (2 ** BeatWidth) + 1);

  logic [OwedWidth-1:0] beats_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_owed_q <= '0;
    end else begin
      beats_owed_q <= beats_owed_q + (aw_load ? OwedWidth'(burst_len[pick]) + 1'b1 : '0) -
          OwedWidth'(w_handshake);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_w_valid_o == (beats_owed_q != '0))
  else $error("tmk_post: W beats do not match the AWs raised");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beats_owed_q <= OwedWidth'(OrderDepth * (2 ** BeatWidth)))
  else $error("tmk_post: more W beats owed than the order queue holds");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_handshake |-> outstanding_q != '0 || aw_handshake)
  else $error("tmk_post: B response without an outstanding burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_load |-> burst_valid[pick])
  else $error("tmk_post: burst taken from a plane without one");

  assert property (@(posedge clk_i) disable iff (!rst_ni) order_count <= ($clog2(
      OrderDepth + 1
  ))'(OrderDepth))
  else $error("tmk_post: order queue count beyond its depth");
`endif

endmodule
