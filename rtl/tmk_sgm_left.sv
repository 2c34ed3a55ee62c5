// Path 0 of SGM mode, from the left neighbour, which is the previous pixel of
// the stream.
//
// We keep the L_0 vector of the previous pixel in flops and form A_0 as each
// group is taken. The minimum M_0 of a pixel is known only after its last
// group, so the loop is broken as M_0(p) = min(X(p) - M_0(p-1), Y(p) + P2),
// with X and Y the minima of C + A_0 and of C folded over the groups, and L_0
// of a group is formed SgmLeftDelay cycles after its take. Below eight groups
// a pixel the loop is longer than the pixel, so ready_o holds off the first
// group of a pixel until the previous pixel's L_0 groups that it needs exist.
module tmk_sgm_left
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only width, ndisp, the penalties and the mode are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           frame_start_i,
    input  logic                           frame_abort_i,
    output logic                           ready_o,
    input  logic                           take_i,
    input  tmk_sgm_group_t                 group_i,
    output sgm_path_t      [LaneCount-1:0] path_o,
    output logic                           path_valid_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Groups = Cfg.MaxDisp / Cfg.Lanes;
  localparam int unsigned GroupCountWidth = DispWidth + 1 - LaneWidth;
  localparam int unsigned Delay = SgmLeftDelay;
  localparam int unsigned Latency = SgmPathLatency;
  localparam int unsigned HoldWidth = $clog2(Delay + 1);

  // Stages, in cycles after the take. Stage 0 forms A_0, stage 1 adds C and
  // starts the minimum trees, stage 3 folds X and Y over the groups, stage 4
  // updates M_0, stage 5 subtracts M_0 of the previous pixel and stage Delay
  // forms L_0.
  localparam int unsigned SumStage = 1;
  localparam int unsigned FoldStage = 3;
  localparam int unsigned MinimumStage = 4;
  localparam int unsigned DifferenceStage = 5;
  localparam int unsigned OutputStages = Latency - Delay;

  if (Lanes != 16 || Lanes != LaneCount || Groups != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_sgm_left: configuration does not match the package widths");
  end

  if (Delay != DifferenceStage + 1 || Latency <= Delay) begin : gen_delay_check
    $error("tmk_sgm_left: the stages do not fit SgmLeftDelay and SgmPathLatency");
  end

  typedef sgm_path_t [Lanes-1:0] path_vector_t;
  typedef sgm_cost_t [Lanes-1:0] cost_vector_t;
  typedef logic [SgmPathWidth:0] raised_t;

  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  first;
    logic                  last;
    logic                  restart;
  } stage_t;

  function automatic sgm_path_t min_of(input sgm_path_t a, input sgm_path_t b);
    return (b < a) ? b : a;
  endfunction

  // min(L(d), L(d-1) + P1, L(d+1) + P1) over the neighbours that exist
  function automatic sgm_path_t neighbour_min(
      input sgm_path_t centre, input sgm_path_t lower, input logic lower_present,
      input sgm_path_t upper, input logic upper_present, input logic [SgmPenaltyWidth-1:0] p1);
    sgm_path_t neighbour;
    raised_t   raised;
    neighbour = (lower_present && (!upper_present || lower < upper)) ? lower : upper;
    raised = raised_t'(neighbour) + raised_t'(p1);
    return ((lower_present || upper_present) && raised < raised_t'(centre)) ? sgm_path_t'(raised) :
        centre;
  endfunction

  logic flush;
  assign flush = frame_start_i || frame_abort_i;

  logic [GroupCountWidth-1:0] group_count;
  assign group_count = cfg_i.ndisp[DispWidth:LaneWidth];

  // Hold-off of the first group of a pixel. Group g of pixel p forms A_0 from
  // groups g-1, g and g+1 of pixel p-1, whose L_0 is registered Delay + 1
  // cycles after their take. We therefore take the first group of a pixel no
  // earlier than Delay + 3 - G cycles after the last group of the previous
  // pixel of its row, and Delay + 1 cycles at G = 1. Every later group of the
  // pixel then also comes at least Delay + 1 cycles after the groups that it
  // reads, gaps or not. At G = 8 that is the next cycle, so nothing waits.
  logic [HoldWidth-1:0] hold_cycles;
  logic [HoldWidth-1:0] hold_q;

  always_comb begin
    if (group_count <= GroupCountWidth'(1)) begin
      hold_cycles = HoldWidth'(Delay);
    end else if (int'(group_count) < Delay + 3) begin
      hold_cycles = HoldWidth'(Delay + 2 - int'(group_count));
    end else begin
      hold_cycles = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (flush) begin
      hold_q <= '0;
    end else if (take_i && group_i.group_last && group_i.x != cfg_i.width - 1'b1) begin
      hold_q <= hold_cycles;
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  assign ready_o = hold_q == '0;

  // Stage valid bits, index s is the take s cycles ago
  logic [Latency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], take_i};
    end
  end

  // L_0 of the previous pixel, one vector per group
  path_vector_t [Groups-1:0] held_q;
  sgm_path_t lower_q;

  // A_0 at the take
  path_vector_t previous;
  logic [GroupWidth-1:0] next_group;
  sgm_path_t upper_neighbour;
  path_vector_t around;
  stage_t taken;

  assign previous = held_q[group_i.group];
  assign next_group = (group_i.group == GroupWidth'(Groups - 1)) ? group_i.group :
      group_i.group + 1'b1;
  assign upper_neighbour = held_q[next_group][0];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      around[l] = neighbour_min(
        previous[l],
        (l == 0) ? lower_q : previous[(l+Lanes-1)%Lanes],
        l != 0 || group_i.group != '0,
        (l == Lanes - 1) ? upper_neighbour : previous[(l+1)%Lanes],
        l != Lanes - 1 || !group_i.group_last,
        cfg_i.sgm_p1
      );
    end
    taken.group   = group_i.group;
    taken.first   = group_i.group == '0;
    taken.last    = group_i.group_last;
    taken.restart = group_i.x == '0;
  end

  // Lane 15 of this group is the lower neighbour of lane 0 of the next one.
  // It is kept here because L_0 of this pixel may replace it before then.
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      lower_q <= previous[Lanes-1];
    end
  end

  // Delay lines of A_0, C and the group control, no reset
  path_vector_t [DifferenceStage:SumStage] around_q;
  cost_vector_t [Delay:SumStage] cost_q;
  stage_t [Delay:SumStage] stage_q;

  always_ff @(posedge clk_i) begin
    around_q[SumStage] <= around;
    cost_q[SumStage]   <= group_i.cost;
    stage_q[SumStage]  <= taken;
    for (int s = SumStage + 1; s <= DifferenceStage; s++) begin
      around_q[s] <= around_q[s-1];
    end
    for (int s = SumStage + 1; s <= Delay; s++) begin
      cost_q[s]  <= cost_q[s-1];
      stage_q[s] <= stage_q[s-1];
    end
  end

  // C + A_0 and the first level of both minimum trees
  path_vector_t with_cost;
  sgm_path_t [Lanes/2-1:0] with_cost_pair;
  sgm_path_t [Lanes/2-1:0] cost_pair;
  sgm_path_t [Lanes/2-1:0] with_cost_pair_q;
  sgm_path_t [Lanes/2-1:0] cost_pair_q;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      with_cost[l] = around_q[SumStage][l] + sgm_path_t'(cost_q[SumStage][l]);
    end
    for (int i = 0; i < Lanes / 2; i++) begin
      with_cost_pair[i] = min_of(with_cost[2*i], with_cost[2*i+1]);
      cost_pair[i] =
          min_of(sgm_path_t'(cost_q[SumStage][2*i]), sgm_path_t'(cost_q[SumStage][2*i+1]));
    end
  end

  always_ff @(posedge clk_i) begin
    with_cost_pair_q <= with_cost_pair;
    cost_pair_q      <= cost_pair;
  end

  // Two more levels
  sgm_path_t [Lanes/4-1:0] with_cost_quad;
  sgm_path_t [Lanes/4-1:0] cost_quad;
  sgm_path_t [Lanes/8-1:0] with_cost_octet;
  sgm_path_t [Lanes/8-1:0] cost_octet;
  sgm_path_t [Lanes/8-1:0] with_cost_octet_q;
  sgm_path_t [Lanes/8-1:0] cost_octet_q;

  always_comb begin
    for (int i = 0; i < Lanes / 4; i++) begin
      with_cost_quad[i] = min_of(with_cost_pair_q[2*i], with_cost_pair_q[2*i+1]);
      cost_quad[i] = min_of(cost_pair_q[2*i], cost_pair_q[2*i+1]);
    end
    for (int i = 0; i < Lanes / 8; i++) begin
      with_cost_octet[i] = min_of(with_cost_quad[2*i], with_cost_quad[2*i+1]);
      cost_octet[i] = min_of(cost_quad[2*i], cost_quad[2*i+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    with_cost_octet_q <= with_cost_octet;
    cost_octet_q      <= cost_octet;
  end

  // Last level and the fold over the groups of the pixel
  sgm_path_t with_cost_min;
  sgm_path_t cost_min;
  sgm_path_t x_q;
  sgm_path_t y_q;

  assign with_cost_min = min_of(with_cost_octet_q[0], with_cost_octet_q[1]);
  assign cost_min = min_of(cost_octet_q[0], cost_octet_q[1]);

  always_ff @(posedge clk_i) begin
    if (valid_q[FoldStage]) begin
      x_q <= stage_q[FoldStage].first ? with_cost_min : min_of(x_q, with_cost_min);
      y_q <= stage_q[FoldStage].first ? cost_min : min_of(y_q, cost_min);
    end
  end

  // M_0 update with the last group. Every group passing this stage reads M_0
  // of the previous pixel here, before the pixel's last group replaces it.
  sgm_path_t minimum;
  sgm_path_t minimum_q;
  sgm_path_t previous_minimum_q;

  assign minimum = stage_q[MinimumStage].restart ? y_q : min_of(
      x_q - minimum_q, y_q + sgm_path_t'(cfg_i.sgm_p2)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[MinimumStage] && stage_q[MinimumStage].last) begin
      minimum_q <= minimum;
    end
    previous_minimum_q <= minimum_q;
  end

  // A_0 - M_0(p-1)
  path_vector_t difference_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      difference_q[l] <= around_q[DifferenceStage][l] - previous_minimum_q;
    end
  end

  // L_0 = C + min(A_0 - M_0(p-1), P2), or C where the path starts
  path_vector_t path;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      path[l] = sgm_path_t'(cost_q[Delay][l]);
      if (!stage_q[Delay].restart) begin
        path[l] += min_of(difference_q[l], sgm_path_t'(cfg_i.sgm_p2));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[Delay]) begin
      held_q[stage_q[Delay].group] <= path;
    end
  end

  // Output delay to SgmPathLatency
  path_vector_t [OutputStages-1:0] output_q;

  always_ff @(posedge clk_i) begin
    output_q[0] <= path;
    for (int s = 1; s < OutputStages; s++) begin
      output_q[s] <= output_q[s-1];
    end
  end

  assign path_o       = output_q[OutputStages-1];
  assign path_valid_o = valid_q[Latency];

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned CountWidth = 32;

  // P2 of each value in flight
  // The bounds take the P2 that a value was formed with. Groups in flight at a
  // frame start are checked in its cycle, when cfg_i already holds the next P2.
  // M_0 is formed in the cycle that checks it, L_0 at stage Delay, and A_0 is
  // bounded by the L_0 slot of its own group.
  logic [SgmPenaltyWidth-1:0] slot_penalty_q[Groups];
  logic [SgmPenaltyWidth-1:0] around_penalty_q[SumStage:DifferenceStage];
  logic [OutputStages-1:0][SgmPenaltyWidth-1:0] output_penalty_q;
  logic [SgmPathWidth-1:0] minimum_limit;
  logic [SgmPathWidth-1:0] around_limit;
  logic [SgmPathWidth-1:0] path_limit;

  always_ff @(posedge clk_i) begin
    if (valid_q[Delay]) begin
      slot_penalty_q[stage_q[Delay].group] <= cfg_i.sgm_p2;
    end
    around_penalty_q[SumStage] <= slot_penalty_q[group_i.group];
    for (int s = SumStage + 1; s <= DifferenceStage; s++) begin
      around_penalty_q[s] <= around_penalty_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_penalty_q <= '0;
    end else begin
      output_penalty_q[0] <= cfg_i.sgm_p2;
      for (int s = 1; s < OutputStages; s++) begin
        output_penalty_q[s] <= output_penalty_q[s-1];
      end
    end
  end

  assign minimum_limit = SgmPathWidth'(CensusPointCount) + SgmPathWidth'(cfg_i.sgm_p2);
  assign around_limit = SgmPathWidth'(CensusPointCount) +
      SgmPathWidth'(around_penalty_q[DifferenceStage]);
  assign path_limit = SgmPathWidth'(CensusPointCount) +
      SgmPathWidth'(output_penalty_q[OutputStages-1]);

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> ready_o)
  else $error("tmk_sgm_left: group taken while not ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> cfg_i.sgm_enable)
  else $error("tmk_sgm_left: group taken in ASW mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> group_count != '0 && group_count <= GroupCountWidth'(Groups) &&
    cfg_i.ndisp[LaneWidth-1:0] == '0)
  else $error("tmk_sgm_left: ndisp %0d is not a multiple of 16 up to the maximum", cfg_i.ndisp);

  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q <= HoldWidth'(Delay));

  // Position of the next group in raster order, from frame start
  logic [GroupWidth-1:0] expected_group_q;
  coord_t expected_x_q;
  coord_t expected_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_group_q <= '0;
      expected_x_q     <= '0;
      expected_y_q     <= '0;
    end else if (flush) begin
      expected_group_q <= '0;
      expected_x_q     <= '0;
      expected_y_q     <= '0;
    end else if (take_i) begin
      expected_group_q <= group_i.group_last ? '0 : expected_group_q + 1'b1;
      if (group_i.group_last) begin
        expected_x_q <= (expected_x_q == cfg_i.width - 1'b1) ? '0 : expected_x_q + 1'b1;
        if (expected_x_q == cfg_i.width - 1'b1) begin
          expected_y_q <= expected_y_q + 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> group_i.group == expected_group_q && group_i.x == expected_x_q &&
    group_i.y == expected_y_q && group_i.group_last == (group_count == GroupCountWidth'(
      expected_group_q
  ) + 1'b1))
  else
    $error(
        "tmk_sgm_left: group (%0d, %0d, %0d) taken, (%0d, %0d, %0d) expected",
        group_i.x,
        group_i.y,
        group_i.group,
        expected_x_q,
        expected_y_q,
        expected_group_q
    );

  for (genvar l = 0; l < Lanes; l++) begin : gen_cost_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> group_i.cost[l] <= CostWidth'(CensusPointCount))
    else $error("tmk_sgm_left: C = %0d in lane %0d", group_i.cost[l], l);
  end

  // Loop order: A_0 of pixel p reads only L_0 of pixel p-1, and every group
  // reads M_0 of pixel p-1 at the minimum stage. Pixels are numbered from
  // frame start, and each L_0 slot and M_0 remember the pixel that wrote them.
  logic [CountWidth-1:0] pixel_q;
  logic [CountWidth-1:0] slot_pixel_q[Groups];
  logic [CountWidth-1:0] minimum_pixel_q;
  logic [CountWidth-1:0] stage_pixel_q[Latency+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_q <= '0;
    end else if (flush) begin
      pixel_q <= '0;
    end else if (take_i && group_i.group_last) begin
      pixel_q <= pixel_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_pixel_q[1] <= pixel_q;
    for (int s = 2; s <= Latency; s++) begin
      stage_pixel_q[s] <= stage_pixel_q[s-1];
    end
    if (valid_q[Delay]) begin
      slot_pixel_q[stage_q[Delay].group] <= stage_pixel_q[Delay];
    end
    if (valid_q[MinimumStage] && stage_q[MinimumStage].last) begin
      minimum_pixel_q <= stage_pixel_q[MinimumStage];
    end
  end

  logic [CountWidth-1:0] lower_pixel_q;

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      lower_pixel_q <= slot_pixel_q[group_i.group];
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i && !taken.restart |-> slot_pixel_q[group_i.group] == pixel_q - 1'b1 &&
    (group_i.group_last || slot_pixel_q[next_group] == pixel_q - 1'b1) &&
    (taken.first || lower_pixel_q == pixel_q - 1'b1))
  else $error("tmk_sgm_left: A_0 of pixel %0d formed from L_0 of another pixel", pixel_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[MinimumStage] && !stage_q[MinimumStage].restart |->
    minimum_pixel_q == stage_pixel_q[MinimumStage] - 1'b1)
  else
    $error(
        "tmk_sgm_left: pixel %0d reads M_0 of pixel %0d",
        stage_pixel_q[MinimumStage],
        minimum_pixel_q
    );

  // Bounds: 0 <= X - M_0(p-1) <= C at the disparity of M_0(p-1), Y <= 24,
  // A_0 >= M_0(p-1), M_0 and L_0 at most 24 + P2
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[MinimumStage] && stage_q[MinimumStage].last && !stage_q[MinimumStage].restart |->
    x_q >= minimum_q && x_q - minimum_q <= SgmPathWidth'(CensusPointCount))
  else $error("tmk_sgm_left: X = %0d against M_0 = %0d", x_q, minimum_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[MinimumStage] && stage_q[MinimumStage].last |->
    y_q <= SgmPathWidth'(CensusPointCount) && minimum <= minimum_limit)
  else $error("tmk_sgm_left: Y = %0d, M_0 = %0d beyond the bound", y_q, minimum);

  for (genvar l = 0; l < Lanes; l++) begin : gen_bound_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[DifferenceStage] && !stage_q[DifferenceStage].restart |->
      around_q[DifferenceStage][l] >= previous_minimum_q &&
      around_q[DifferenceStage][l] <= around_limit)
    else
      $error(
          "tmk_sgm_left: A_0 = %0d outside M_0 = %0d to %0d in lane %0d",
          around_q[DifferenceStage][l],
          previous_minimum_q,
          around_limit,
          l
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      path_valid_o |-> path_o[l] <= path_limit && path_o[l] <= SgmPathWidth'(SgmPathBound))
    else $error("tmk_sgm_left: L_0 = %0d beyond the bound in lane %0d", path_o[l], l);
  end

  // An abort drops every group in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |=> !path_valid_o)
  else $error("tmk_sgm_left: path costs after a flush");
`endif

endmodule
