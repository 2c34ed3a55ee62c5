// Miter of tmk_post_write against its frame-end fault (either plane done
// instead of both), with the two plane packers of tmk_post
module tmk_post_write_equiv
  import tmk_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          frame_start_i,
    input logic                          frame_abort_i,
    input coord_t                        width_i,
    input coord_t                        height_i,
    input addr_t      [  PlaneCount-1:0] base_i,
    input addr_t      [  PlaneCount-1:0] stride_i,
    input logic       [OutDispWidth-1:0] pixel_disp_i,
    input logic       [   ConfWidth-1:0] pixel_conf_i,
    input logic                          pixel_valid_i,
    input logic                          axi_aw_ready_i,
    input logic                          axi_w_ready_i,
    input tmk_axi_b_t                    axi_b_i,
    input logic                          axi_b_valid_i
);

  typedef struct packed {
    logic                  flush;
    logic                  pixel_ready;
    logic                  plane_valid;
    logic [PlaneCount-1:0] burst_take;
    logic [PlaneCount-1:0] beat_pop;
    tmk_axi_aw_t           aw;
    logic                  aw_valid;
    tmk_axi_w_t            w;
    logic                  w_valid;
    logic                  b_ready;
    logic                  frame_done;
    logic                  idle;
    tmk_err_t              err;
    logic                  burst;
    logic                  invalid_pixel;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  // Shadow configuration
  coord_t   width_q;
  coord_t   height_q;
  coord_t   width;
  coord_t   height;

  always_ff @(posedge clk_i) begin
    if (frame_start_i) begin
      width_q  <= width_i;
      height_q <= height_i;
    end
  end

  assign width  = frame_start_i ? width_i : width_q;
  assign height = frame_start_i ? height_i : height_q;

  // Plane packers, driven by the original. The mutant drives the same values
  // on every packer input, which the output check below proves, so one pair
  // serves both copies.
  logic [PlaneCount-1:0] plane_ready;
  logic [PlaneCount-1:0] burst_valid;
  addr_t [PlaneCount-1:0] burst_addr;
  logic [PlaneCount-1:0][BeatWidth-1:0] burst_len;
  logic [PlaneCount-1:0] plane_done;
  logic [PlaneCount-1:0][DataWidth-1:0] beat;

  tmk_post_plane #(
      .PixelBytes(2)
  ) u_disp_plane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (frame_start_i),
      .drop_i       (frame_abort_i),
      .base_i       (base_i[DispPlane]),
      .stride_i     (stride_i[DispPlane]),
      .width_i      (width),
      .height_i     (height),
      .pixel_i      (pixel_disp_i),
      .pixel_valid_i(original.plane_valid),
      .pixel_ready_o(plane_ready[DispPlane]),
      .burst_valid_o(burst_valid[DispPlane]),
      .burst_addr_o (burst_addr[DispPlane]),
      .burst_len_o  (burst_len[DispPlane]),
      .burst_take_i (original.burst_take[DispPlane]),
      .done_o       (plane_done[DispPlane]),
      .beat_o       (beat[DispPlane]),
      .beat_pop_i   (original.beat_pop[DispPlane])
  );

  tmk_post_plane #(
      .PixelBytes(1)
  ) u_conf_plane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (frame_start_i),
      .drop_i       (frame_abort_i),
      .base_i       (base_i[ConfPlane]),
      .stride_i     (stride_i[ConfPlane]),
      .width_i      (width),
      .height_i     (height),
      .pixel_i      (pixel_conf_i),
      .pixel_valid_i(original.plane_valid),
      .pixel_ready_o(plane_ready[ConfPlane]),
      .burst_valid_o(burst_valid[ConfPlane]),
      .burst_addr_o (burst_addr[ConfPlane]),
      .burst_len_o  (burst_len[ConfPlane]),
      .burst_take_i (original.burst_take[ConfPlane]),
      .done_o       (plane_done[ConfPlane]),
      .beat_o       (beat[ConfPlane]),
      .beat_pop_i   (original.beat_pop[ConfPlane])
  );

  // Both write managers
  tmk_post_write u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (frame_start_i),
      .frame_abort_i  (frame_abort_i),
      .flush_o        (original.flush),
      .pixel_disp_i   (pixel_disp_i),
      .pixel_valid_i  (pixel_valid_i),
      .pixel_ready_o  (original.pixel_ready),
      .plane_ready_i  (plane_ready),
      .plane_valid_o  (original.plane_valid),
      .burst_valid_i  (burst_valid),
      .burst_addr_i   (burst_addr),
      .burst_len_i    (burst_len),
      .burst_take_o   (original.burst_take),
      .plane_done_i   (plane_done),
      .beat_i         (beat),
      .beat_pop_o     (original.beat_pop),
      .axi_aw_o       (original.aw),
      .axi_aw_valid_o (original.aw_valid),
      .axi_aw_ready_i (axi_aw_ready_i),
      .axi_w_o        (original.w),
      .axi_w_valid_o  (original.w_valid),
      .axi_w_ready_i  (axi_w_ready_i),
      .axi_b_i        (axi_b_i),
      .axi_b_valid_i  (axi_b_valid_i),
      .axi_b_ready_o  (original.b_ready),
      .frame_done_o   (original.frame_done),
      .idle_o         (original.idle),
      .err_o          (original.err),
      .burst_o        (original.burst),
      .invalid_pixel_o(original.invalid_pixel)
  );

  tmk_post_write_mutant u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (frame_start_i),
      .frame_abort_i  (frame_abort_i),
      .flush_o        (mutant.flush),
      .pixel_disp_i   (pixel_disp_i),
      .pixel_valid_i  (pixel_valid_i),
      .pixel_ready_o  (mutant.pixel_ready),
      .plane_ready_i  (plane_ready),
      .plane_valid_o  (mutant.plane_valid),
      .burst_valid_i  (burst_valid),
      .burst_addr_i   (burst_addr),
      .burst_len_i    (burst_len),
      .burst_take_o   (mutant.burst_take),
      .plane_done_i   (plane_done),
      .beat_i         (beat),
      .beat_pop_o     (mutant.beat_pop),
      .axi_aw_o       (mutant.aw),
      .axi_aw_valid_o (mutant.aw_valid),
      .axi_aw_ready_i (axi_aw_ready_i),
      .axi_w_o        (mutant.w),
      .axi_w_valid_o  (mutant.w_valid),
      .axi_w_ready_i  (axi_w_ready_i),
      .axi_b_i        (axi_b_i),
      .axi_b_valid_i  (axi_b_valid_i),
      .axi_b_ready_o  (mutant.b_ready),
      .frame_done_o   (mutant.frame_done),
      .idle_o         (mutant.idle),
      .err_o          (mutant.err),
      .burst_o        (mutant.burst),
      .invalid_pixel_o(mutant.invalid_pixel)
  );

  // AW handshakes not yet answered by a B response
  logic [8:0] aw_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 9'(original.aw_valid && axi_aw_ready_i) -
          9'(axi_b_valid_i && original.b_ready);
    end
  end

  // Frame started and neither aborted nor reset since
  logic clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q <= 1'b0;
    end else if (frame_start_i) begin
      clean_q <= 1'b1;
    end else if (frame_abort_i) begin
      clean_q <= 1'b0;
    end
  end

  // Raster position of the next pixel that both packers take
  coord_t x_q;
  logic [CoordWidth:0] y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q <= '0;
      y_q <= '0;
    end else if (frame_start_i) begin
      x_q <= '0;
      y_q <= '0;
    end else if (original.plane_valid) begin
      x_q <= (x_q == width - 1'b1) ? '0 : x_q + 1'b1;
      y_q <= (x_q == width - 1'b1) ? y_q + 1'b1 : y_q;
    end
  end

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // The shadow changes only at a launch, in the cycle of frame start, and only
  // to a set that passed the launch check (width and height multiples of 16
  // from 16 to the maximums). The addresses are left free in every cycle.
  always_comb begin
    if (frame_start_i) begin
      assume (width_i[3:0] == '0);
      assume (width_i >= 16 && width_i <= coord_t'(TmkDefaultCfg.MaxWidth));
      assume (height_i[3:0] == '0);
      assume (height_i >= 16 && height_i <= coord_t'(TmkDefaultCfg.MaxHeight));
    end
  end

  // AXI4 lets the subordinate raise BVALID only after the AW handshake of its
  // burst, in a later cycle. Its rule that B also follows the last W beat is
  // not needed here and not assumed.
  always_comb begin
    if (axi_b_valid_i) begin
      assume (aw_open_q != '0);
    end
  end

  // A beat is popped only once its burst was taken, as each packer asserts
  // ("beat sent before its burst was taken"). Only a frame start with W beats
  // still owed could break this, and a frame is launched only after the one
  // before has ended with nothing outstanding.
  always_comb begin
    if (original.beat_pop[DispPlane]) begin
      assume (u_disp_plane.claim_q != u_disp_plane.read_q);
    end
    if (original.beat_pop[ConfPlane]) begin
      assume (u_conf_plane.claim_q != u_conf_plane.read_q);
    end
  end

  // The AW register and the order queue entries have no reset. Both copies
  // start with the same contents there, as one chip with or without the fault
  // would.
  always_comb begin
    if (first_q) begin
      assume (u_original.aw_addr_q == u_mutant.aw_addr_q);
      assume (u_original.aw_len_q == u_mutant.aw_len_q);
      assume (u_original.u_order.entry_q == u_mutant.u_order.entry_q);
    end
  end

  // Induction invariant of the copies: every register agrees
  always_comb begin
    assert (u_original.aw_valid_q == u_mutant.aw_valid_q);
    assert (u_original.aw_addr_q == u_mutant.aw_addr_q);
    assert (u_original.aw_len_q == u_mutant.aw_len_q);
    assert (u_original.last_plane_q == u_mutant.last_plane_q);
    assert (u_original.outstanding_q == u_mutant.outstanding_q);
    assert (u_original.beat_count_q == u_mutant.beat_count_q);
    assert (u_original.b_ready_q == u_mutant.b_ready_q);
    assert (u_original.active_q == u_mutant.active_q);
    assert (u_original.u_order.entry_q == u_mutant.u_order.entry_q);
    assert (u_original.u_order.write_q == u_mutant.u_order.write_q);
    assert (u_original.u_order.read_q == u_mutant.u_order.read_q);
    assert (u_original.u_order.count_q == u_mutant.u_order.count_q);
  end

  // Induction invariant of the write manager: the order queue within its
  // depth, and the outstanding count equal to the AWs not yet answered and
  // short of its limit while an AW waits
  always_comb begin
    assert (u_original.u_order.count_q <= 4'd8);
    assert (9'(u_original.outstanding_q) == aw_open_q);
    if (u_original.aw_valid_q) begin
      assert (u_original.outstanding_q != '1);
    end
  end

  // Induction invariant of the packers: the pointer order that each packer
  // asserts, then, in a clean frame, the claimed and pushed beats of each
  // plane against the raster position. Beats pushed but not claimed are
  // (y - row) * row_beats + x / pixels_per_beat - beat_index.
  localparam int unsigned SumWidth = 16;

  typedef logic [SumWidth-1:0] sum_t;

  coord_t disp_row_beats;
  coord_t conf_row_beats;
  sum_t   disp_unclaimed;
  sum_t   conf_unclaimed;

  assign disp_row_beats = width >> 3;
  assign conf_row_beats = width >> 4;
  assign disp_unclaimed = sum_t'(y_q - u_disp_plane.row_q) * sum_t'(disp_row_beats) +
      sum_t'(x_q >> 3) - sum_t'(u_disp_plane.beat_index_q);
  assign conf_unclaimed = sum_t'(y_q - u_conf_plane.row_q) * sum_t'(conf_row_beats) +
      sum_t'(x_q >> 4) - sum_t'(u_conf_plane.beat_index_q);

  always_comb begin
    assert ((u_disp_plane.write_q - u_disp_plane.read_q) <= 6'd32);
    assert ((u_disp_plane.write_q - u_disp_plane.claim_q) <=
            (u_disp_plane.write_q - u_disp_plane.read_q));
    assert ((u_conf_plane.write_q - u_conf_plane.read_q) <= 6'd32);
    assert ((u_conf_plane.write_q - u_conf_plane.claim_q) <=
            (u_conf_plane.write_q - u_conf_plane.read_q));
    if (u_original.active_q) begin
      assert (clean_q);
    end
    if (clean_q && !frame_start_i) begin
      assert (width_q[3:0] == '0);
      assert (width_q >= 16 && width_q <= coord_t'(TmkDefaultCfg.MaxWidth));
      assert (height_q >= 16 && height_q <= coord_t'(TmkDefaultCfg.MaxHeight));
      assert (x_q < width_q);
      assert (u_disp_plane.lane_q == x_q[2:0]);
      assert (u_conf_plane.lane_q == x_q[3:0]);
      if (u_disp_plane.done_q) begin
        assert (u_disp_plane.row_q == height_q && u_disp_plane.beat_index_q == '0);
      end else begin
        assert (u_disp_plane.row_q < height_q && u_disp_plane.beat_index_q < disp_row_beats);
      end
      if (u_conf_plane.done_q) begin
        assert (u_conf_plane.row_q == height_q && u_conf_plane.beat_index_q == '0);
      end else begin
        assert (u_conf_plane.row_q < height_q && u_conf_plane.beat_index_q < conf_row_beats);
      end
      assert (y_q >= (CoordWidth + 1)'(u_disp_plane.row_q));
      assert (y_q - (CoordWidth + 1)'(u_disp_plane.row_q) <= 32);
      assert (disp_unclaimed <= 32);
      assert (u_disp_plane.write_q - u_disp_plane.claim_q == 6'(disp_unclaimed));
      assert (y_q >= (CoordWidth + 1)'(u_conf_plane.row_q));
      assert (y_q - (CoordWidth + 1)'(u_conf_plane.row_q) <= 32);
      assert (conf_unclaimed <= 32);
      assert (u_conf_plane.write_q - u_conf_plane.claim_q == 6'(conf_unclaimed));
    end
  end

  // The frame never waits, with nothing owed, on one plane alone
  logic nothing_owed;

  assign nothing_owed = u_original.outstanding_q == '0 && !u_original.aw_valid_q &&
      u_original.u_order.count_q == '0;

  always_comb begin
    if (u_original.active_q && nothing_owed) begin
      assert (plane_done == '0 || plane_done == '1);
    end
  end

  // Outputs, every payload in every cycle
  always_comb begin
    assert (original == mutant);
  end

endmodule
