// Output plane packer and burst former
//
// Pixels are packed into 128-bit beats and queued, and the burst former walks
// the plane row by row. A burst ends at 16 beats, at the row end or at a 4 KB
// boundary. Taking a burst claims its beats, so an abort can drop the
// unclaimed tail of the queue and still send every beat it owes.
module tmk_post_plane
  import tmk_pkg::*;
#(
    parameter int unsigned PixelBytes = 2,
    parameter int unsigned QueueDepth = 32
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      drop_i,
    input  addr_t                     base_i,
    input  addr_t                     stride_i,
    input  coord_t                    width_i,
    input  coord_t                    height_i,
    // Pixels
    input  logic   [8*PixelBytes-1:0] pixel_i,
    input  logic                      pixel_valid_i,
    output logic                      pixel_ready_o,
    // Next burst
    output logic                      burst_valid_o,
    output addr_t                     burst_addr_o,
    output logic   [   BeatWidth-1:0] burst_len_o,
    input  logic                      burst_take_i,
    output logic                      done_o,
    // Beats of taken bursts
    output logic   [   DataWidth-1:0] beat_o,
    input  logic                      beat_pop_i
);

  localparam int unsigned PixelsPerBeat = DataWidth / (8 * PixelBytes);
  localparam int unsigned LaneIndexWidth = $clog2(PixelsPerBeat);
  localparam int unsigned IndexWidth = $clog2(QueueDepth);
  localparam int unsigned RowBeatWidth = CoordWidth;

  typedef logic [IndexWidth:0] pointer_t;
  typedef logic [RowBeatWidth-1:0] row_beat_t;

  // Beat packing
  logic [PixelsPerBeat-1:0][8*PixelBytes-1:0] beat_q;
  logic [LaneIndexWidth-1:0] lane_q;
  logic pixel_take;
  logic beat_push;

  pointer_t write_q;
  pointer_t read_q;
  pointer_t claim_q;
  logic [QueueDepth-1:0][DataWidth-1:0] queue_q;
  logic queue_full;

  assign queue_full = (write_q - read_q) == pointer_t'(QueueDepth);
  assign pixel_ready_o = !queue_full;
  assign pixel_take = pixel_valid_i && pixel_ready_o;
  assign beat_push = pixel_take && (lane_q == LaneIndexWidth'(PixelsPerBeat - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else if (start_i || drop_i) begin
      lane_q <= '0;
    end else if (pixel_take) begin
      lane_q <= lane_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pixel_take) begin
      beat_q[lane_q] <= pixel_i;
    end
  end

  // Beat queue, claimed beats stay through an abort
  logic [DataWidth-1:0] beat_in;

  always_comb begin
    beat_in = beat_q;
    beat_in[(PixelsPerBeat-1)*8*PixelBytes+:8*PixelBytes] = pixel_i;
  end

  always_ff @(posedge clk_i) begin
    if (beat_push) begin
      queue_q[write_q[IndexWidth-1:0]] <= beat_in;
    end
  end

  assign beat_o = queue_q[read_q[IndexWidth-1:0]];

  // Burst walk
  addr_t row_base_q;
  addr_t addr_q;
  row_beat_t beat_index_q;
  coord_t row_q;
  logic done_q;
  row_beat_t row_beats;
  row_beat_t row_left;
  logic [4:0] burst_beats;
  pointer_t unclaimed;
  logic take;
  logic row_end;

  assign row_beats     = (PixelBytes == 2) ? row_beat_t'(width_i >> 3) : row_beat_t'(width_i >> 4);
  assign row_left      = row_beats - beat_index_q;
  assign unclaimed     = write_q - claim_q;

  assign burst_beats   = tmk_burst_beats(addr_q[11:4], coord_t'(row_left));

  assign burst_valid_o = !done_q && !drop_i && (unclaimed >= pointer_t'(burst_beats));
  assign burst_addr_o  = addr_q;
  assign burst_len_o   = BeatWidth'(burst_beats - 1'b1);
  assign take          = burst_take_i && burst_valid_o;
  assign row_end       = row_left == row_beat_t'(burst_beats);
  assign done_o        = done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= '0;
      read_q       <= '0;
      claim_q      <= '0;
      row_base_q   <= '0;
      addr_q       <= '0;
      beat_index_q <= '0;
      row_q        <= '0;
      done_q       <= 1'b1;
    end else if (start_i) begin
      write_q      <= '0;
      read_q       <= '0;
      claim_q      <= '0;
      row_base_q   <= base_i;
      addr_q       <= base_i;
      beat_index_q <= '0;
      row_q        <= '0;
      done_q       <= 1'b0;
    end else begin
      if (drop_i) begin
        write_q <= claim_q;
      end else if (beat_push) begin
        write_q <= write_q + 1'b1;
      end
      if (beat_pop_i) begin
        read_q <= read_q + 1'b1;
      end
      if (take) begin
        claim_q <= claim_q + pointer_t'(burst_beats);
        if (row_end) begin
          row_base_q   <= row_base_q + stride_i;
          addr_q       <= row_base_q + stride_i;
          beat_index_q <= '0;
          row_q        <= row_q + 1'b1;
          done_q       <= row_q == height_i - 1'b1;
        end else begin
          addr_q       <= addr_q + addr_t'({burst_beats, 4'b0000});
          beat_index_q <= beat_index_q + row_beat_t'(burst_beats);
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_q - read_q) <= pointer_t'(QueueDepth))
  else $error("tmk_post_plane: beat queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_pop_i |-> claim_q != read_q)
  else $error("tmk_post_plane: beat sent before its burst was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_q - claim_q) <= (write_q - read_q))
  else $error("tmk_post_plane: claim pointer beyond the queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> burst_beats != '0 && addr_q[3:0] == '0 &&
      (addr_q[11:4] + 9'(burst_beats)) <= 9'd256)
  else $error("tmk_post_plane: burst crosses a 4 KB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> row_beat_t'(burst_beats) <= row_left)
  else $error("tmk_post_plane: burst beyond the row end");

  logic [AddrWidth+BeatWidth-1:0] burst_offer;

  assign burst_offer = {burst_addr_o, burst_len_o};

  assert property (@(posedge clk_i) disable iff (!rst_ni || start_i || drop_i)
      burst_valid_o && !burst_take_i |=> burst_valid_o && $stable(
      burst_offer
  ))
  else $error("tmk_post_plane: offered burst withdrawn");
`endif

endmodule
