// Census transform of both cameras over a sliding 7x7 window
//
// Each census column shifts into a 7x7 luma window per camera. Column 0 of a
// row fills the whole window, so the left edge is replicated, and the pad
// steps after the row end repeat the newest column for the right edge. Once
// the window holds three columns beyond its centre, the centre pixel's codes
// are formed from the programmed point list and leave as one aggregation word.
module tmk_cwgt_census
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Only the census count and points are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            frame_start_i,
    input  logic            frame_abort_i,
    input  tmk_census_col_t col_i,
    input  logic            col_valid_i,
    output logic            col_ready_o,
    output tmk_agg_word_t   word_o,
    output logic            word_valid_o,
    input  logic            word_ready_i
);

  localparam int unsigned Size = CensusWindowSize;
  localparam int unsigned Half = Size / 2;
  localparam int unsigned IndexWidth = $clog2(Size);
  localparam int unsigned FillWidth = $clog2(Half + 1);

  typedef logic [7:0] luma_t;
  typedef luma_t [Size-1:0] luma_column_t;

  // Centre-row pixel without the right luma, which the window holds
  typedef struct packed {
    logic [7:0] y;
    logic [7:0] u;
    logic [7:0] v;
    logic       inv_left;
    logic       inv_right;
  } centre_t;

  // Window, column 0 is the oldest
  luma_column_t  [     Size-1:0]           left_q;
  luma_column_t  [     Size-1:0]           right_q;
  centre_t       [     Size-1:0]           centre_q;
  logic          [FillWidth-1:0]           fill_q;
  logic                                    window_valid_q;

  // Comparisons of every window pixel with the centre
  logic          [     Size-1:0][Size-1:0] less_left_q;
  logic          [     Size-1:0][Size-1:0] less_right_q;
  centre_t                                 pixel_q;
  logic                                    select_valid_q;

  // Output word
  tmk_agg_word_t                           word_q;
  logic                                    word_valid_q;

  logic                                    enable;
  logic                                    accept;
  luma_column_t                            new_left;
  luma_column_t                            new_right;
  centre_t                                 new_centre;
  code_t                                   code_left;
  code_t                                   code_right;

  assign enable      = !word_valid_q || word_ready_i;
  assign col_ready_o = enable;
  assign accept      = col_valid_i && enable;

  // Incoming column, or a copy of the newest one on a pad step
  always_comb begin
    for (int row = 0; row < Size; row++) begin
      new_left[row]  = col_i.px[row].y_left;
      new_right[row] = col_i.px[row].y_right;
    end
    new_centre.y         = col_i.px[Half].y_left;
    new_centre.u         = col_i.px[Half].u_left;
    new_centre.v         = col_i.px[Half].v_left;
    new_centre.inv_left  = col_i.px[Half].inv_left;
    new_centre.inv_right = col_i.px[Half].inv_right;
    if (col_i.pad) begin
      new_left   = left_q[Size-1];
      new_right  = right_q[Size-1];
      new_centre = centre_q[Size-1];
    end
  end

  // Window shift
  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int column = 0; column < Size - 1; column++) begin
        left_q[column]   <= col_i.first ? new_left : left_q[column+1];
        right_q[column]  <= col_i.first ? new_right : right_q[column+1];
        centre_q[column] <= col_i.first ? new_centre : centre_q[column+1];
      end
      left_q[Size-1]   <= new_left;
      right_q[Size-1]  <= new_right;
      centre_q[Size-1] <= new_centre;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q         <= '0;
      window_valid_q <= 1'b0;
    end else if (frame_start_i || frame_abort_i) begin
      fill_q         <= '0;
      window_valid_q <= 1'b0;
    end else if (accept) begin
      if (col_i.first) begin
        fill_q         <= FillWidth'(1);
        window_valid_q <= 1'b0;
      end else begin
        fill_q         <= (fill_q == FillWidth'(Half)) ? fill_q : fill_q + 1'b1;
        window_valid_q <= (fill_q == FillWidth'(Half));
      end
    end else if (enable) begin
      window_valid_q <= 1'b0;
    end
  end

  // Compare first, then pick the programmed points, so that each point
  // selects one bit instead of one luma value
  always_ff @(posedge clk_i) begin
    if (enable) begin
      for (int column = 0; column < Size; column++) begin
        for (int row = 0; row < Size; row++) begin
          less_left_q[column][row]  <= left_q[column][row] < left_q[Half][Half];
          less_right_q[column][row] <= right_q[column][row] < right_q[Half][Half];
        end
      end
      pixel_q <= centre_q[Half];
    end
  end

  // Point selection
  function automatic logic [IndexWidth-1:0] window_index(logic signed [2:0] offset);
    // Offsets beyond [-3, 3] only occur on unused points, whose bits are masked
    if (offset < -3'sd3) begin
      return '0;
    end
    return IndexWidth'(offset + 3'sd3);
  endfunction

  always_comb begin
    for (int point = 0; point < CensusPointCount; point++) begin
      code_left[point] = (point < int'(cfg_i.census_count)) && less_left_q[
          window_index(cfg_i.census_point[point].dx)][window_index(cfg_i.census_point[point].dy)];
      code_right[point] = (point < int'(cfg_i.census_count)) && less_right_q[
          window_index(cfg_i.census_point[point].dx)][window_index(cfg_i.census_point[point].dy)];
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable) begin
      word_q.y_left     <= pixel_q.y;
      word_q.u_left     <= pixel_q.u;
      word_q.v_left     <= pixel_q.v;
      word_q.code_left  <= code_left;
      word_q.code_right <= code_right;
      word_q.inv_left   <= pixel_q.inv_left;
      word_q.inv_right  <= pixel_q.inv_right;
    end
  end

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
      word_valid_q   <= 1'b0;
    end else if (frame_start_i || frame_abort_i) begin
      select_valid_q <= 1'b0;
      word_valid_q   <= 1'b0;
    end else if (enable) begin
      select_valid_q <= window_valid_q;
      word_valid_q   <= select_valid_q;
    end
  end

  assign word_o       = word_q;
  assign word_valid_o = word_valid_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.CensusWindow == CensusWindowSize && Cfg.CensusPoints == CensusPointCount)
    else $fatal(1, "tmk_cwgt_census: census geometry differs from the package");
  end

  logic [CoordWidth:0] row_words_q;
  logic                row_seen_q;

  // Words per row, counted at the row's first column
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_words_q <= '0;
      row_seen_q  <= 1'b0;
    end else if (frame_start_i || frame_abort_i) begin
      row_words_q <= '0;
      row_seen_q  <= 1'b0;
    end else if (accept) begin
      if (col_i.first) begin
        row_words_q <= '0;
        row_seen_q  <= 1'b1;
      end else begin
        row_words_q <= row_words_q + (CoordWidth + 1)'(fill_q == FillWidth'(Half));
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && col_i.first && row_seen_q |-> row_words_q == (CoordWidth + 1)'(cfg_i.width))
  else $error("tmk_cwgt_census: row of %0d words", row_words_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && col_i.first |-> !col_i.pad)
  else $error("tmk_cwgt_census: pad step at a row start");
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && col_i.pad |-> fill_q != '0)
  else $error("tmk_cwgt_census: pad step before any column");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (col_valid_i && !col_ready_o && !frame_abort_i |=>
                    frame_abort_i || (col_valid_i && $stable(
      col_i
  ))))
  else $error("tmk_cwgt_census: column changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (word_valid_o && !word_ready_i && !frame_abort_i |=>
                    word_valid_o && $stable(
      word_o
  )))
  else $error("tmk_cwgt_census: word changed while stalled");
`endif

endmodule
