// Output stage of tmk_vagg: rotates the lane sums back to window order and
// queues each group in the output FIFO.
//
// Lane b serves window index 16g + ((xr - b) mod 16) with xr = xc - o, so
// output lane l takes the sum of lane (xr - l) mod 16. The FIFO hands out the credits against which
// tmk_vagg_issue issues groups, so group_ready_i never reaches the lanes.
module tmk_vagg_out
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t    Cfg    = TmkDefaultCfg,
    parameter int unsigned Stages = VaggStages
) (
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             flush_i,
    // Disparity count, of which the assertions read the group count bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [       DispWidth:0] ndisp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             issue_i,
    output logic                             credit_available_o,
    output logic        [        Stages-1:0] stage_valid_o,
    // Group leaving the last stage
    input  vsum_t       [     Cfg.Lanes-1:0] lane_sum_i,
    input  logic        [    GroupWidth-1:0] group_i,
    input  logic                             group_last_i,
    input  logic        [     LaneWidth-1:0] rotate_i,
    input  tmk_hside_t                       side_i,
    input  logic        [ColWeightWidth-1:0] col_weight_i,
    output tmk_vgroup_t                      group_o,
    output logic                             group_valid_o,
    input  logic                             group_ready_i
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned FifoDepth = Stages + 2;

  if (Lanes != LaneCount) begin : gen_config_check
    $error("tmk_vagg_out: configuration does not match the package widths");
  end

  logic [Stages-1:0] stage_valid;

  assign stage_valid_o = stage_valid;

  // Back to window order: output lane l comes from lane (xr - l) mod 16
  tmk_vgroup_t result;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      result.vsum[l] = lane_sum_i[rotate_i-LaneWidth'(l)];
    end
    result.col_weight = col_weight_i;
    result.group      = group_i;
    result.group_last = group_last_i;
    result.side       = side_i;
  end

  // Output FIFO, issued into against its free entries
  tmk_credit_fifo #(
      .Latency(Stages),
      .Depth  (FifoDepth),
      .entry_t(tmk_vgroup_t)
  ) u_output (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .issue_i      (issue_i),
      .available_o  (credit_available_o),
      .stage_valid_o(stage_valid),
      .data_i       (result),
      .valid_o      (group_valid_o),
      .data_o       (group_o),
      .ready_i      (group_ready_i)
  );

  // Assertions
`ifndef SYNTHESIS
  logic [GroupWidth-1:0] group_max;

  assign group_max = GroupWidth'(ndisp_i[DispWidth:LaneWidth] - 1'b1);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid[Stages-1] |-> col_weight_i <= ColWeightWidth'(ColWeightBound))
  else $error("tmk_vagg_out: Sv = %0d beyond its bound", col_weight_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_o |-> group_o.group_last == (group_o.group == group_max));
`endif

endmodule
