// Vertical weight codes of each column step
//
// Every aggregation column gives the 31 vertical weight codes between its
// centre row and each row, and passes its census codes on beside them. Rows
// outside the frame and phantom steps weigh 0 and carry zero codes. This part
// owns the column handshake, and tmk_cwgt_hweight advances on its ready.
module tmk_cwgt_vweight
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // Only the weight shift and table are used here, and the frame size by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    input  tmk_agg_col_t   col_i,
    input  logic           col_valid_i,
    output logic           col_ready_o,
    output tmk_vstep_t     step_o,
    output logic           step_valid_o,
    input  logic           step_ready_i
);

  localparam int unsigned Size = WindowSize;
  localparam int unsigned Half = HalfWindowSize;

  // Stage 1: column
  // The frame end of the column is left unused, because it travels with the
  // horizontal side information
  /* verilator lint_off UNUSEDSIGNAL */
  tmk_agg_col_t                column_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        column_valid_q;

  // Stage 2: colour distances
  colour_distance_t [Size-1:0] vertical_sum_q;
  logic             [Size-1:0] vertical_mask_q;
  code_t            [Size-1:0] code_left_q;
  code_t            [Size-1:0] code_right_q;
  coord_t                      xc_q;
  coord_t                      y_q;
  logic                        phantom_q;
  logic                        sums_valid_q;

  // Stage 3: step
  tmk_vstep_t                  step_q;
  logic                        step_valid_q;

  logic                        enable;
  logic                        accept;

  assign enable      = !step_valid_q || step_ready_i;
  assign col_ready_o = enable;
  assign accept      = col_valid_i && enable;

  // Stage 1
  always_ff @(posedge clk_i) begin
    if (accept) begin
      column_q <= col_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_valid_q <= 1'b0;
    end else if (frame_start_i || frame_abort_i) begin
      column_valid_q <= 1'b0;
    end else if (accept) begin
      column_valid_q <= 1'b1;
    end else if (enable) begin
      column_valid_q <= 1'b0;
    end
  end

  // Stage 2
  always_ff @(posedge clk_i) begin
    if (enable) begin
      for (int j = 0; j < Size; j++) begin
        vertical_mask_q[j] <= column_q.row_valid[j] && !column_q.phantom;
        vertical_sum_q[j] <= tmk_colour_distance(
            tmk_colour(
                column_q.word[Half].y_left, column_q.word[Half].u_left, column_q.word[Half].v_left
            ),
            tmk_colour(
                column_q.word[j].y_left, column_q.word[j].u_left, column_q.word[j].v_left)
        );
        code_left_q[j] <= (column_q.row_valid[j] && !column_q.phantom) ?
            column_q.word[j].code_left : '0;
        code_right_q[j] <= (column_q.row_valid[j] && !column_q.phantom) ?
            column_q.word[j].code_right : '0;
      end
      xc_q      <= column_q.xc;
      y_q       <= column_q.y;
      phantom_q <= column_q.phantom;
    end
  end

  // Stage 3
  always_ff @(posedge clk_i) begin
    if (enable) begin
      for (int j = 0; j < Size; j++) begin
        step_q.wv[j] <= vertical_mask_q[j] ?
            tmk_weight_code(vertical_sum_q[j], cfg_i.weight_shift, cfg_i.weight_table) : '0;
      end
      step_q.code_left  <= code_left_q;
      step_q.code_right <= code_right_q;
      step_q.xc         <= xc_q;
      step_q.y          <= y_q;
      step_q.phantom    <= phantom_q;
    end
  end

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q <= 1'b0;
      step_valid_q <= 1'b0;
    end else if (frame_start_i || frame_abort_i) begin
      sums_valid_q <= 1'b0;
      step_valid_q <= 1'b0;
    end else if (enable) begin
      sums_valid_q <= column_valid_q;
      step_valid_q <= sums_valid_q;
    end
  end

  assign step_o       = step_q;
  assign step_valid_o = step_valid_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.Window == WindowSize)
    else $fatal(1, "tmk_cwgt_vweight: window differs from the package");
  end

  // Colour distance sums stay within three full-scale differences
  for (genvar j = 0; j < Size; j++) begin : gen_sum_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sums_valid_q |-> vertical_sum_q[j] <= colour_distance_t'(ColourDistanceBound))
    else $error("tmk_cwgt_vweight: distance sum beyond its bound");
  end

  coord_t expect_x_q;
  coord_t expect_y_q;

  // Steps arrive in raster order, then the phantoms on the last row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_x_q <= '0;
      expect_y_q <= '0;
    end else if (frame_start_i || frame_abort_i) begin
      expect_x_q <= '0;
      expect_y_q <= '0;
    end else if (accept) begin
      if (!col_i.phantom && (col_i.xc == cfg_i.width - 1'b1) &&
          (col_i.y != cfg_i.height - 1'b1)) begin
        expect_x_q <= '0;
        expect_y_q <= expect_y_q + 1'b1;
      end else begin
        expect_x_q <= expect_x_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> (col_i.xc == expect_x_q) && (col_i.y == expect_y_q))
  else $error("tmk_cwgt_vweight: step (%0d, %0d) out of order", col_i.xc, col_i.y);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> col_i.phantom == (col_i.xc >= cfg_i.width))
  else $error("tmk_cwgt_vweight: phantom flag off the frame end");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && col_i.frame_last |->
                   col_i.xc == cfg_i.width + coord_t'(HalfWindowSize) - 1'b1)
  else $error("tmk_cwgt_vweight: frame end at the wrong step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (col_valid_i && !col_ready_o && !frame_abort_i |=>
                    frame_abort_i || (col_valid_i && $stable(
      col_i
  ))))
  else $error("tmk_cwgt_vweight: column changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (step_valid_o && !step_ready_i && !frame_abort_i |=>
                    step_valid_o && $stable(
      step_o
  )))
  else $error("tmk_cwgt_vweight: step changed while stalled");
`endif

endmodule
