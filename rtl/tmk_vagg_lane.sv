// Vertical pass lane b: owns right census columns xr with xr mod 16 = b
// and sums the 31 weighted costs of one window index per group.
//
// The window holds 8 columns (slot xr[6:4]). With xr = xc - o the newest
// column of the step, the lane serves window index k = 16g + ((xr - b) mod 16)
// in group g and reads right column xr - k. A column left of column 0 takes
// cost N, and xr is negative while the step has no column of its own row yet.
// Stage 1 forms the costs, stages 2 to 4 the adder tree.
module tmk_vagg_lane
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t    Cfg    = TmkDefaultCfg,
    parameter int unsigned Stages = 4
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [ LaneWidth-1:0] lane_i,
    input  logic                         flush_i,
    input  logic                         write_i,
    input  logic                         row_start_i,
    input  logic        [GroupWidth-1:0] write_slot_i,
    input  code_t       [WindowSize-1:0] column_i,
    // A group of a step with codes issues, used by the assertions only
    input  logic                         issue_i,
    input  logic        [GroupWidth-1:0] group_i,
    input  logic signed [  CoordWidth:0] right_x_i,
    input  logic        [ CostWidth-1:0] census_count_i,
    input  code_t       [WindowSize-1:0] code_left_i,
    input  wcode_t      [WindowSize-1:0] weight_i,
    input  logic        [    Stages-1:0] stage_valid_i,
    output vsum_t                        sum_o
);

  localparam int unsigned Slots = Cfg.MaxDisp / Cfg.Lanes;
  localparam int unsigned TermWidth = CostWidth + 6;
  localparam int unsigned QuadWidth = TermWidth + 2;
  localparam int unsigned HalfWidth = QuadWidth + 2;
  localparam int unsigned Quads = 8;
  localparam int unsigned PaddedRows = 4 * Quads;
  localparam int unsigned TermBound = CensusPointCount * 64;
  localparam int unsigned SlotIndexWidth = GroupWidth + LaneWidth;

  if (Slots != 2 ** GroupWidth || Cfg.Lanes != LaneCount || Cfg.Window != WindowSize ||
      CodeWidth != 24 || PaddedRows < WindowSize || Stages != 4) begin : gen_config_check
    $error("tmk_vagg_lane: configuration does not match the package widths");
  end

  // Right census window
  code_t [Slots-1:0][WindowSize-1:0] column_q;
  logic [Slots-1:0] present_q;

  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    always_ff @(posedge clk_i) begin
      if (write_i && write_slot_i == GroupWidth'(s)) begin
        column_q[s] <= column_i;
      end
    end
  end

  // A column of the previous row never counts, so a new row drops every slot
  // except the one it writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else if (flush_i) begin
      present_q <= '0;
    end else if (write_i) begin
      if (row_start_i) begin
        present_q <= '0;
      end
      present_q[write_slot_i] <= 1'b1;
    end
  end

  // Window index and slot of this lane
  logic [LaneWidth-1:0] lane_offset;
  logic [SlotIndexWidth-1:0] window_index;
  logic [SlotIndexWidth-1:0] right_column;
  logic [GroupWidth-1:0] read_slot;
  logic signed [CoordWidth:0] index_x;
  logic left_of_frame;
  logic use_window;

  assign lane_offset = right_x_i[LaneWidth-1:0] - lane_i;
  assign window_index = {group_i, lane_offset};
  assign right_column = right_x_i[SlotIndexWidth-1:0] - window_index;
  assign read_slot = right_column[SlotIndexWidth-1:LaneWidth];
  assign index_x = (CoordWidth + 1)'(window_index);
  assign left_of_frame = index_x > right_x_i;
  assign use_window = !left_of_frame && present_q[read_slot];

  // Popcount of 24 bits as a tree
  function automatic logic [CostWidth-1:0] popcount(code_t bits);
    logic [11:0][1:0] pairs;
    logic [ 5:0][2:0] fours;
    logic [ 2:0][3:0] eights;
    for (int k = 0; k < 12; k++) begin
      pairs[k] = {1'b0, bits[2*k]} + {1'b0, bits[2*k+1]};
    end
    for (int k = 0; k < 6; k++) begin
      fours[k] = {1'b0, pairs[2*k]} + {1'b0, pairs[2*k+1]};
    end
    for (int k = 0; k < 3; k++) begin
      eights[k] = {1'b0, fours[2*k]} + {1'b0, fours[2*k+1]};
    end
    return {1'b0, eights[0]} + {1'b0, eights[1]} + {1'b0, eights[2]};
  endfunction

  // Stage 1: costs
  logic [WindowSize-1:0][CostWidth-1:0] cost_d;
  logic [WindowSize-1:0][CostWidth-1:0] cost_q;

  always_comb begin
    for (int j = 0; j < WindowSize; j++) begin
      cost_d[j] = use_window ? popcount(code_left_i[j] ^ column_q[read_slot][j]) : census_count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cost_q <= cost_d;
  end

  // Stage 2: weighted terms, sums of four rows
  logic [PaddedRows-1:0][TermWidth-1:0] term;
  logic [Quads-1:0][QuadWidth-1:0] quad_d;
  logic [Quads-1:0][QuadWidth-1:0] quad_q;

  always_comb begin
    term = '0;
    for (int j = 0; j < WindowSize; j++) begin
      if (weight_i[j] != '0) begin
        term[j] = TermWidth'(cost_q[j]) << (weight_i[j] - 3'd1);
      end
    end
    for (int k = 0; k < Quads; k++) begin
      quad_d[k] = (QuadWidth'(term[4*k]) + QuadWidth'(term[4*k+1])) +
                  (QuadWidth'(term[4*k+2]) + QuadWidth'(term[4*k+3]));
    end
  end

  always_ff @(posedge clk_i) begin
    quad_q <= quad_d;
  end

  // Stage 3: two sums of 16 rows
  logic [1:0][HalfWidth-1:0] half_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      half_q[k] <= (HalfWidth'(quad_q[4*k]) + HalfWidth'(quad_q[4*k+1])) +
                   (HalfWidth'(quad_q[4*k+2]) + HalfWidth'(quad_q[4*k+3]));
    end
  end

  // Stage 4: vertical sum
  vsum_t sum_q;

  always_ff @(posedge clk_i) begin
    sum_q <= VSumWidth'(half_q[0]) + VSumWidth'(half_q[1]);
  end

  assign sum_o = sum_q;

  // Assertions
`ifndef SYNTHESIS
  // Inside the row every column from 0 to xc has entered the window
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i && !flush_i && !left_of_frame |-> present_q[read_slot])
  else $error("tmk_vagg_lane %0d: column %0d not in the window", lane_i, right_column);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i |-> census_count_i <= CostWidth'(CensusPointCount));

  for (genvar j = 0; j < WindowSize; j++) begin : gen_cost_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i[0] |-> cost_q[j] <= CostWidth'(CensusPointCount));
  end

  for (genvar k = 0; k < Quads; k++) begin : gen_quad_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i[1] |-> quad_q[k] <= QuadWidth'(4 * TermBound));
  end

  for (genvar k = 0; k < 2; k++) begin : gen_half_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i[2] |-> half_q[k] <= HalfWidth'(16 * TermBound));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_i[3] |-> sum_q <= VSumWidth'(VSumBound))
  else $error("tmk_vagg_lane %0d: V = %0d beyond its bound", lane_i, sum_q);
`endif

endmodule
