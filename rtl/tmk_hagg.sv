// Horizontal aggregation: adds the vertical sums of the last 31 column steps
// under the horizontal weights of the output pixel, one group per cycle.
//
// Every group enters the lane windows when it leaves the input register. Only
// the groups of steps with out_valid take a pipeline slot and an output FIFO
// entry, and they are issued against free FIFO entries, so group_ready_i never
// reaches the lanes. Window columns older than the frame are masked by a count
// of the steps seen since frame start.
module tmk_hagg
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only ndisp is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    input  tmk_vgroup_t    group_i,
    input  logic           group_valid_i,
    output logic           group_ready_o,
    output tmk_hgroup_t    group_o,
    output logic           group_valid_o,
    input  logic           group_ready_i
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Columns = WindowSize - 1;
  localparam int unsigned SeenWidth = $clog2(Columns + 1);
  localparam int unsigned Stages = 5;
  localparam int unsigned FifoDepth = Stages + 2;
  localparam int unsigned PtrWidth = $clog2(FifoDepth);
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned GroupCountWidth = DispWidth + 1 - LaneWidth;

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_hagg: configuration does not match the package widths");
  end

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  group_last;
    coord_t                x;
    coord_t                y;
    logic                  inv_left;
    logic                  inv_right;
    logic                  frame_last;
  } stage_t;

  logic flush;
  assign flush = frame_start_i || frame_abort_i;

  // Groups per step
  logic [GroupCountWidth-1:0] group_count;
  logic [GroupWidth-1:0] group_max;

  assign group_count = cfg_i.ndisp[DispWidth:LaneWidth];
  assign group_max   = GroupWidth'(group_count - 1'b1);

  // Input register
  logic in_valid_q;
  tmk_vgroup_t in_q;
  logic [CountWidth-1:0] credit_q;
  logic advance;
  logic issue;
  logic accept;

  assign advance = in_valid_q && !flush && (!in_q.side.out_valid || credit_q < CountWidth'(FifoDepth));
  assign issue = advance && in_q.side.out_valid;
  assign group_ready_o = flush || !in_valid_q || advance;
  assign accept = group_valid_i && group_ready_o && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (flush) begin
      in_valid_q <= 1'b0;
    end else if (accept) begin
      in_valid_q <= 1'b1;
    end else if (advance) begin
      in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_q <= group_i;
    end
  end

  // Steps entered since frame start, up to a full window
  logic [SeenWidth-1:0] seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else if (flush) begin
      seen_q <= '0;
    end else if (advance && in_q.group_last && seen_q != SeenWidth'(Columns)) begin
      seen_q <= seen_q + 1'b1;
    end
  end

  // Window column i holds the step 30 - i back, so it exists once 30 - i
  // steps have entered. Older columns hold another frame or reset values.
  wcode_t [WindowSize-1:0] weight;

  always_comb begin
    for (int i = 0; i < Columns; i++) begin
      weight[i] = (seen_q >= SeenWidth'(Columns - i)) ? in_q.side.wh[i] : '0;
    end
    weight[Columns] = in_q.side.wh[Columns];
  end

  // Stage control
  logic   [Stages-1:0] stage_valid_q;
  stage_t [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (flush) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0].group      <= in_q.group;
    stage_q[0].group_last <= in_q.group_last;
    stage_q[0].x          <= in_q.side.out_x;
    stage_q[0].y          <= in_q.side.out_y;
    stage_q[0].inv_left   <= in_q.side.inv_left;
    stage_q[0].inv_right  <= in_q.side.inv_right;
    stage_q[0].frame_last <= in_q.side.frame_last;
    for (int s = 1; s < Stages; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  // Lanes
  hsum_t [Lanes-1:0] lane_sum;

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    tmk_hagg_lane #(
        .Cfg   (Cfg),
        .Stages(Stages)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .shift_i      (advance),
        .group_i      (in_q.group),
        .vsum_i       (in_q.vsum[l]),
        .weight_i     (weight),
        .stage_valid_i(stage_valid_q),
        .sum_o        (lane_sum[l])
    );
  end

  // Total weight Wt, from a lane whose only group holds Sv and moves once per step
  hsum_t weight_sum;

  tmk_hagg_lane #(
      .Cfg   (Cfg),
      .Stages(Stages)
  ) u_weight_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .shift_i      (advance && in_q.group_last),
      .group_i      ('0),
      .vsum_i       (VSumWidth'(in_q.col_weight)),
      .weight_i     (weight),
      .stage_valid_i(stage_valid_q),
      .sum_o        (weight_sum)
  );

  tmk_hgroup_t result;

  always_comb begin
    result.hsum         = lane_sum;
    result.total_weight = TotalWeightWidth'(weight_sum);
    result.group        = stage_q[Stages-1].group;
    result.group_last   = stage_q[Stages-1].group_last;
    result.x            = stage_q[Stages-1].x;
    result.y            = stage_q[Stages-1].y;
    result.inv_left     = stage_q[Stages-1].inv_left;
    result.inv_right    = stage_q[Stages-1].inv_right;
    result.frame_last   = stage_q[Stages-1].frame_last;
  end

  // Output FIFO
  tmk_hgroup_t [FifoDepth-1:0] fifo_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] fill_q;
  logic fifo_write;
  logic fifo_pop;

  assign fifo_write = stage_valid_q[Stages-1] && !flush;
  assign group_valid_o = fill_q != '0 && !flush;
  assign group_o = fifo_q[read_ptr_q];
  assign fifo_pop = group_valid_o && group_ready_i;

  for (genvar e = 0; e < FifoDepth; e++) begin : gen_fifo_entry
    always_ff @(posedge clk_i) begin
      if (fifo_write && write_ptr_q == PtrWidth'(e)) begin
        fifo_q[e] <= result;
      end
    end
  end

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(FifoDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fill_q      <= '0;
      credit_q    <= '0;
    end else if (flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fill_q      <= '0;
      credit_q    <= '0;
    end else begin
      if (fifo_write) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (fifo_pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      fill_q   <= fill_q + CountWidth'(fifo_write) - CountWidth'(fifo_pop);
      credit_q <= credit_q + CountWidth'(issue) - CountWidth'(fifo_pop);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Groups of a step arrive in order 0 to G-1
  logic [GroupWidth-1:0] expected_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_group_q <= '0;
    end else if (flush) begin
      expected_group_q <= '0;
    end else if (advance) begin
      expected_group_q <= in_q.group_last ? '0 : expected_group_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q && !flush |-> in_q.group == expected_group_q &&
    in_q.group_last == (in_q.group == group_max))
  else $error("tmk_hagg: group %0d out of order", in_q.group);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q |-> in_q.col_weight <= ColWeightWidth'(ColWeightBound));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q[Stages-1] |-> weight_sum <= HSumWidth'(TotalWeightBound))
  else $error("tmk_hagg: Wt = %0d beyond its bound", weight_sum);

  // Handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_i && !group_ready_o && !flush |=> flush || group_valid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_i && !group_ready_o && !flush |=> flush || $stable(
      group_i
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_o && !group_ready_i |=> flush || group_valid_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_o && !group_ready_i |=> flush || $stable(
      group_o
  ));

  // FIFO, credits and the step count
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_write |-> fill_q < CountWidth'(FifoDepth) || fifo_pop);

  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= credit_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_pop |-> credit_q != '0 && fill_q != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_q <= SeenWidth'(Columns));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q |-> cfg_i.ndisp[LaneWidth-1:0] == '0 && group_count != '0 &&
    group_count <= GroupCountWidth'(2 ** GroupWidth));
`endif

endmodule
