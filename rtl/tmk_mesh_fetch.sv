// Node-row fetcher of one camera
//
// Node row r goes to row buffer r mod Buffers. A row is requested once the
// column stage has moved to node row r - Buffers + 1, so the buffer it lands in
// has been released. Every row is split into bursts of at most 16 beats that
// stop at 4 KB boundaries, and each beat is written to its buffer at the beat
// offset carried in the tag. A buffer counts as full once all beats of its row
// have arrived.
module tmk_mesh_fetch
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg,
    parameter logic Camera = 1'b0,
    localparam int unsigned NodeBeats = (Cfg.MaxWidth / 2 + 8 + 15) / 16,
    localparam int unsigned RamAddrWidth = $clog2(Cfg.MeshRowBuffers * NodeBeats),
    localparam int unsigned NodeRowWidth = $clog2(Cfg.MaxHeight / 16 + 2),
    localparam int unsigned Buffers = Cfg.MeshRowBuffers,
    localparam int unsigned BufferWidth = $clog2(Buffers)
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            frame_start_i,
    input  logic                            frame_abort_i,
    input  coord_t                          width_i,
    input  coord_t                          height_i,
    input  addr_t                           base_i,
    input  addr_t                           stride_i,
    input  logic         [NodeRowWidth-1:0] node_row_i,
    output logic         [NodeRowWidth-1:0] rows_started_o,
    output logic         [     Buffers-1:0] buffer_full_o,
    output tmk_rd_req_t                     req_o,
    output logic                            req_valid_o,
    input  logic                            req_ready_i,
    input  tmk_rd_beat_t                    beat_i,
    input  logic                            beat_valid_i,
    output logic                            write_o,
    output logic         [RamAddrWidth-1:0] write_addr_o,
    output logic         [   DataWidth-1:0] write_data_o
);

  // Tag layout: camera, row buffer, burst start in units of four beats. Mesh
  // bases and strides are multiples of 64 bytes, and so are 4 KB boundaries,
  // so every burst of a row starts at a multiple of four beats.
  localparam int unsigned TagCameraBit = RdTagWidth - 1;
  localparam int unsigned TagBufferLsb = RdTagWidth - 3;
  localparam int unsigned TagOffsetWidth = 4;
  localparam int unsigned OffsetWidth = TagOffsetWidth + 2;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [NodeRowWidth-1:0] node_row_t;
  typedef logic [BufferWidth-1:0] buffer_t;

  // Frame geometry
  offset_t   row_beats;
  node_row_t last_row;

  assign row_beats = offset_t'(((CoordWidth + 1)'(width_i >> 1) + (CoordWidth + 1)'(23)) >> 4);
  assign last_row  = node_row_t'(height_i >> 4);

  function automatic buffer_t next_buffer(input buffer_t buffer);
    return (buffer == buffer_t'(Buffers - 1)) ? '0 : buffer + 1'b1;
  endfunction

  // Row and burst state
  logic                         active_q;
  node_row_t                    row_q;
  addr_t                        row_addr_q;
  buffer_t                      fetch_buffer_q;
  logic                         in_row_q;
  buffer_t                      burst_buffer_q;
  addr_t                        burst_addr_q;
  offset_t                      beats_left_q;
  offset_t                      offset_q;
  tmk_rd_req_t                  req_q;
  logic                         req_valid_q;
  offset_t     [   Buffers-1:0] count_q;

  logic                         start_row;
  logic                         load_req;
  logic        [           4:0] burst_beats;
  logic        [NodeRowWidth:0] row_limit;

  assign row_limit = {1'b0, node_row_i} + (NodeRowWidth + 1)'(Buffers - 1);
  assign start_row = active_q && !frame_abort_i && !in_row_q && (row_q <= last_row) &&
      ({1'b0, row_q} <= row_limit);
  assign load_req = in_row_q && !frame_abort_i && (!req_valid_q || req_ready_i);

  // Burst length: the rest of the row, at most 16 beats, up to the 4 KB boundary
  assign burst_beats = tmk_burst_beats(burst_addr_q[11:4], coord_t'(beats_left_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      row_q          <= '0;
      row_addr_q     <= '0;
      fetch_buffer_q <= '0;
      in_row_q       <= 1'b0;
      burst_buffer_q <= '0;
      burst_addr_q   <= '0;
      beats_left_q   <= '0;
      offset_q       <= '0;
      req_q          <= '0;
      req_valid_q    <= 1'b0;
    end else if (frame_abort_i || frame_start_i) begin
      active_q       <= !frame_abort_i;
      row_q          <= '0;
      row_addr_q     <= base_i;
      fetch_buffer_q <= '0;
      in_row_q       <= 1'b0;
      req_valid_q    <= 1'b0;
    end else begin
      // Row start
      if (start_row) begin
        in_row_q       <= 1'b1;
        burst_buffer_q <= fetch_buffer_q;
        burst_addr_q   <= row_addr_q;
        beats_left_q   <= row_beats;
        offset_q       <= '0;
        row_addr_q     <= row_addr_q + stride_i;
        row_q          <= row_q + 1'b1;
        fetch_buffer_q <= next_buffer(fetch_buffer_q);
      end

      // Burst issue
      if (load_req) begin
        req_q.addr <= burst_addr_q;
        req_q.len <= BeatWidth'(burst_beats - 1'b1);
        req_q.tag <= {Camera, burst_buffer_q, 1'b0, offset_q[OffsetWidth-1:2]};
        req_valid_q <= 1'b1;
        burst_addr_q <= burst_addr_q + addr_t'({burst_beats, 4'b0});
        beats_left_q <= beats_left_q - OffsetWidth'(burst_beats);
        offset_q <= offset_q + OffsetWidth'(burst_beats);
        if ({1'b0, beats_left_q} == 7'(burst_beats)) begin
          in_row_q <= 1'b0;
        end
      end else if (req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign req_o          = req_q;
  assign req_valid_o    = req_valid_q && !frame_abort_i;
  assign rows_started_o = row_q;

  // Beats
  logic    beat_take;
  buffer_t beat_buffer;
  offset_t beat_offset;

  assign beat_take = beat_valid_i && active_q && !frame_abort_i;
  assign beat_buffer = beat_i.tag[TagBufferLsb+:BufferWidth];
  assign beat_offset = {beat_i.tag[TagOffsetWidth-1:0], 2'b0} + OffsetWidth'(beat_i.beat);

  // Beats with an error response are counted but not written, because the
  // frame aborts anyway and the count must still complete. Buffer b holds
  // its beats from RAM address b * NodeBeats.
  assign write_o = beat_take && !beat_i.err;
  assign write_addr_o = RamAddrWidth'(beat_buffer) * RamAddrWidth'(NodeBeats) +
      RamAddrWidth'(beat_offset);
  assign write_data_o = beat_i.data;

  // Beat counts per buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (frame_abort_i || frame_start_i) begin
      count_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Buffers; b++) begin
        if (start_row && (fetch_buffer_q == buffer_t'(b))) begin
          count_q[b] <= '0;
        end else if (beat_take && (beat_buffer == buffer_t'(b))) begin
          count_q[b] <= count_q[b] + 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < Buffers; b++) begin : gen_full
    assign buffer_full_o[b] = (count_q[b] == row_beats);
  end

  // Assertions
`ifndef SYNTHESIS
  // Request held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i && !frame_abort_i |=>
                   frame_abort_i || (req_valid_o && $stable(
      req_o
  )))
  else $error("tmk_mesh_fetch: request dropped or changed before ready");

  // Every burst lies inside node rows 0 to H/16, from the row address
  // arithmetic of the memory format rather than the row counter
  logic [63:0] burst_offset;
  logic [63:0] mesh_end;

  assign burst_offset = 64'(req_o.addr - base_i) + 64'(req_o.len) * 16 + 16;
  assign mesh_end = 64'(last_row) * 64'(stride_i) + 64'(row_beats) * 16;

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o |-> burst_offset <= mesh_end)
  else $error("tmk_mesh_fetch: fetch beyond the last node row");

  // Counters stay within the frame
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q && !frame_start_i |-> {1'b0, row_q} <= ({1'b0, last_row} + 1'b1))
  else $error("tmk_mesh_fetch: row counter beyond the mesh");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_row_q && !frame_start_i |-> (beats_left_q <= row_beats) &&
                   (offset_q < row_beats))
  else $error("tmk_mesh_fetch: beat counter beyond the node row");

  // Bursts end at the row end or at a multiple of four beats
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_take && beat_i.last |->
                   ((beat_offset + 1'b1) == row_beats) || ((beat_offset[1:0]) == 2'b11))
  else $error("tmk_mesh_fetch: burst ends inside a group of four beats");

  // No burst crosses a 4 KB boundary
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o |-> ({1'b0, req_o.addr[11:4]} + 9'(req_o.len)) < 9'd256)
  else $error("tmk_mesh_fetch: burst crosses a 4 KB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_req |-> (offset_q[1:0] == 2'b0) && (burst_addr_q[3:0] == 4'b0))
  else $error("tmk_mesh_fetch: burst start not aligned to four beats");

  // A full buffer is never written again, and a beat never lands beyond its row
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_take |-> count_q[beat_buffer] < row_beats)
  else $error("tmk_mesh_fetch: beat into a full row buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> beat_offset < row_beats)
  else $error("tmk_mesh_fetch: beat offset beyond the node row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_take |-> !(start_row && (fetch_buffer_q == beat_buffer)))
  else $error("tmk_mesh_fetch: beat into a buffer that restarts");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i |-> beat_i.tag[TagCameraBit] == Camera)
  else $error("tmk_mesh_fetch: beat of the other camera");

  initial begin
    assert (Buffers >= 3 && Buffers <= 4)
    else $fatal(1, "tmk_mesh_fetch: three or four row buffers are supported");
    assert (NodeBeats <= 4 * (2 ** TagOffsetWidth))
    else $fatal(1, "tmk_mesh_fetch: node row too long for the tag");
  end
`endif

endmodule
