// SGM unit between the horizontal pass and selection: in SGM mode it replaces
// the horizontal sums with S = L_0 + L_1 + L_2 + L_3, in ASW mode it passes
// every group through unchanged.
//
// tmk_sgm_in holds each group in its input register until the output FIFO
// holds a credit for it and every path module is ready, and then all four
// paths take it at once. tmk_sgm_out carries the side fields along the paths,
// sums their costs into the output FIFO and holds the ASW skid buffer.
module tmk_sgm
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    input  logic           rst_ni,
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

  if (Lanes != LaneCount || Cfg.MaxDisp / Cfg.Lanes != 2 ** GroupWidth) begin : gen_config_check
    $error("tmk_sgm: configuration does not match the package widths");
  end

  // Input register and take
  logic pass_valid;
  logic pass_ready;
  logic credit_available;
  logic left_ready;
  logic [SgmPaths-1:1] path_ready;
  logic take;
  tmk_sgm_group_t sgm_group;
  logic inv_left;
  logic inv_right;
  logic frame_last;

  tmk_sgm_in #(
      .Cfg(Cfg)
  ) u_in (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sgm_enable_i      (cfg_i.sgm_enable),
      .frame_start_i     (frame_start_i),
      .frame_abort_i     (frame_abort_i),
      .group_i           (group_i),
      .group_valid_i     (group_valid_i),
      .group_ready_o     (group_ready_o),
      .pass_valid_o      (pass_valid),
      .pass_ready_i      (pass_ready),
      .credit_available_i(credit_available),
      .left_ready_i      (left_ready),
      .path_ready_i      (path_ready),
      .take_o            (take),
      .group_o           (sgm_group),
      .inv_left_o        (inv_left),
      .inv_right_o       (inv_right),
      .frame_last_o      (frame_last)
  );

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
      .group_i      (sgm_group),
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
        .group_i      (sgm_group),
        .path_o       (path[r]),
        .path_valid_o (path_valid[r])
    );
  end

  // Side fields, sum, output FIFO and ASW pass-through
  tmk_sgm_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sgm_enable_i      (cfg_i.sgm_enable),
      .sgm_p2_i          (cfg_i.sgm_p2),
      .frame_start_i     (frame_start_i),
      .frame_abort_i     (frame_abort_i),
      .take_i            (take),
      .credit_available_o(credit_available),
      .group_index_i     (sgm_group.group),
      .group_last_i      (sgm_group.group_last),
      .x_i               (sgm_group.x),
      .y_i               (sgm_group.y),
      .inv_left_i        (inv_left),
      .inv_right_i       (inv_right),
      .frame_last_i      (frame_last),
      .path_i            (path),
      .path_valid_i      (path_valid),
      .pass_group_i      (group_i),
      .pass_valid_i      (pass_valid),
      .pass_ready_o      (pass_ready),
      .group_o           (group_o),
      .group_valid_o     (group_valid_o),
      .group_ready_i     (group_ready_i)
  );

endmodule
