// Output stage of the SGM unit: the side fields of each taken group alongside
// the paths, the sum S = L_0 + L_1 + L_2 + L_3, the output FIFO and the ASW
// pass-through.
//
// The four path costs of a group come back exactly SgmPathLatency cycles after
// its take and are summed into the FIFO on the credit that the take used. The
// output follows the FIFO in SGM mode and the skid buffer in ASW mode, and the
// mode changes only at a frame start, when both are empty.
module tmk_sgm_out
  import tmk_pkg::*;
#(
    parameter  tmk_cfg_t    Cfg   = TmkDefaultCfg,
    localparam int unsigned Lanes = Cfg.Lanes
) (
    input  logic                                         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                         sgm_enable_i,
    input  logic        [SgmPenaltyWidth-1:0]            sgm_p2_i,
    input  logic                                         frame_start_i,
    input  logic                                         frame_abort_i,
    // Output FIFO credit
    input  logic                                         take_i,
    output logic                                         credit_available_o,
    // Group leaving the input register
    input  logic        [     GroupWidth-1:0]            group_index_i,
    input  logic                                         group_last_i,
    input  coord_t                                       x_i,
    input  coord_t                                       y_i,
    input  logic                                         inv_left_i,
    input  logic                                         inv_right_i,
    input  logic                                         frame_last_i,
    // Path costs, exactly SgmPathLatency cycles after the take
    input  sgm_path_t   [       SgmPaths-1:0][Lanes-1:0] path_i,
    input  logic        [       SgmPaths-1:0]            path_valid_i,
    // ASW pass-through
    input  tmk_hgroup_t                                  pass_group_i,
    input  logic                                         pass_valid_i,
    output logic                                         pass_ready_o,
    output tmk_hgroup_t                                  group_o,
    output logic                                         group_valid_o,
    input  logic                                         group_ready_i
);

  localparam int unsigned Latency = SgmPathLatency;
  localparam int unsigned FifoDepth = Latency + 2;

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_sgm_out: configuration does not match the package widths");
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
  assign sgm_mode = sgm_enable_i;

  // ASW pass-through
  tmk_hgroup_t pass_group;
  logic pass_ready;
  logic pass_out_valid;

  tmk_skid #(
      .data_t(tmk_hgroup_t)
  ) u_pass (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .data_i (pass_group_i),
      .valid_i(pass_valid_i),
      .ready_o(pass_ready),
      .data_o (pass_group),
      .valid_o(pass_out_valid),
      .ready_i(group_ready_i)
  );

  assign pass_ready_o = pass_ready;

  // Side fields, alongside the paths
  side_t [Latency-1:0] side_q;

  always_ff @(posedge clk_i) begin
    side_q[0].group            <= group_index_i;
    side_q[0].group_last       <= group_last_i;
    side_q[0].x                <= x_i;
    side_q[0].y                <= y_i;
    side_q[0].flags.inv_left   <= inv_left_i;
    side_q[0].flags.inv_right  <= inv_right_i;
    side_q[0].flags.frame_last <= frame_last_i;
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
        result.path_sum[l] += sgm_sum_t'(path_i[r][l]);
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
      .issue_i      (take_i),
      .available_o  (credit_available_o),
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
  // P2 of the paths of each group in flight
  // The bound takes the P2 that each path was formed with, at the take for the
  // upper paths and SgmLeftDelay cycles later for path 0. Groups in flight at a
  // frame start are summed in its cycle, when sgm_p2_i already holds the next P2.
  logic [Latency-1:0][SgmPenaltyWidth-1:0] penalty_q;
  logic [SgmSumWidth-1:0] sum_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      penalty_q <= '0;
    end else begin
      penalty_q <= {penalty_q[Latency-2:0], sgm_p2_i};
    end
  end

  assign sum_limit = SgmSumWidth'(SgmPaths) * SgmSumWidth'(CensusPointCount) +
      SgmSumWidth'(SgmPaths - 1) * SgmSumWidth'(penalty_q[Latency-1]) +
      SgmSumWidth'(penalty_q[Latency-SgmLeftDelay-1]);

  for (genvar l = 0; l < Lanes; l++) begin : gen_sum_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid[Latency-1] |-> result.path_sum[l] <= sum_limit &&
      result.path_sum[l] <= SgmSumWidth'(SgmSumBound))
    else $error("tmk_sgm_out: S = %0d beyond the bound in lane %0d", result.path_sum[l], l);
  end

  // Every path returns the group exactly SgmPathLatency cycles after its take
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    path_valid_i == {SgmPaths{stage_valid[Latency-1]}})
  else
    $error(
        "tmk_sgm_out: path valid %b against the sum stage %b", path_valid_i, stage_valid[Latency-1]
    );

  // The part of the other mode is empty
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sgm_mode |-> !pass_out_valid && pass_ready)
  else $error("tmk_sgm_out: ASW group held in SGM mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sgm_mode |-> stage_valid == '0 && !sum_valid)
  else $error("tmk_sgm_out: SGM group held in ASW mode");

  // Output handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_o && !group_ready_i && !flush |=> flush || group_valid_o && $stable(
      group_o
  ))
  else $error("tmk_sgm_out: output group changed before it was taken");

  // Valid low in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      assert (!group_valid_o)
      else $error("tmk_sgm_out: valid high in reset");
    end
  end
`endif

endmodule
