// SGM unit between the horizontal pass and selection: in SGM mode it replaces
// the horizontal sums with S = L_0 + L_1 + L_2 + L_3, in ASW mode it passes
// every group through unchanged.
//
// In SGM mode a group waits in the input register until the output FIFO holds
// a credit for it and every path module is ready, and is then taken by all
// four paths at once. Their costs come back exactly SgmPathLatency cycles
// later and are summed into the FIFO, so nothing inside stalls. In ASW mode
// the groups go through a skid buffer, one cycle later. The mode changes only
// at a frame start, when both parts are empty.
module tmk_sgm
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tmk_frame_cfg_t cfg_i,
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    input  tmk_hgroup_t    group_i,
    input  logic           group_valid_i,
    output logic           group_ready_o,
    output tmk_hgroup_t    group_o,
    output logic           group_valid_o,
    input  logic           group_ready_i
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Latency = SgmPathLatency;
  localparam int unsigned FifoDepth = Latency + 2;

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_sgm: configuration does not match the package widths");
  end

  // Fields that only travel with a group
  typedef struct packed {
    logic inv_left;
    logic inv_right;
    logic frame_last;
  } flags_t;

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  group_last;
    coord_t                x;
    coord_t                y;
    flags_t                flags;
  } side_t;

  typedef struct packed {
    sgm_sum_t [Lanes-1:0] path_sum;
    side_t                side;
  } entry_t;

  logic flush;
  logic sgm_mode;

  assign flush = frame_start_i || frame_abort_i;
  assign sgm_mode = cfg_i.sgm_enable;

  // Ready low in reset and high from the first clock edge after it
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ASW pass-through
  logic pass_valid;
  logic pass_ready;
  tmk_hgroup_t pass_group;
  logic pass_out_valid;

  assign pass_valid = group_valid_i && running_q && !sgm_mode;

  tmk_skid #(
      .data_t(tmk_hgroup_t)
  ) u_pass (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .data_i (group_i),
      .valid_i(pass_valid),
      .ready_o(pass_ready),
      .data_o (pass_group),
      .valid_o(pass_out_valid),
      .ready_i(group_ready_i)
  );

  // Input register with the cost extraction
  logic in_valid_q;
  tmk_sgm_group_t in_q;
  flags_t in_flags_q;
  logic sgm_ready;
  logic accept;
  logic take;
  logic credit_available;
  logic left_ready;
  logic [SgmPaths-1:1] path_ready;

  assign take = in_valid_q && !flush && credit_available && left_ready && &path_ready;
  assign sgm_ready = !in_valid_q || take;
  assign accept = group_valid_i && running_q && sgm_mode && sgm_ready && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (flush) begin
      in_valid_q <= 1'b0;
    end else if (accept) begin
      in_valid_q <= 1'b1;
    end else if (take) begin
      in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int l = 0; l < Lanes; l++) begin
        in_q.cost[l] <= group_i.hsum[l][CostWidth-1:0];
      end
      in_q.group            <= group_i.group;
      in_q.group_last       <= group_i.group_last;
      in_q.x                <= group_i.x;
      in_q.y                <= group_i.y;
      in_flags_q.inv_left   <= group_i.inv_left;
      in_flags_q.inv_right  <= group_i.inv_right;
      in_flags_q.frame_last <= group_i.frame_last;
    end
  end

  assign group_ready_o = running_q && (sgm_mode ? sgm_ready : pass_ready);

  // Paths
  sgm_path_t [SgmPaths-1:0][Lanes-1:0] path;
  logic [SgmPaths-1:0] path_valid;

  tmk_sgm_left #(
      .Cfg(Cfg)
  ) u_left (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .ready_o      (left_ready),
      .take_i       (take),
      .group_i      (in_q),
      .path_o       (path[0]),
      .path_valid_o (path_valid[0])
  );

  for (genvar r = 1; r < SgmPaths; r++) begin : gen_path
    tmk_sgm_path #(
        .Cfg (Cfg),
        .Path(r)
    ) u_path (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cfg_i        (cfg_i),
        .frame_start_i(frame_start_i),
        .frame_abort_i(frame_abort_i),
        .ready_o      (path_ready[r]),
        .take_i       (take),
        .group_i      (in_q),
        .path_o       (path[r]),
        .path_valid_o (path_valid[r])
    );
  end

  // Side fields, alongside the paths
  side_t [Latency-1:0] side_q;

  always_ff @(posedge clk_i) begin
    side_q[0].group      <= in_q.group;
    side_q[0].group_last <= in_q.group_last;
    side_q[0].x          <= in_q.x;
    side_q[0].y          <= in_q.y;
    side_q[0].flags      <= in_flags_q;
    for (int s = 1; s < Latency; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  // Sum of the four paths
  entry_t result;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      result.path_sum[l] = '0;
      for (int r = 0; r < SgmPaths; r++) begin
        result.path_sum[l] += sgm_sum_t'(path[r][l]);
      end
    end
    result.side = side_q[Latency-1];
  end

  // Output FIFO, taken into against its free entries
  logic [Latency-1:0] stage_valid;
  logic sum_valid;
  entry_t head;

  tmk_credit_fifo #(
      .Latency(Latency),
      .Depth  (FifoDepth),
      .entry_t(entry_t)
  ) u_output (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .issue_i      (take),
      .available_o  (credit_available),
      .stage_valid_o(stage_valid),
      .data_i       (result),
      .valid_o      (sum_valid),
      .data_o       (head),
      .ready_i      (group_ready_i && sgm_mode)
  );

  // Output
  tmk_hgroup_t sum_group;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      sum_group.hsum[l] = hsum_t'(head.path_sum[l]);
    end
    sum_group.total_weight = TotalWeightWidth'(SgmTotalWeight);
    sum_group.group        = head.side.group;
    sum_group.group_last   = head.side.group_last;
    sum_group.x            = head.side.x;
    sum_group.y            = head.side.y;
    sum_group.inv_left     = head.side.flags.inv_left;
    sum_group.inv_right    = head.side.flags.inv_right;
    sum_group.frame_last   = head.side.flags.frame_last;
  end

  assign group_o       = sgm_mode ? sum_group : pass_group;
  assign group_valid_o = sgm_mode ? sum_valid : pass_out_valid;

  // Assertions
`ifndef SYNTHESIS
  logic [SgmSumWidth-1:0] sum_limit;
  assign sum_limit = SgmSumWidth'(SgmPaths) *
      (SgmSumWidth'(CensusPointCount) + SgmSumWidth'(cfg_i.sgm_p2));

  // Costs fit CostWidth in SGM mode
  for (genvar l = 0; l < Lanes; l++) begin : gen_cost_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> group_i.hsum[l][HSumWidth-1:CostWidth] == '0 &&
      group_i.hsum[l][CostWidth-1:0] <= CostWidth'(CensusPointCount))
    else $error("tmk_sgm: cost %0d in lane %0d of an SGM group", group_i.hsum[l], l);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid[Latency-1] |-> result.path_sum[l] <= sum_limit &&
      result.path_sum[l] <= SgmSumWidth'(SgmSumBound))
    else $error("tmk_sgm: S = %0d beyond the bound in lane %0d", result.path_sum[l], l);
  end

  // Take only while every path is ready, in SGM mode and against a credit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> sgm_mode && left_ready && &path_ready && credit_available);

  // Every path returns the group exactly SgmPathLatency cycles after its take
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    path_valid == {SgmPaths{stage_valid[Latency-1]}})
  else
    $error("tmk_sgm: path valid %b against the sum stage %b", path_valid, stage_valid[Latency-1]);

  // The part of the other mode is empty
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sgm_mode |-> !pass_out_valid && pass_ready)
  else $error("tmk_sgm: ASW group held in SGM mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sgm_mode |-> !in_valid_q && stage_valid == '0 && !sum_valid)
  else $error("tmk_sgm: SGM group held in ASW mode");

  // Input handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_i && !group_ready_o && !flush |=> flush || group_valid_i && $stable(
      group_i
  ))
  else $error("tmk_sgm: input group changed before it was taken");

  // Output handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_o && !group_ready_i && !flush |=> flush || group_valid_o && $stable(
      group_o
  ))
  else $error("tmk_sgm: output group changed before it was taken");

  // Valid and ready low in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      assert (!group_ready_o && !group_valid_o)
      else $error("tmk_sgm: ready or valid high in reset");
    end
  end
`endif

endmodule
