// Vertical aggregation: turns each column packet into G groups of 16 vertical
// sums, one group per cycle, in disparity order.
//
// The right codes of a packet go straight into the window of lane xc mod 16
// when the packet is accepted, and its left codes and weights wait in the
// packet register while the groups issue. The lanes return their sums in lane
// order, so we rotate them by xc mod 16. Groups are issued only against free
// output FIFO entries, so group_ready_i never reaches the lane pipelines.
module tmk_vagg
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only ndisp and the census point count are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    input  tmk_col_pkt_t   pkt_i,
    input  logic           pkt_valid_i,
    output logic           pkt_ready_o,
    output tmk_vgroup_t    group_o,
    output logic           group_valid_o,
    input  logic           group_ready_i
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Stages = 4;
  localparam int unsigned FifoDepth = Stages + 2;
  localparam int unsigned GroupCountWidth = DispWidth + 1 - LaneWidth;
  localparam int unsigned WeightWidth = 7;
  localparam int unsigned WeightQuads = 8;

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_vagg: configuration does not match the package widths");
  end

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  group_last;
    logic [LaneWidth-1:0]  rotate;
    tmk_hside_t            side;
  } stage_t;

  logic flush;
  assign flush = frame_start_i || frame_abort_i;

  // Groups per step
  logic [GroupCountWidth-1:0] group_count;
  logic [GroupWidth-1:0] group_max;

  assign group_count = cfg_i.ndisp[DispWidth:LaneWidth];
  assign group_max   = GroupWidth'(group_count - 1'b1);

  // Packet register and group issue
  logic pkt_valid_q;
  code_t [WindowSize-1:0] code_left_q;
  wcode_t [WindowSize-1:0] weight_q;
  coord_t xc_q;
  logic phantom_q;
  tmk_hside_t side_q;
  logic [GroupWidth-1:0] group_q;
  logic credit_available;
  logic last_group;
  logic issue;
  logic accept;

  assign last_group = group_q == group_max;
  assign issue = pkt_valid_q && !flush && credit_available;
  assign pkt_ready_o = flush || !pkt_valid_q || (issue && last_group);
  assign accept = pkt_valid_i && pkt_ready_o && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_valid_q <= 1'b0;
      group_q     <= '0;
    end else if (flush) begin
      pkt_valid_q <= 1'b0;
      group_q     <= '0;
    end else begin
      if (accept) begin
        pkt_valid_q <= 1'b1;
      end else if (issue && last_group) begin
        pkt_valid_q <= 1'b0;
      end
      if (issue) begin
        group_q <= last_group ? '0 : group_q + 1'b1;
      end
    end
  end

  // A phantom step carries no codes, so its weights are forced to 0
  always_ff @(posedge clk_i) begin
    if (accept) begin
      code_left_q <= pkt_i.code_left;
      weight_q    <= pkt_i.phantom ? '0 : pkt_i.wv;
      xc_q        <= pkt_i.xc;
      phantom_q   <= pkt_i.phantom;
      side_q      <= pkt_i.side;
    end
  end

  // Window write
  logic column_write;
  logic row_start;

  assign column_write = accept && !pkt_i.phantom;
  assign row_start = pkt_i.xc == '0;

  // Stage control, valid bits kept by the output FIFO
  logic [Stages-1:0] stage_valid;
  stage_t [Stages-1:0] stage_q;
  wcode_t [WindowSize-1:0] weight_stage_q;

  always_ff @(posedge clk_i) begin
    stage_q[0].group      <= group_q;
    stage_q[0].group_last <= last_group;
    stage_q[0].rotate     <= xc_q[LaneWidth-1:0];
    stage_q[0].side       <= side_q;
    weight_stage_q        <= weight_q;
    for (int s = 1; s < Stages; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  // Lanes
  vsum_t [Lanes-1:0] lane_sum;

  for (genvar b = 0; b < Lanes; b++) begin : gen_lane
    tmk_vagg_lane #(
        .Cfg   (Cfg),
        .Stages(Stages)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .lane_i        (LaneWidth'(b)),
        .flush_i       (flush),
        .write_i       (column_write && pkt_i.xc[LaneWidth-1:0] == LaneWidth'(b)),
        .row_start_i   (row_start),
        .write_slot_i  (pkt_i.xc[LaneWidth+:GroupWidth]),
        .column_i      (pkt_i.code_right),
        .issue_i       (issue && !phantom_q),
        .group_i       (group_q),
        .xc_i          (xc_q),
        .census_count_i(cfg_i.census_count),
        .code_left_i   (code_left_q),
        .weight_i      (weight_stage_q),
        .stage_valid_i (stage_valid),
        .sum_o         (lane_sum[b])
    );
  end

  // Column weight Sv through the same stages as the lane sums
  logic [4*WeightQuads-1:0][WeightWidth-1:0] weight_value;
  logic [WeightQuads-1:0][WeightWidth+1:0] weight_quad_q;
  logic [1:0][ColWeightWidth-1:0] weight_half_q;
  logic [ColWeightWidth-1:0] col_weight_q;

  always_comb begin
    weight_value = '0;
    for (int j = 0; j < WindowSize; j++) begin
      if (weight_stage_q[j] != '0) begin
        weight_value[j] = WeightWidth'(1) << (weight_stage_q[j] - 3'd1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < WeightQuads; k++) begin
      weight_quad_q[k] <= ((WeightWidth + 2)'(weight_value[4*k]) +
                           (WeightWidth + 2)'(weight_value[4*k+1])) +
                          ((WeightWidth + 2)'(weight_value[4*k+2]) +
                           (WeightWidth + 2)'(weight_value[4*k+3]));
    end
    for (int k = 0; k < 2; k++) begin
      weight_half_q[k] <= (ColWeightWidth'(weight_quad_q[4*k]) +
                           ColWeightWidth'(weight_quad_q[4*k+1])) +
                          (ColWeightWidth'(weight_quad_q[4*k+2]) +
                           ColWeightWidth'(weight_quad_q[4*k+3]));
    end
    col_weight_q <= weight_half_q[0] + weight_half_q[1];
  end

  // Back to disparity order: output lane l comes from lane (xc - l) mod 16
  tmk_vgroup_t result;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      result.vsum[l] = lane_sum[stage_q[Stages-1].rotate-LaneWidth'(l)];
    end
    result.col_weight = col_weight_q;
    result.group      = stage_q[Stages-1].group;
    result.group_last = stage_q[Stages-1].group_last;
    result.side       = stage_q[Stages-1].side;
  end

  // Output FIFO, issued into against its free entries
  tmk_credit_fifo #(
      .Latency(Stages),
      .Depth  (FifoDepth),
      .entry_t(tmk_vgroup_t)
  ) u_output (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .issue_i      (issue),
      .available_o  (credit_available),
      .stage_valid_o(stage_valid),
      .data_i       (result),
      .valid_o      (group_valid_o),
      .data_o       (group_o),
      .ready_i      (group_ready_i)
  );

  // Assertions
`ifndef SYNTHESIS
  // Stream order of the column packets
  coord_t last_xc_q;
  coord_t last_y_q;
  logic   seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (flush) begin
      seen_q <= 1'b0;
    end else if (accept) begin
      seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      last_xc_q <= pkt_i.xc;
      last_y_q  <= pkt_i.y;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && seen_q && pkt_i.xc != '0 |-> pkt_i.xc == last_xc_q + 1'b1 && pkt_i.y == last_y_q)
  else $error("tmk_vagg: column step out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid[Stages-1] |-> col_weight_q <= ColWeightWidth'(ColWeightBound))
  else $error("tmk_vagg: Sv = %0d beyond its bound", col_weight_q);

  // Input handshake, the output one is checked in tmk_credit_fifo
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_i && !pkt_ready_o && !flush |=> flush || pkt_valid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_i && !pkt_ready_o && !flush |=> flush || $stable(
      pkt_i
  ));

  // Groups
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_valid_q |-> group_q <= group_max);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_o |-> group_o.group_last == (group_o.group == group_max));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_q |-> cfg_i.ndisp[LaneWidth-1:0] == '0 && group_count != '0 &&
    group_count <= GroupCountWidth'(2 ** GroupWidth));
`endif

endmodule
