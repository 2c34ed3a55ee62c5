// Input register of the horizontal pass, with the window slot control and the
// weight ordering.
//
// A group leaves the input register when it is written into the lane windows.
// Only the groups of steps with out_valid take a pipeline slot, and they leave
// only against a free output FIFO entry. The windows are column-cyclic: a step
// writes slot slot_q and the data never moves, so we rotate the step's weight
// codes into slot order instead, once per step with its first group.
module tmk_hagg_slot
  import tmk_pkg::*;
#(
    parameter  tmk_cfg_t    Cfg       = TmkDefaultCfg,
    localparam int unsigned Lanes     = Cfg.Lanes,
    localparam int unsigned Columns   = WindowSize - 1,
    localparam int unsigned SlotWidth = $clog2(Columns)
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only ndisp and the mode are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            frame_start_i,
    input  logic                            frame_abort_i,
    input  tmk_vgroup_t                     group_i,
    input  logic                            group_valid_i,
    output logic                            group_ready_o,
    // Output FIFO credit
    input  logic                            credit_available_i,
    output logic                            issue_o,
    // Lane window writes
    output logic                            write_o,
    output logic                            step_end_o,
    output logic           [ SlotWidth-1:0] slot_o,
    output wcode_t         [WindowSize-1:0] weight_o,
    output vsum_t          [     Lanes-1:0] vsum_o,
    output vsum_t                           col_weight_o,
    // Group in the input register
    output logic           [GroupWidth-1:0] group_index_o,
    output logic                            group_last_o,
    output coord_t                          x_o,
    output coord_t                          y_o,
    output logic                            inv_left_o,
    output logic                            inv_right_o,
    output logic                            frame_last_o
);

  localparam int unsigned SeenWidth = $clog2(Columns + 1);
  localparam int unsigned GroupCountWidth = DispWidth + 1 - LaneWidth;

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_hagg_slot: configuration does not match the package widths");
  end

  typedef wcode_t [WindowSize-1:0] weights_t;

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
  logic advance;
  logic issue;
  logic accept;
  logic step_end;

  assign advance = in_valid_q && !flush && (!in_q.side.out_valid || credit_available_i);
  assign issue = advance && in_q.side.out_valid;
  assign step_end = advance && in_q.group_last;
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

  // Steps entered since frame start, up to a full window, and the window slot
  // that the step in the input register writes
  logic [SeenWidth-1:0] seen_q;
  logic [SeenWidth-1:0] seen_d;
  logic [SlotWidth-1:0] slot_q;
  logic [SlotWidth-1:0] slot_d;

  assign seen_d = (step_end && seen_q != SeenWidth'(Columns)) ? seen_q + 1'b1 : seen_q;
  assign slot_d = !step_end ? slot_q : (slot_q == SlotWidth'(Columns - 1)) ? '0 : slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      slot_q <= '0;
    end else if (flush) begin
      seen_q <= '0;
      slot_q <= '0;
    end else begin
      seen_q <= seen_d;
      slot_q <= slot_d;
    end
  end

  // Window column i is the step 30 - i back. It exists once 30 - i steps have
  // entered, and older columns hold another frame or reset values. Slot k of
  // the window holds column (k - slot) mod 30, where slot holds the oldest.
  function automatic weights_t slot_order(weights_t wh, logic [SeenWidth-1:0] seen,
                                          logic [SlotWidth-1:0] slot);
    weights_t masked;
    weights_t ordered;
    logic [SlotWidth-1:0] column;
    for (int i = 0; i < Columns; i++) begin
      masked[i] = (seen >= SeenWidth'(Columns - i)) ? wh[i] : '0;
    end
    for (int k = 0; k < Columns; k++) begin
      column = SlotWidth'(k) - slot + ((SlotWidth'(k) < slot) ? SlotWidth'(Columns) : '0);
      ordered[k] = masked[column];
    end
    ordered[Columns] = wh[Columns];
    return ordered;
  endfunction

  // Weights in slot order, taken once per step with its first group
  weights_t weight_q;

  always_ff @(posedge clk_i) begin
    if (accept && group_i.group == '0) begin
      weight_q <= slot_order(cfg_i.sgm_enable ? SgmCentreWeight : group_i.side.wh, seen_d, slot_d);
    end
  end

  // Outputs
  assign issue_o       = issue;
  assign write_o       = advance;
  assign step_end_o    = step_end;
  assign slot_o        = slot_q;
  assign weight_o      = weight_q;
  assign vsum_o        = in_q.vsum;
  assign col_weight_o  = VSumWidth'(in_q.col_weight);
  assign group_index_o = in_q.group;
  assign group_last_o  = in_q.group_last;
  assign x_o           = in_q.side.out_x;
  assign y_o           = in_q.side.out_y;
  assign inv_left_o    = in_q.side.inv_left;
  assign inv_right_o   = in_q.side.inv_right;
  assign frame_last_o  = in_q.side.frame_last;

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
  else $error("tmk_hagg_slot: group %0d out of order", in_q.group);

  // The weights taken with the first group are those of the step in process
  weights_t step_weight;
  assign step_weight = slot_order(
      cfg_i.sgm_enable ? SgmCentreWeight : in_q.side.wh, seen_q, slot_q
  );

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_q |-> weight_q == step_weight)
  else $error("tmk_hagg_slot: weights out of step at slot %0d", slot_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q |-> in_q.col_weight <= ColWeightWidth'(ColWeightBound));

  // Input handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_i && !group_ready_o && !flush |=> flush || group_valid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_i && !group_ready_o && !flush |=> flush || $stable(
      group_i
  ));

  // Step count, window slot and groups
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_q <= SeenWidth'(Columns));

  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_q < SlotWidth'(Columns));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q |-> cfg_i.ndisp[LaneWidth-1:0] == '0 && group_count != '0 &&
    group_count <= GroupCountWidth'(2 ** GroupWidth));
`endif

endmodule
