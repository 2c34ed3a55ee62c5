// Census transform and weight generation between the line-buffer rings
module tmk_cwgt
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tmk_frame_cfg_t  cfg_i,
    input  logic            frame_start_i,
    input  logic            frame_abort_i,
    input  tmk_census_col_t census_col_i,
    input  logic            census_col_valid_i,
    output logic            census_col_ready_o,
    output tmk_agg_word_t   agg_word_o,
    output logic            agg_word_valid_o,
    input  logic            agg_word_ready_i,
    input  tmk_agg_col_t    agg_col_i,
    input  logic            agg_col_valid_i,
    output logic            agg_col_ready_o,
    output tmk_col_pkt_t    pkt_o,
    output logic            pkt_valid_o,
    input  logic            pkt_ready_i
);

  // Census ring side
  tmk_cwgt_census #(
      .Cfg(Cfg)
  ) u_census (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .col_i        (census_col_i),
      .col_valid_i  (census_col_valid_i),
      .col_ready_o  (census_col_ready_o),
      .word_o       (agg_word_o),
      .word_valid_o (agg_word_valid_o),
      .word_ready_i (agg_word_ready_i)
  );

  tmk_centre_pixel_t centre;
  tmk_vstep_t        step;
  tmk_hside_t        side;

  // Centre pixel of the column
  always_comb begin
    centre.y_left     = agg_col_i.word[HalfWindowSize].y_left;
    centre.u_left     = agg_col_i.word[HalfWindowSize].u_left;
    centre.v_left     = agg_col_i.word[HalfWindowSize].v_left;
    centre.inv_left   = agg_col_i.word[HalfWindowSize].inv_left;
    centre.inv_right  = agg_col_i.word[HalfWindowSize].inv_right;
    centre.xc         = agg_col_i.xc;
    centre.y          = agg_col_i.y;
    centre.phantom    = agg_col_i.phantom;
    centre.frame_last = agg_col_i.frame_last;
  end

  // Vertical weights, which own the column handshake
  tmk_cwgt_vweight #(
      .Cfg(Cfg)
  ) u_vweight (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .col_i        (agg_col_i),
      .col_valid_i  (agg_col_valid_i),
      .col_ready_o  (agg_col_ready_o),
      .step_o       (step),
      .step_valid_o (pkt_valid_o),
      .step_ready_i (pkt_ready_i)
  );

  // Horizontal weights, in step with the vertical ones
  tmk_cwgt_hweight #(
      .Cfg(Cfg)
  ) u_hweight (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .centre_i     (centre),
      .col_valid_i  (agg_col_valid_i),
      .col_ready_i  (agg_col_ready_o),
      .side_o       (side)
  );

  // Column packet
  always_comb begin
    pkt_o.code_left  = step.code_left;
    pkt_o.code_right = step.code_right;
    pkt_o.wv         = step.wv;
    pkt_o.xc         = step.xc;
    pkt_o.y          = step.y;
    pkt_o.phantom    = step.phantom;
    pkt_o.side       = side;
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pkt_valid_o && pkt_o.side.out_valid |->
                   (pkt_o.side.out_x < cfg_i.width) && (pkt_o.side.out_y < cfg_i.height))
  else $error("tmk_cwgt: output pixel outside the frame");
`endif

endmodule
