// Bilinear remap of the cached quads into rectified pixels
//
// The left cache delivers a luma quad and then a chroma quad per pixel, the
// right cache one luma quad. Each quad waits in its own slot until all three
// of a pixel are present, and then the pixel enters the interpolation
// pipeline. The pipeline never stalls, so a pixel is only started while the
// output FIFO has room for it and for every pixel already in flight.
module tmk_remap
  import tmk_pkg::*;
#(
    // Kept for the common unit interface, the remap has no build-time options
    /* verilator lint_off UNUSEDPARAM */
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the outside policy is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    // The upper byte of a luma texel carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_quad_t      quad_left_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           quad_left_valid_i,
    output logic           quad_left_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_quad_t      quad_right_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           quad_right_valid_i,
    output logic           quad_right_ready_o,
    output tmk_rect_px_t   px_o,
    output logic           px_valid_o,
    input  logic           px_ready_i
);

  localparam int unsigned Channels = 4;
  localparam int unsigned Taps = 4;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);

  typedef logic [CountWidth-1:0] count_t;

  logic clear;
  assign clear = frame_start_i || frame_abort_i;

  // Quad slots
  tmk_quad_t luma_q;
  tmk_quad_t chroma_q;
  tmk_quad_t right_q;
  logic      luma_valid_q;
  logic      chroma_valid_q;
  logic      right_valid_q;
  logic      expect_chroma_q;
  count_t    pending_q;

  logic      fire;
  logic      left_take;
  logic      right_take;

  assign fire = luma_valid_q && chroma_valid_q && right_valid_q &&
      (pending_q < count_t'(FifoDepth)) && !clear;

  assign quad_left_ready_o = !frame_abort_i &&
      (expect_chroma_q ? (!chroma_valid_q || fire) : (!luma_valid_q || fire));
  assign quad_right_ready_o = !frame_abort_i && (!right_valid_q || fire);

  assign left_take = quad_left_valid_i && quad_left_ready_o;
  assign right_take = quad_right_valid_i && quad_right_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      luma_valid_q    <= 1'b0;
      chroma_valid_q  <= 1'b0;
      right_valid_q   <= 1'b0;
      expect_chroma_q <= 1'b0;
    end else if (clear) begin
      luma_valid_q    <= 1'b0;
      chroma_valid_q  <= 1'b0;
      right_valid_q   <= 1'b0;
      expect_chroma_q <= 1'b0;
    end else begin
      if (left_take && !expect_chroma_q) begin
        luma_valid_q <= 1'b1;
      end else if (fire) begin
        luma_valid_q <= 1'b0;
      end

      if (left_take && expect_chroma_q) begin
        chroma_valid_q <= 1'b1;
      end else if (fire) begin
        chroma_valid_q <= 1'b0;
      end

      if (right_take) begin
        right_valid_q <= 1'b1;
      end else if (fire) begin
        right_valid_q <= 1'b0;
      end

      if (left_take) begin
        expect_chroma_q <= !expect_chroma_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (left_take && !expect_chroma_q) begin
      luma_q <= quad_left_i;
    end
    if (left_take && expect_chroma_q) begin
      chroma_q <= quad_left_i;
    end
    if (right_take) begin
      right_q <= quad_right_i;
    end
  end

  // Interpolation, channels Y left, U left, V left, Y right
  logic         [Channels-1:0][     Taps-1:0][7:0] texel;
  logic         [Channels-1:0][FracWidth-1:0]      frac_x;
  logic         [Channels-1:0][FracWidth-1:0]      frac_y;
  tmk_rect_px_t                                    interp_px;
  logic                                            interp_valid;

  always_comb begin
    for (int unsigned t = 0; t < Taps; t++) begin
      texel[0][t] = luma_q.texel[t][7:0];
      texel[1][t] = chroma_q.texel[t][7:0];
      texel[2][t] = chroma_q.texel[t][15:8];
      texel[3][t] = right_q.texel[t][7:0];
    end
    frac_x = {right_q.frac_x, chroma_q.frac_x, chroma_q.frac_x, luma_q.frac_x};
    frac_y = {right_q.frac_y, chroma_q.frac_y, chroma_q.frac_y, luma_q.frac_y};
  end

  tmk_remap_interp u_interp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .valid_i    (fire),
      .texel_i    (texel),
      .frac_x_i   (frac_x),
      .frac_y_i   (frac_y),
      .inv_left_i (cfg_i.outside_invalid && luma_q.outside),
      .inv_right_i(cfg_i.outside_invalid && right_q.outside),
      .px_o       (interp_px),
      .valid_o    (interp_valid)
  );

  // Output FIFO
  logic   fifo_valid;
  // The pending count keeps the FIFO from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic   fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  count_t fifo_count;
  logic   pop;

  tmk_fifo #(
      .Depth  (FifoDepth),
      .entry_t(tmk_rect_px_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(clear),
      .push_i (interp_valid),
      .data_i (interp_px),
      .full_o (fifo_full),
      .pop_i  (pop),
      .valid_o(fifo_valid),
      .data_o (px_o),
      .count_o(fifo_count)
  );

  assign pop        = px_valid_o && px_ready_i;
  assign px_valid_o = fifo_valid && !frame_abort_i;

  // Pixels started and not yet taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (clear) begin
      pending_q <= '0;
    end else if (fire && !pop) begin
      pending_q <= pending_q + 1'b1;
    end else if (pop && !fire) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Handshakes hold until ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   px_valid_o && !px_ready_i && !frame_abort_i |=>
                   frame_abort_i || (px_valid_o && $stable(
      px_o
  )))
  else $error("tmk_remap: pixel dropped or changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   quad_left_valid_i && !quad_left_ready_o && !frame_abort_i |=>
                   frame_abort_i || (quad_left_valid_i && $stable(
      quad_left_i
  )))
  else $error("tmk_remap: left quad dropped or changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   quad_right_valid_i && !quad_right_ready_o && !frame_abort_i |=>
                   frame_abort_i || (quad_right_valid_i && $stable(
      quad_right_i
  )))
  else $error("tmk_remap: right quad dropped or changed before ready");

  // Left quads alternate luma and chroma, right quads are luma
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   left_take |-> quad_left_i.chroma == expect_chroma_q)
  else $error("tmk_remap: left quads out of luma and chroma order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) right_take |-> !quad_right_i.chroma)
  else $error("tmk_remap: chroma quad from the right cache");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> !luma_q.chroma && chroma_q.chroma && !right_q.chroma)
  else $error("tmk_remap: pixel joined from the wrong quads");

  // Both left quads of a pixel carry the same outside flag
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> luma_q.outside == chroma_q.outside)
  else $error("tmk_remap: luma and chroma quads disagree on the outside flag");

  // Every pixel started has a FIFO entry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pending_q <= count_t'(FifoDepth)) && (pending_q >= fifo_count))
  else $error("tmk_remap: pending count out of bounds");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_abort_i |-> !px_valid_o)
  else $error("tmk_remap: valid pixel while aborting");
`endif

endmodule
