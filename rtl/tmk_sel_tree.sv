// Four lowest (cost, disparity) pairs of one 16-lane group
//
// Four merge levels, one per cycle, sort the lanes pairwise, then into lists
// of four, and keep the four lowest. The head of each list carries the raw
// costs of its two neighbouring disparities, which refinement needs for the
// winner.
module tmk_sel_tree #(
    parameter int unsigned KeyWidth     = 28,
    parameter int unsigned IdxWidth     = 7,
    parameter int unsigned CostWidth    = 27,
    parameter int unsigned PayloadWidth = 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    input  logic                                   valid_i,
    input  logic [            15:0][ KeyWidth-1:0] key_i,
    input  logic [            15:0][ IdxWidth-1:0] idx_i,
    input  logic [            15:0][CostWidth-1:0] cost_i,
    input  logic [PayloadWidth-1:0]                payload_i,
    output logic                                   valid_o,
    output logic [             3:0][ KeyWidth-1:0] key_o,
    output logic [             3:0][ IdxWidth-1:0] idx_o,
    output logic [   CostWidth-1:0]                head_minus_o,
    output logic [   CostWidth-1:0]                head_plus_o,
    output logic [   CostWidth-1:0]                first_cost_o,
    output logic [   CostWidth-1:0]                last_cost_o,
    output logic [PayloadWidth-1:0]                payload_o
);

  localparam int unsigned Levels = 4;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [CostWidth-1:0] cost_t;

  // Level registers
  logic [Levels-1:0] valid_q;
  logic [Levels-1:0][PayloadWidth-1:0] payload_q;
  logic [Levels-1:0][1:0][CostWidth-1:0] edge_q;

  key_t [7:0][1:0] l1_key_d, l1_key_q;
  idx_t [7:0][1:0] l1_idx_d, l1_idx_q;
  cost_t [7:0] l1_minus_d, l1_minus_q;
  cost_t [7:0] l1_plus_d, l1_plus_q;

  key_t [3:0][3:0] l2_key_d, l2_key_q;
  idx_t [3:0][3:0] l2_idx_d, l2_idx_q;
  cost_t [3:0] l2_minus_d, l2_minus_q;
  cost_t [3:0] l2_plus_d, l2_plus_q;

  key_t [1:0][3:0] l3_key_d, l3_key_q;
  idx_t [1:0][3:0] l3_idx_d, l3_idx_q;
  cost_t [1:0] l3_minus_d, l3_minus_q;
  cost_t [1:0] l3_plus_d, l3_plus_q;

  key_t [3:0] l4_key_d, l4_key_q;
  idx_t [3:0] l4_idx_d, l4_idx_q;
  cost_t l4_minus_d, l4_minus_q;
  cost_t l4_plus_d, l4_plus_q;

  // Level 1, lane pairs
  always_comb begin
    for (int p = 0; p < 8; p++) begin
      if (key_i[2*p] <= key_i[2*p+1]) begin
        l1_key_d[p]   = {key_i[2*p+1], key_i[2*p]};
        l1_idx_d[p]   = {idx_i[2*p+1], idx_i[2*p]};
        l1_minus_d[p] = (p == 0) ? '0 : cost_i[2*p-1];
        l1_plus_d[p]  = cost_i[2*p+1];
      end else begin
        l1_key_d[p]   = {key_i[2*p], key_i[2*p+1]};
        l1_idx_d[p]   = {idx_i[2*p], idx_i[2*p+1]};
        l1_minus_d[p] = cost_i[2*p];
        l1_plus_d[p]  = (p == 7) ? '0 : cost_i[2*p+2];
      end
    end
  end

  // Level 2, lists of four
  for (genvar p = 0; p < 4; p++) begin : gen_level2
    tmk_sel_merge #(
        .InLength (2),
        .OutLength(4),
        .KeyWidth (KeyWidth),
        .IdxWidth (IdxWidth)
    ) u_merge (
        .a_key_i(l1_key_q[2*p]),
        .a_idx_i(l1_idx_q[2*p]),
        .b_key_i(l1_key_q[2*p+1]),
        .b_idx_i(l1_idx_q[2*p+1]),
        .key_o  (l2_key_d[p]),
        .idx_o  (l2_idx_d[p])
    );

    assign l2_minus_d[p] = (l1_key_q[2*p][0] <= l1_key_q[2*p+1][0]) ? l1_minus_q[2*p] :
        l1_minus_q[2*p+1];
    assign l2_plus_d[p] = (l1_key_q[2*p][0] <= l1_key_q[2*p+1][0]) ? l1_plus_q[2*p] :
        l1_plus_q[2*p+1];
  end

  // Level 3, four lowest of eight lanes
  for (genvar p = 0; p < 2; p++) begin : gen_level3
    tmk_sel_merge #(
        .InLength (4),
        .OutLength(4),
        .KeyWidth (KeyWidth),
        .IdxWidth (IdxWidth)
    ) u_merge (
        .a_key_i(l2_key_q[2*p]),
        .a_idx_i(l2_idx_q[2*p]),
        .b_key_i(l2_key_q[2*p+1]),
        .b_idx_i(l2_idx_q[2*p+1]),
        .key_o  (l3_key_d[p]),
        .idx_o  (l3_idx_d[p])
    );

    assign l3_minus_d[p] = (l2_key_q[2*p][0] <= l2_key_q[2*p+1][0]) ? l2_minus_q[2*p] :
        l2_minus_q[2*p+1];
    assign l3_plus_d[p] = (l2_key_q[2*p][0] <= l2_key_q[2*p+1][0]) ? l2_plus_q[2*p] :
        l2_plus_q[2*p+1];
  end

  // Level 4, four lowest of the group
  tmk_sel_merge #(
      .InLength (4),
      .OutLength(4),
      .KeyWidth (KeyWidth),
      .IdxWidth (IdxWidth)
  ) u_merge_level4 (
      .a_key_i(l3_key_q[0]),
      .a_idx_i(l3_idx_q[0]),
      .b_key_i(l3_key_q[1]),
      .b_idx_i(l3_idx_q[1]),
      .key_o  (l4_key_d),
      .idx_o  (l4_idx_d)
  );

  assign l4_minus_d = (l3_key_q[0][0] <= l3_key_q[1][0]) ? l3_minus_q[0] : l3_minus_q[1];
  assign l4_plus_d  = (l3_key_q[0][0] <= l3_key_q[1][0]) ? l3_plus_q[0] : l3_plus_q[1];

  // Valid and payload
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Levels-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    payload_q <= {payload_q[Levels-2:0], payload_i};
    edge_q    <= {edge_q[Levels-2:0], {cost_i[15], cost_i[0]}};
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    l1_key_q   <= l1_key_d;
    l1_idx_q   <= l1_idx_d;
    l1_minus_q <= l1_minus_d;
    l1_plus_q  <= l1_plus_d;
    l2_key_q   <= l2_key_d;
    l2_idx_q   <= l2_idx_d;
    l2_minus_q <= l2_minus_d;
    l2_plus_q  <= l2_plus_d;
    l3_key_q   <= l3_key_d;
    l3_idx_q   <= l3_idx_d;
    l3_minus_q <= l3_minus_d;
    l3_plus_q  <= l3_plus_d;
    l4_key_q   <= l4_key_d;
    l4_idx_q   <= l4_idx_d;
    l4_minus_q <= l4_minus_d;
    l4_plus_q  <= l4_plus_d;
  end

  assign valid_o      = valid_q[Levels-1];
  assign key_o        = l4_key_q;
  assign idx_o        = l4_idx_q;
  assign head_minus_o = l4_minus_q;
  assign head_plus_o  = l4_plus_q;
  assign first_cost_o = edge_q[Levels-1][0];
  assign last_cost_o  = edge_q[Levels-1][1];
  assign payload_o    = payload_q[Levels-1];

  // Assertions
`ifndef SYNTHESIS
  for (genvar k = 0; k < 3; k++) begin : gen_sorted_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> key_o[k] <= key_o[k+1])
    else $error("tmk_sel_tree: output list not sorted at %0d", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_o && key_o[k] == key_o[k+1] |-> idx_o[k] < idx_o[k+1])
    else $error("tmk_sel_tree: tie not in disparity order at %0d", k);
  end
`endif

endmodule
