// Input stage of the SGM unit: the input register with the cost extraction,
// and the take of its group by all four paths.
//
// In SGM mode a group waits here until the output FIFO holds a credit for it
// and every path module is ready, so nothing behind the register stalls. In
// ASW mode the register stays empty and the input handshake goes to the skid
// buffer in tmk_sgm_out instead.
module tmk_sgm_in
  import tmk_pkg::*;
#(
    parameter  tmk_cfg_t    Cfg   = TmkDefaultCfg,
    localparam int unsigned Lanes = Cfg.Lanes
) (
    input  logic                          clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          sgm_enable_i,
    input  logic                          frame_start_i,
    input  logic                          frame_abort_i,
    // The total weight only goes through the ASW pass-through
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_hgroup_t                   group_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          group_valid_i,
    output logic                          group_ready_o,
    // ASW pass-through
    output logic                          pass_valid_o,
    input  logic                          pass_ready_i,
    // Take against a credit and the path readiness
    input  logic                          credit_available_i,
    input  logic                          left_ready_i,
    input  logic           [SgmPaths-1:1] path_ready_i,
    output logic                          take_o,
    output tmk_sgm_group_t                group_o,
    output logic                          inv_left_o,
    output logic                          inv_right_o,
    output logic                          frame_last_o
);

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_sgm_in: configuration does not match the package widths");
  end

  // Fields that only travel with a group
  typedef struct packed {
    logic inv_left;
    logic inv_right;
    logic frame_last;
  } flags_t;

  logic flush;
  logic sgm_mode;

  assign flush = frame_start_i || frame_abort_i;
  assign sgm_mode = sgm_enable_i;

  // Ready low in reset and high from the first clock edge after it
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign pass_valid_o = group_valid_i && running_q && !sgm_mode;

  // Input register with the cost extraction
  logic in_valid_q;
  tmk_sgm_group_t in_q;
  flags_t in_flags_q;
  logic sgm_ready;
  logic accept;
  logic take;

  assign take = in_valid_q && !flush && credit_available_i && left_ready_i && &path_ready_i;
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

  assign group_ready_o = running_q && (sgm_mode ? sgm_ready : pass_ready_i);
  assign take_o        = take;
  assign group_o       = in_q;
  assign inv_left_o    = in_flags_q.inv_left;
  assign inv_right_o   = in_flags_q.inv_right;
  assign frame_last_o  = in_flags_q.frame_last;

  // Assertions
`ifndef SYNTHESIS
  // Costs fit CostWidth in SGM mode
  for (genvar l = 0; l < Lanes; l++) begin : gen_cost_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> group_i.hsum[l][HSumWidth-1:CostWidth] == '0 &&
      group_i.hsum[l][CostWidth-1:0] <= CostWidth'(CensusPointCount))
    else $error("tmk_sgm_in: cost %0d in lane %0d of an SGM group", group_i.hsum[l], l);
  end

  // Take only while every path is ready, in SGM mode and against a credit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> sgm_mode && left_ready_i && &path_ready_i && credit_available_i);

  // The input register is empty in ASW mode
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sgm_mode |-> !in_valid_q)
  else $error("tmk_sgm_in: SGM group held in ASW mode");

  // Input handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_i && !group_ready_o && !flush |=> flush || group_valid_i && $stable(
      group_i
  ))
  else $error("tmk_sgm_in: input group changed before it was taken");

  // Ready low in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      assert (!group_ready_o)
      else $error("tmk_sgm_in: ready high in reset");
    end
  end
`endif

endmodule
