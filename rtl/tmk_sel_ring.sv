// Right-view running minimum
//
// Position k of the ring holds right pixel x - o - k while left pixel x is
// evaluated, and lane k lowers position k with a strict less-than on the
// normalized cost. The entry at position ndisp - 1 is final after the pixel,
// and at a row end the whole ring is final, so we copy it into a drain buffer
// that empties one entry a cycle while the next row fills the ring. Right
// pixels W - o to W - 1 are reached by no left pixel, so the drain follows
// the ring entries with invalid results for them and every row gives W
// results. The ring works on window indices, and o is added on the way into
// the output FIFO.
module tmk_sel_ring
  import tmk_pkg::*;
#(
    parameter int unsigned Entries   = 128,
    parameter int unsigned FifoDepth = 4
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      flush_i,
    input  coord_t                                                    width_i,
    input  logic           [          DispWidth:0]                    ndisp_i,
    input  logic           [SearchOffsetWidth-1:0]                    offset_i,
    // Last group at the head of the input stage
    input  logic                                                      head_last_i,
    input  coord_t                                                    head_x_i,
    input  logic                                                      head_advance_i,
    output logic                                                      head_ok_o,
    // Normalized group
    input  logic                                                      valid_i,
    input  logic           [       GroupWidth-1:0]                    group_i,
    input  logic                                                      last_i,
    input  logic           [        LaneCount-1:0][NormCostWidth-1:0] cost_i,
    input  logic           [        LaneCount-1:0]                    candidate_i,
    input  coord_t                                                    x_i,
    input  coord_t                                                    y_i,
    input  logic                                                      inv_right_i,
    input  logic                                                      frame_last_i,
    // Final right disparities
    output tmk_right_res_t                                            right_o,
    output logic                                                      right_valid_o,
    input  logic                                                      right_ready_i
);

  localparam int unsigned DrainEntries = Entries - 1;
  localparam int unsigned PositionWidth = $clog2(Entries);
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);

  typedef logic [DispWidth-1:0] disp_t;
  typedef logic [FullDispWidth-1:0] whole_t;
  typedef logic [PositionWidth-1:0] position_t;

  typedef logic [NormCostWidth-1:0] norm_t;

  typedef struct packed {
    norm_t cost;
    disp_t disp;
    logic  inv_right;
  } entry_t;

  typedef struct packed {
    disp_t disp;
    logic  inv_right;
  } drain_entry_t;

  entry_t [Entries-1:0] ring_q;
  entry_t [Entries-1:0] shifted;
  entry_t [Entries-1:0] ring_d;

  // Shift and update
  always_comb begin
    for (int k = 0; k < Entries; k++) begin
      shifted[k] = ring_q[k];
    end
    if (group_i == '0) begin
      for (int k = 1; k < Entries; k++) begin
        shifted[k] = ring_q[k-1];
      end
      shifted[0].cost = cost_i[0];
      shifted[0].disp = '0;
      shifted[0].inv_right = inv_right_i;
    end

    for (int k = 0; k < Entries; k++) begin
      ring_d[k] = shifted[k];
      if (group_i == GroupWidth'(k / LaneCount) && candidate_i[k%LaneCount] &&
          cost_i[k%LaneCount] < shifted[k].cost) begin
        ring_d[k].cost = cost_i[k%LaneCount];
        ring_d[k].disp = disp_t'(k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      ring_q <= ring_d;
    end
  end

  // Final entry of the pixel, right pixel x - first_final once x reaches o + ndisp - 1
  disp_t  dmax;
  coord_t first_final;
  disp_t  final_disp;
  logic   final_inv_right;
  logic   emits_final;
  logic   row_end;

  assign dmax = disp_t'(ndisp_i - 1'b1);
  assign first_final = coord_t'(offset_i) + coord_t'(dmax);
  assign final_disp = ring_d[dmax].disp;
  assign final_inv_right = ring_d[dmax].inv_right;
  assign emits_final = last_i && (x_i >= first_final);
  assign row_end = last_i && (x_i == width_i - 1'b1);

  tmk_right_res_t final_q;
  logic final_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q <= 1'b0;
    end else if (flush_i) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= valid_i && emits_final;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i && emits_final) begin
      final_q.disp       <= whole_t'(final_disp);
      final_q.inv_right  <= final_inv_right;
      final_q.x          <= x_i - first_final;
      final_q.y          <= y_i;
      final_q.frame_last <= 1'b0;
    end
  end

  // Row-end drain in raster order: the ring entries of right pixels up to
  // W - o - 1, from position count - 1 down to 0, then the unreached ones
  drain_entry_t [DrainEntries-1:0] drain_q;
  logic drain_active_q;
  logic drain_ring_q;
  position_t drain_position_q;
  coord_t drain_x_q;
  coord_t drain_y_q;
  logic drain_frame_last_q;
  logic drain_push;
  logic drain_unreached;
  tmk_right_res_t drain_res;
  logic [CoordWidth:0] reached;
  logic drain_ring_first;
  position_t drain_first;
  coord_t drain_x_first;

  // Right pixels of the row that some left pixel reaches, W - o
  assign reached = {1'b0, width_i} - (CoordWidth + 1)'(offset_i);
  assign drain_ring_first = !reached[CoordWidth] && reached != '0;

  // A row that reaches fewer than ndisp right pixels drains them all
  assign drain_first = (reached[CoordWidth-1:0] < coord_t'(ndisp_i)) ?
      position_t'(reached[CoordWidth-1:0] - 1'b1) : position_t'(dmax - 1'b1);
  assign drain_x_first = (width_i > first_final) ? width_i - first_final : '0;

  always_ff @(posedge clk_i) begin
    if (valid_i && row_end) begin
      for (int k = 0; k < DrainEntries; k++) begin
        drain_q[k].disp <= ring_d[k].disp;
        drain_q[k].inv_right <= ring_d[k].inv_right;
      end
      drain_y_q <= y_i;
      drain_frame_last_q <= frame_last_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q   <= 1'b0;
      drain_ring_q     <= 1'b0;
      drain_position_q <= '0;
      drain_x_q        <= '0;
    end else if (flush_i) begin
      drain_active_q   <= 1'b0;
      drain_ring_q     <= 1'b0;
      drain_position_q <= '0;
      drain_x_q        <= '0;
    end else if (valid_i && row_end) begin
      drain_active_q   <= 1'b1;
      drain_ring_q     <= drain_ring_first;
      drain_position_q <= drain_ring_first ? drain_first : '0;
      drain_x_q        <= drain_x_first;
    end else if (drain_push) begin
      drain_active_q   <= drain_x_q != width_i - 1'b1;
      drain_ring_q     <= drain_ring_q && drain_position_q != '0;
      drain_position_q <= drain_position_q - position_t'(drain_ring_q && drain_position_q != '0);
      drain_x_q        <= drain_x_q + 1'b1;
    end
  end

  assign drain_unreached = drain_active_q && !drain_ring_q;

  always_comb begin
    drain_res.disp = drain_unreached ? '0 : whole_t'(drain_q[drain_position_q].disp);
    drain_res.inv_right = drain_unreached || drain_q[drain_position_q].inv_right;
    drain_res.x = drain_x_q;
    drain_res.y = drain_y_q;
    drain_res.frame_last = drain_frame_last_q && (drain_x_q == width_i - 1'b1);
  end

  // Output FIFO, the pixel's own final first
  logic fifo_full;
  logic [CountWidth-1:0] fifo_count;

  assign drain_push = drain_active_q && !final_valid_q && !fifo_full;

  tmk_right_res_t push_res;

  always_comb begin
    push_res = final_valid_q ? final_q : drain_res;
    push_res.disp = push_res.disp + whole_t'(offset_i);
  end

  tmk_fifo #(
      .Depth  (FifoDepth),
      .entry_t(tmk_right_res_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (final_valid_q || drain_push),
      .data_i (push_res),
      .full_o (fifo_full),
      .pop_i  (right_valid_o && right_ready_i),
      .valid_o(right_valid_o),
      .data_o (right_o),
      .count_o(fifo_count)
  );

  // Room for the finals on their way, and the next row waits for the drain
  logic head_emits;
  logic head_row_end;
  logic [CountWidth-1:0] in_flight_q;
  logic row_end_pending_q;
  logic drain_done;

  assign head_emits = head_last_i && (head_x_i >= first_final);
  assign head_row_end = head_last_i && (head_x_i == width_i - 1'b1);
  assign drain_done = drain_push && (drain_x_q == width_i - 1'b1);
  assign head_ok_o = !(head_emits || head_row_end) ||
      (!row_end_pending_q && ((fifo_count + in_flight_q) < CountWidth'(FifoDepth)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q       <= '0;
      row_end_pending_q <= 1'b0;
    end else if (flush_i) begin
      in_flight_q       <= '0;
      row_end_pending_q <= 1'b0;
    end else begin
      in_flight_q <= in_flight_q + CountWidth'(head_advance_i && head_emits) -
          CountWidth'(final_valid_q);
      if (head_advance_i && head_row_end) begin
        row_end_pending_q <= 1'b1;
      end else if (drain_done) begin
        row_end_pending_q <= 1'b0;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && row_end |-> !drain_active_q)
  else $error("tmk_sel_ring: row end while the previous row drains");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid_q |-> !fifo_full || (right_valid_o && right_ready_i))
  else $error("tmk_sel_ring: no room for a final right disparity");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && emits_final |-> !drain_active_q)
  else $error("tmk_sel_ring: final right disparity during a drain");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fifo_count + in_flight_q) <= CountWidth'(FifoDepth) && !(final_valid_q && in_flight_q == '0))
  else $error("tmk_sel_ring: finals in flight beyond the reserved room");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_advance_i && head_row_end |-> !row_end_pending_q)
  else $error("tmk_sel_ring: second row end before the drain");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_active_q |-> drain_position_q < position_t'(DrainEntries))
  else $error("tmk_sel_ring: drain position beyond the buffer");

  // First unreached right pixel of a row, max(W - o, 0)
  coord_t unreached_first;

  assign unreached_first = reached[CoordWidth] ? '0 : reached[CoordWidth-1:0];

  // Ring entries and unreached pixels meet at W - o in the drain
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_active_q && drain_ring_q |->
      {1'b0, drain_x_q} + (CoordWidth + 1)'(drain_position_q) + 1'b1 == reached)
  else
    $error(
        "tmk_sel_ring: drained ring entry %0d does not hold right pixel %0d",
        drain_position_q,
        drain_x_q
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_unreached |-> drain_x_q >= unreached_first)
  else $error("tmk_sel_ring: right pixel %0d below W - o drained as unreached", drain_x_q);

  // Every row gives W right results in raster order, invalid exactly from W - o on
  coord_t expect_x_q;
  coord_t expect_y_q;
  logic   push;

  assign push = final_valid_q || drain_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_x_q <= '0;
      expect_y_q <= '0;
    end else if (flush_i) begin
      expect_x_q <= '0;
      expect_y_q <= '0;
    end else if (push && push_res.x == width_i - 1'b1) begin
      expect_x_q <= '0;
      expect_y_q <= push_res.y + 1'b1;
    end else if (push) begin
      expect_x_q <= push_res.x + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> push_res.x == expect_x_q && push_res.y == expect_y_q)
  else
    $error(
        "tmk_sel_ring: right result (%0d, %0d) where (%0d, %0d) was due",
        push_res.x,
        push_res.y,
        expect_x_q,
        expect_y_q
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && push_res.frame_last |-> push_res.x == width_i - 1'b1)
  else $error("tmk_sel_ring: frame end before the end of a row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && final_valid_q |-> push_res.x < unreached_first)
  else $error("tmk_sel_ring: final right result for right pixel %0d at or past W - o", push_res.x);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && !final_valid_q |-> drain_ring_q == (push_res.x < unreached_first))
  else $error("tmk_sel_ring: right pixel %0d drained in the wrong part", push_res.x);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> push_res.disp >= whole_t'(offset_i) &&
      (FullDispWidth + 1)'(push_res.disp) <= (FullDispWidth + 1)'(first_final))
  else $error("tmk_sel_ring: right disparity %0d outside the window", push_res.disp);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && push_res.x >= unreached_first |-> push_res.inv_right)
  else $error("tmk_sel_ring: unreached right pixel %0d not invalid", push_res.x);

`endif

endmodule
