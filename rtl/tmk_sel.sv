// Disparity selection
//
// We find the winner and the second cost in one streaming pass instead of
// buffering the costs of three pixels. A tree keeps the four lowest (cost,
// disparity) pairs of each group and a loop stage merges them over the pixel.
// Four are enough, because every pair ranked ahead of the second cost lies
// within one of the winner, and at most three do. The finish pipeline and the
// right-view ring run without a stall, so the input takes a pixel's last group
// only when both outputs have room for what it produces. Everything up to the
// results works on the window index k, and the search offset is added to the
// winner and to each right disparity as they are formed.
module tmk_sel
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    // The assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The unit reads only a few fields of the frame configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    input  tmk_hgroup_t    group_i,
    input  logic           group_valid_i,
    output logic           group_ready_o,
    output tmk_left_res_t  left_o,
    output logic           left_valid_o,
    input  logic           left_ready_i,
    output tmk_right_res_t right_o,
    output logic           right_valid_o,
    input  logic           right_ready_i
);

  localparam int unsigned KeyWidth = HSumWidth + 1;
  localparam int unsigned RightDepth = 8;

  typedef logic [DispWidth-1:0] disp_t;
  typedef logic [KeyWidth-1:0] key_t;

  typedef struct packed {
    logic [GroupWidth-1:0]       group;
    logic                        group_last;
    coord_t                      x;
    coord_t                      y;
    logic                        inv_left;
    logic [TotalWeightWidth-1:0] total_weight;
    logic                        frame_last;
  } pixel_t;

  // Input stage and candidate masks
  logic flush;
  logic advance;
  tmk_hgroup_t head;
  logic [LaneCount-1:0] candidate;
  key_t [LaneCount-1:0] key;
  disp_t [LaneCount-1:0] disparity;
  logic left_ok;
  logic ring_ok;

  tmk_sel_head #(
      .KeyWidth(KeyWidth)
  ) u_head (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .ndisp_i      (cfg_i.ndisp),
      .offset_i     (cfg_i.search_offset),
      .group_i      (group_i),
      .group_valid_i(group_valid_i),
      .group_ready_o(group_ready_o),
      .left_ok_i    (left_ok),
      .ring_ok_i    (ring_ok),
      .flush_o      (flush),
      .advance_o    (advance),
      .head_o       (head),
      .candidate_o  (candidate),
      .key_o        (key),
      .disparity_o  (disparity)
  );

  // Four lowest pairs of the group
  pixel_t head_pixel;
  pixel_t tree_pixel;
  logic tree_valid;
  key_t [3:0] tree_key;
  disp_t [3:0] tree_idx;
  hsum_t tree_minus;
  hsum_t tree_plus;
  hsum_t tree_first;
  hsum_t tree_last;

  assign head_pixel = '{
          group: head.group,
          group_last: head.group_last,
          x: head.x,
          y: head.y,
          inv_left: head.inv_left,
          total_weight: head.total_weight,
          frame_last: head.frame_last
      };

  tmk_sel_tree #(
      .KeyWidth    (KeyWidth),
      .IdxWidth    (DispWidth),
      .CostWidth   (HSumWidth),
      .PayloadWidth($bits(pixel_t))
  ) u_tree (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .valid_i     (advance),
      .key_i       (key),
      .idx_i       (disparity),
      .cost_i      (head.hsum),
      .payload_i   (head_pixel),
      .valid_o     (tree_valid),
      .key_o       (tree_key),
      .idx_o       (tree_idx),
      .head_minus_o(tree_minus),
      .head_plus_o (tree_plus),
      .first_cost_o(tree_first),
      .last_cost_o (tree_last),
      .payload_o   (tree_pixel)
  );

  // Merge across the groups of the pixel
  logic best_valid;
  key_t [3:0] best_key;
  disp_t [3:0] best_idx;
  hsum_t best_minus;
  hsum_t best_plus;
  coord_t best_x;
  coord_t best_y;
  logic best_inv_left;
  logic [TotalWeightWidth-1:0] best_total_weight;
  logic best_frame_last;

  tmk_sel_best #(
      .KeyWidth(KeyWidth)
  ) u_best (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .valid_i       (tree_valid),
      .key_i         (tree_key),
      .idx_i         (tree_idx),
      .head_minus_i  (tree_minus),
      .head_plus_i   (tree_plus),
      .first_cost_i  (tree_first),
      .last_cost_i   (tree_last),
      .group_i       (tree_pixel.group),
      .group_last_i  (tree_pixel.group_last),
      .x_i           (tree_pixel.x),
      .y_i           (tree_pixel.y),
      .inv_left_i    (tree_pixel.inv_left),
      .total_weight_i(tree_pixel.total_weight),
      .frame_last_i  (tree_pixel.frame_last),
      .valid_o       (best_valid),
      .key_o         (best_key),
      .idx_o         (best_idx),
      .minus_o       (best_minus),
      .plus_o        (best_plus),
      .x_o           (best_x),
      .y_o           (best_y),
      .inv_left_o    (best_inv_left),
      .total_weight_o(best_total_weight),
      .frame_last_o  (best_frame_last)
  );

  // Left results
  tmk_left_res_t finish_res;
  logic finish_valid;

  tmk_sel_finish u_finish (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .ndisp_i        (cfg_i.ndisp),
      .offset_i       (cfg_i.search_offset),
      .uniqueness_i   (cfg_i.uniqueness),
      .margin_floor_i (cfg_i.margin_floor),
      .refine_enable_i(cfg_i.refine_enable),
      .conf_gain_i    (cfg_i.conf_gain),
      .valid_i        (best_valid),
      .key_i          (best_key),
      .idx_i          (best_idx),
      .minus_i        (best_minus),
      .plus_i         (best_plus),
      .x_i            (best_x),
      .y_i            (best_y),
      .inv_left_i     (best_inv_left),
      .total_weight_i (best_total_weight),
      .frame_last_i   (best_frame_last),
      .valid_o        (finish_valid),
      .res_o          (finish_res)
  );

  // Right view on normalized costs
  typedef struct packed {
    logic [GroupWidth-1:0] group;
    logic                  group_last;
    logic [LaneCount-1:0]  candidate;
    coord_t                x;
    coord_t                y;
    logic                  inv_right;
    logic                  frame_last;
  } right_pixel_t;

  right_pixel_t head_right;
  right_pixel_t norm_pixel;
  logic norm_valid;
  logic [LaneCount-1:0][NormCostWidth-1:0] norm_cost;
  tmk_right_res_t ring_res;
  logic ring_valid;
  logic ring_ready;

  assign head_right = '{
          group: head.group,
          group_last: head.group_last,
          candidate: candidate,
          x: head.x,
          y: head.y,
          inv_right: head.inv_right,
          frame_last: head.frame_last
      };

  tmk_sel_norm #(
      .PayloadWidth($bits(right_pixel_t))
  ) u_norm (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush),
      .valid_i  (advance),
      .cost_i   (head.hsum),
      .weight_i (head.total_weight),
      .payload_i(head_right),
      .valid_o  (norm_valid),
      .norm_o   (norm_cost),
      .payload_o(norm_pixel)
  );

  tmk_sel_ring #(
      .Entries  (Cfg.MaxDisp),
      .FifoDepth(RightDepth)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .width_i       (cfg_i.width),
      .ndisp_i       (cfg_i.ndisp),
      .offset_i      (cfg_i.search_offset),
      .head_last_i   (head.group_last),
      .head_x_i      (head.x),
      .head_advance_i(advance),
      .head_ok_o     (ring_ok),
      .valid_i       (norm_valid),
      .group_i       (norm_pixel.group),
      .last_i        (norm_pixel.group_last),
      .cost_i        (norm_cost),
      .candidate_i   (norm_pixel.candidate),
      .x_i           (norm_pixel.x),
      .y_i           (norm_pixel.y),
      .inv_right_i   (norm_pixel.inv_right),
      .frame_last_i  (norm_pixel.frame_last),
      .right_o       (ring_res),
      .right_valid_o (ring_valid),
      .right_ready_i (ring_ready)
  );

  // Left credits and output gating
  tmk_sel_output u_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .frame_abort_i (frame_abort_i),
      .head_last_i   (head.group_last),
      .head_advance_i(advance),
      .head_ok_o     (left_ok),
      .res_i         (finish_res),
      .res_valid_i   (finish_valid),
      .left_o        (left_o),
      .left_valid_o  (left_valid_o),
      .left_ready_i  (left_ready_i),
      .right_i       (ring_res),
      .right_valid_i (ring_valid),
      .right_ready_o (ring_ready),
      .right_o       (right_o),
      .right_valid_o (right_valid_o),
      .right_ready_i (right_ready_i)
  );

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned QuietCycles = 256;

  logic [$clog2(QuietCycles+1)-1:0] output_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_stall_q <= '1;
    end else if (flush || (left_valid_o && !left_ready_i) || (right_valid_o && !right_ready_i)) begin
      output_stall_q <= '1;
    end else if (output_stall_q != '0) begin
      output_stall_q <= output_stall_q - 1'b1;
    end
  end

  // At eight groups a pixel the input never stalls unless an output did lately
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      cfg_i.ndisp == 8'd128 && output_stall_q == '0 && group_valid_i |-> group_ready_o)
  else $error("tmk_sel: input stalled at full rate");
`endif

endmodule
