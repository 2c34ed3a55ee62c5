// Horizontal node interpolation, taps and samples of one camera
//
// A segment is the 16 pixels between node columns n and n + 1 of one output
// row. With the column values V(n) and V(n+1) the row sum of pixel fx is
// S = (16 - fx) V(n) + fx V(n+1), so it starts at 16 V(n) and grows by
// V(n+1) - V(n) per pixel. The rounding constant 128 is folded into the start
// value, and the source position is S >> 8. Each pixel yields a luma sample
// and, with Chroma set, a chroma sample, sent in that order.
module tmk_mesh_pixel
  import tmk_pkg::*;
#(
    parameter logic Chroma = 1'b1,
    localparam int unsigned NodeWidth = 32,
    localparam int unsigned ColumnWidth = NodeWidth + 4
) (
    input  logic                               clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               frame_start_i,
    input  logic                               frame_abort_i,
    input  coord_t                             width_i,
    input  coord_t                             height_i,
    input  logic        [1:0][ColumnWidth-1:0] column_i,
    input  logic                               column_valid_i,
    output logic                               column_pop_o,
    output tmk_sample_t                        sample_o,
    output logic                               sample_valid_o,
    input  logic                               sample_ready_i
);

  localparam int unsigned SumWidth = NodeWidth + 8;
  localparam int unsigned StepWidth = ColumnWidth + 1;
  localparam int unsigned IndexWidth = NodeWidth - FracWidth;
  localparam int unsigned SegmentWidth = CoordWidth - 4;
  localparam int unsigned Samples = Chroma ? 2 : 1;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned PendingWidth = $clog2(FifoDepth + 1);

  typedef logic signed [ColumnWidth-1:0] column_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [StepWidth-1:0] step_t;
  typedef logic [NodeWidth-1:0] position_t;
  typedef logic [SegmentWidth-1:0] segment_t;
  typedef tmk_sample_t [Samples-1:0] entry_t;

  typedef struct packed {
    coord_t               first;
    coord_t               second;
    logic [FracWidth-1:0] frac;
  } axis_t;

  logic clear;
  assign clear = frame_start_i || frame_abort_i;

  // Segment loader
  column_t  [1:0] left_q;
  logic           left_valid_q;
  segment_t       segment_q;
  logic           next_valid_q;
  sum_t     [1:0] next_start_q;
  step_t    [1:0] next_step_q;

  segment_t       last_segment;
  logic           take_next;
  logic           load_left;
  logic           load_next;

  assign last_segment = segment_t'((width_i >> 4) - 1'b1);
  assign load_left    = column_valid_i && !left_valid_q;
  assign load_next    = column_valid_i && left_valid_q && (!next_valid_q || take_next);
  assign column_pop_o = (load_left || load_next) && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_valid_q <= 1'b0;
      segment_q    <= '0;
      next_valid_q <= 1'b0;
    end else if (clear) begin
      left_valid_q <= 1'b0;
      segment_q    <= '0;
      next_valid_q <= 1'b0;
    end else begin
      if (load_left) begin
        left_valid_q <= 1'b1;
      end else if (load_next) begin
        next_valid_q <= 1'b1;
        if (segment_q == last_segment) begin
          segment_q    <= '0;
          left_valid_q <= 1'b0;
        end else begin
          segment_q <= segment_q + 1'b1;
        end
      end
      if (take_next && !load_next) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  // Start value 16 V(n) + 128 = 16 (V(n) + 8) and step V(n+1) - V(n)
  always_ff @(posedge clk_i) begin
    if (load_left || load_next) begin
      left_q <= column_i;
    end
    if (load_next) begin
      for (int unsigned c = 0; c < 2; c++) begin
        next_start_q[c] <= (sum_t'(left_q[c]) + sum_t'(8)) <<< 4;
        next_step_q[c]  <= step_t'(signed'(column_i[c])) - step_t'(left_q[c]);
      end
    end
  end

  // Row sum accumulator
  logic                     run_valid_q;
  logic  [             3:0] run_fx_q;
  sum_t  [             1:0] run_sum_q;
  step_t [             1:0] run_step_q;
  logic  [PendingWidth-1:0] pending_q;
  logic                     issue;

  assign issue = run_valid_q && (pending_q < PendingWidth'(FifoDepth)) && !clear;
  assign take_next = next_valid_q && (!run_valid_q || (issue && (run_fx_q == 4'hf)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_fx_q    <= '0;
    end else if (clear) begin
      run_valid_q <= 1'b0;
      run_fx_q    <= '0;
    end else if (take_next) begin
      run_valid_q <= 1'b1;
      run_fx_q    <= '0;
    end else if (issue) begin
      run_fx_q <= run_fx_q + 1'b1;
      if (run_fx_q == 4'hf) begin
        run_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_next) begin
      run_sum_q  <= next_start_q;
      run_step_q <= next_step_q;
    end else if (issue) begin
      for (int unsigned c = 0; c < 2; c++) begin
        run_sum_q[c] <= run_sum_q[c] + sum_t'(run_step_q[c]);
      end
    end
  end

  // Source position in 1/64 pixel, exact in 32 bits
  position_t position_x;
  position_t position_y;

  assign position_x = run_sum_q[0][SumWidth-1:8];
  assign position_y = run_sum_q[1][SumWidth-1:8];

  // Clamp one axis into [0, last]
  function automatic axis_t clamp_axis(input position_t position, input coord_t last);
    logic [IndexWidth-1:0] index;
    logic negative;
    logic above;
    logic at_or_above;
    axis_t result;
    index = position[NodeWidth-1:FracWidth];
    negative = index[IndexWidth-1];
    above = !negative && (index > IndexWidth'(last));
    at_or_above = !negative && (index >= IndexWidth'(last));
    result.frac = position[FracWidth-1:0];
    if (negative) begin
      result.first  = '0;
      result.second = '0;
    end else begin
      result.first  = above ? last : index[CoordWidth-1:0];
      result.second = at_or_above ? last : index[CoordWidth-1:0] + 1'b1;
    end
    return result;
  endfunction

  // Tap stage
  coord_t last_x;
  coord_t last_y;
  coord_t last_chroma_x;
  coord_t last_chroma_y;
  axis_t  luma_x;
  axis_t  luma_y;
  axis_t  chroma_x;
  axis_t  chroma_y;
  logic   outside;
  entry_t entry;

  assign last_x = width_i - 1'b1;
  assign last_y = height_i - 1'b1;
  assign last_chroma_x = (width_i >> 1) - 1'b1;
  assign last_chroma_y = (height_i >> 1) - 1'b1;

  assign luma_x = clamp_axis(position_x, last_x);
  assign luma_y = clamp_axis(position_y, last_y);
  assign chroma_x = clamp_axis({position_x[NodeWidth-1], position_x[NodeWidth-1:1]}, last_chroma_x);
  assign chroma_y = clamp_axis({position_y[NodeWidth-1], position_y[NodeWidth-1:1]}, last_chroma_y);

  assign outside = position_x[NodeWidth-1] || position_y[NodeWidth-1] ||
      (position_x > NodeWidth'({last_x, 6'b0})) || (position_y > NodeWidth'({last_y, 6'b0}));

  always_comb begin
    entry[0].chroma  = 1'b0;
    entry[0].x0      = luma_x.first;
    entry[0].x1      = luma_x.second;
    entry[0].y0      = luma_y.first;
    entry[0].y1      = luma_y.second;
    entry[0].frac_x  = luma_x.frac;
    entry[0].frac_y  = luma_y.frac;
    entry[0].outside = outside;
    if (Chroma) begin
      entry[Samples-1].chroma  = 1'b1;
      entry[Samples-1].x0      = chroma_x.first;
      entry[Samples-1].x1      = chroma_x.second;
      entry[Samples-1].y0      = chroma_y.first;
      entry[Samples-1].y1      = chroma_y.second;
      entry[Samples-1].frac_x  = chroma_x.frac;
      entry[Samples-1].frac_y  = chroma_y.frac;
      entry[Samples-1].outside = outside;
    end
  end

  logic   tap_valid_q;
  entry_t tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q <= 1'b0;
    end else begin
      tap_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      tap_q <= entry;
    end
  end

  // Sample FIFO and output order
  entry_t                           head;
  logic                             fifo_valid;
  // The pending count keeps the FIFO from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [$clog2(FifoDepth+1)-1:0] fifo_count;
  logic                             phase_q;
  logic                             handshake;
  logic                             pop;

  assign handshake = sample_valid_o && sample_ready_i;
  assign pop = handshake && (!Chroma || phase_q);

  tmk_fifo #(
      .Depth  (FifoDepth),
      .entry_t(entry_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(clear),
      .push_i (tap_valid_q && !clear),
      .data_i (tap_q),
      .full_o (fifo_full),
      .pop_i  (pop),
      .valid_o(fifo_valid),
      .data_o (head),
      .count_o(fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else if (clear) begin
      phase_q <= 1'b0;
    end else if (handshake && Chroma) begin
      phase_q <= !phase_q;
    end
  end

  assign sample_o       = head[Chroma?phase_q : 1'b0];
  assign sample_valid_o = fifo_valid && !frame_abort_i;

  // Pixels in the tap stage and the FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (clear) begin
      pending_q <= '0;
    end else if (issue && !pop) begin
      pending_q <= pending_q + 1'b1;
    end else if (pop && !issue) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Sample held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sample_valid_o && !sample_ready_i && !frame_abort_i |=>
                   frame_abort_i || (sample_valid_o && $stable(
      sample_o
  )))
  else $error("tmk_mesh_pixel: sample dropped or changed before ready");

  // Taps inside their plane
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sample_valid_o && !sample_o.chroma |->
                   (sample_o.x0 <= last_x) && (sample_o.x1 <= last_x) &&
                   (sample_o.y0 <= last_y) && (sample_o.y1 <= last_y))
  else $error("tmk_mesh_pixel: luma tap outside the plane");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sample_valid_o && sample_o.chroma |->
                   (sample_o.x0 <= last_chroma_x) && (sample_o.x1 <= last_chroma_x) &&
                   (sample_o.y0 <= last_chroma_y) && (sample_o.y1 <= last_chroma_y))
  else $error("tmk_mesh_pixel: chroma tap outside the plane");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sample_valid_o |-> sample_o.chroma == (Chroma && phase_q))
  else $error("tmk_mesh_pixel: luma and chroma samples out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= PendingWidth'(FifoDepth))
  else $error("tmk_mesh_pixel: more pixels pending than FIFO entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_q == PendingWidth'(fifo_count) + PendingWidth'(tap_valid_q))
  else $error("tmk_mesh_pixel: pending count out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear |-> segment_q <= last_segment)
  else $error("tmk_mesh_pixel: segment beyond the row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) column_pop_o |-> column_valid_i)
  else $error("tmk_mesh_pixel: pop of an empty column FIFO");

  // Row sums stay within 256 node weights of 32 bits, plus the rounding
  localparam sum_t SumBound = sum_t'((64'sd1 <<< (SumWidth - 1)) - 64'sd128);

  for (genvar c = 0; c < 2; c++) begin : gen_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     issue |-> (run_sum_q[c] >= -SumBound) && (run_sum_q[c] <= SumBound))
    else $error("tmk_mesh_pixel: row sum beyond its bound");
  end
`endif

endmodule
