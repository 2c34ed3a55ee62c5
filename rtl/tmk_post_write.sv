// Output write manager
//
// Each output pixel enters the packers of both planes in the same cycle, and
// we alternate AW between the planes when both have a burst ready. A burst is
// offered to AW only once all its beats are queued, so its W beats go out in
// AW order from that cycle. An abort stops new AWs, while every burst already
// raised or issued still sends all its beats and collects its response.
module tmk_post_write
  import tmk_pkg::*;
#(
    parameter type axi_aw_t = tmk_axi_aw_t,
    parameter type axi_w_t  = tmk_axi_w_t,
    parameter type axi_b_t  = tmk_axi_b_t
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       frame_start_i,
    input  logic                                       frame_abort_i,
    // Frame start or abort, for the median
    output logic                                       flush_o,
    // Output pixels
    input  logic     [OutDispWidth-1:0]                pixel_disp_i,
    input  logic                                       pixel_valid_i,
    output logic                                       pixel_ready_o,
    // Plane packers
    input  logic     [  PlaneCount-1:0]                plane_ready_i,
    output logic                                       plane_valid_o,
    input  logic     [  PlaneCount-1:0]                burst_valid_i,
    input  addr_t    [  PlaneCount-1:0]                burst_addr_i,
    input  logic     [  PlaneCount-1:0][BeatWidth-1:0] burst_len_i,
    output logic     [  PlaneCount-1:0]                burst_take_o,
    input  logic     [  PlaneCount-1:0]                plane_done_i,
    input  logic     [  PlaneCount-1:0][DataWidth-1:0] beat_i,
    output logic     [  PlaneCount-1:0]                beat_pop_o,
    // AXI write channels
    output axi_aw_t                                    axi_aw_o,
    output logic                                       axi_aw_valid_o,
    input  logic                                       axi_aw_ready_i,
    output axi_w_t                                     axi_w_o,
    output logic                                       axi_w_valid_o,
    input  logic                                       axi_w_ready_i,
    // Only the response is used, writes carry ID 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_b_t                                     axi_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       axi_b_valid_i,
    output logic                                       axi_b_ready_o,
    // Frame end, status and counter events
    output logic                                       frame_done_o,
    output logic                                       idle_o,
    output tmk_err_t                                   err_o,
    output logic                                       burst_o,
    output logic                                       invalid_pixel_o
);

  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OutstandingWidth = 8;

  typedef struct packed {
    logic                 plane;
    logic [BeatWidth-1:0] len;
  } order_t;

  assign flush_o = frame_start_i || frame_abort_i;

  // Pixels to both packers
  logic pixel_take;

  assign pixel_ready_o = (&plane_ready_i) || frame_abort_i;
  assign pixel_take = pixel_valid_i && (&plane_ready_i) && !frame_abort_i;
  assign plane_valid_o = pixel_take;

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
  assign aw_load = !aw_valid_q && !frame_start_i && (|burst_valid_i) &&
      !order_full && (outstanding_q != '1);
  assign pick = (&burst_valid_i) ? !last_plane_q : burst_valid_i[ConfPlane];
  assign burst_take_o[DispPlane] = aw_load && !pick;
  assign burst_take_o[ConfPlane] = aw_load && pick;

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
      aw_addr_q <= burst_addr_i[pick];
      aw_len_q  <= burst_len_i[pick];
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
  logic [PlaneCount-1:0] beat_pop;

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
  assign order_in = '{plane: pick, len: burst_len_i[pick]};
  assign w_last = beat_count_q == order_head.len;
  assign w_handshake = order_valid && axi_w_ready_i;
  assign beat_pop[DispPlane] = w_handshake && (order_head.plane == 1'(DispPlane));
  assign beat_pop[ConfPlane] = w_handshake && (order_head.plane == 1'(ConfPlane));
  assign beat_pop_o = beat_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (w_handshake) begin
      beat_count_q <= w_last ? '0 : beat_count_q + 1'b1;
    end
  end

  always_comb begin
    axi_w_o      = '0;
    axi_w_o.data = beat_i[order_head.plane];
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
      end else if (active_q && (&plane_done_i) && nothing_owed) begin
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
      invalid_pixel_o <= pixel_take && (pixel_disp_i == DispInvalid);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_aw_valid_o && !axi_aw_ready_i |=> axi_aw_valid_o && $stable(
      axi_aw_o
  ))
  else $error("tmk_post_write: AW changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_w_valid_o && !axi_w_ready_i |=> axi_w_valid_o && $stable(
      axi_w_o
  ))
  else $error("tmk_post_write: W changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_aw_valid_o && !$past(
      axi_aw_valid_o
  ) |-> !$past(
      frame_abort_i
  ))
  else $error("tmk_post_write: new AW during an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_handshake |-> beat_count_q <= order_head.len)
  else $error("tmk_post_write: W beats beyond the AW length");

  // Beats owed by every AW raised, against the W beats sent
  localparam int unsigned OwedWidth = $clog2(OrderDepth * (2 ** BeatWidth) + 1);

  logic [OwedWidth-1:0] beats_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_owed_q <= '0;
    end else begin
      beats_owed_q <= beats_owed_q + (aw_load ? OwedWidth'(burst_len_i[pick]) + 1'b1 : '0) -
          OwedWidth'(w_handshake);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_w_valid_o == (beats_owed_q != '0))
  else $error("tmk_post_write: W beats do not match the AWs raised");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beats_owed_q <= OwedWidth'(OrderDepth * (2 ** BeatWidth)))
  else $error("tmk_post_write: more W beats owed than the order queue holds");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_handshake |-> outstanding_q != '0 || aw_handshake)
  else $error("tmk_post_write: B response without an outstanding burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_load |-> burst_valid_i[pick])
  else $error("tmk_post_write: burst taken from a plane without one");

  assert property (@(posedge clk_i) disable iff (!rst_ni) order_count <= ($clog2(
      OrderDepth + 1
  ))'(OrderDepth))
  else $error("tmk_post_write: order queue count beyond its depth");
`endif

endmodule
