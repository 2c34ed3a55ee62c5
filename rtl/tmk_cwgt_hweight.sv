// Horizontal weight codes over a 31-step window of centre pixels
//
// The centre pixel of every column step enters a 31-step window, whose middle
// entry is the output pixel of the step, and the horizontal codes are taken
// between that pixel and every entry of its own row. Each entry carries its
// row, so entries of the neighbouring row, phantoms and the empty entries at
// the frame start weigh 0. The window follows the column handshake of
// tmk_cwgt_vweight and keeps its stages in step with that part's stages.
// The right invalid flag of output x is that of right pixel x - o, which
// tmk_sel pairs with it, so the flags pass through a delay of o output steps
// and output x < o carries none.
module tmk_cwgt_hweight
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Only the weight shift and table and the search offset are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              frame_start_i,
    input  logic              frame_abort_i,
    input  tmk_centre_pixel_t centre_i,
    input  logic              col_valid_i,
    input  logic              col_ready_i,
    output tmk_hside_t        side_o
);

  localparam int unsigned Size = WindowSize;
  localparam int unsigned Half = HalfWindowSize;
  localparam int unsigned DelayDepth = SearchRange;
  localparam int unsigned DelayIndexWidth = $clog2(DelayDepth);

  typedef struct packed {
    tmk_colour_t colour;
    logic        inv_left;
    logic        inv_right;
    coord_t      x;
    coord_t      y;
    logic        phantom;
  } entry_t;

  // Stage 1: centre-row window
  entry_t           [Size-1:0] entry_q;
  logic             [Size-1:0] entry_valid_q;
  entry_t                      new_entry;
  logic                        column_last_q;

  // Stage 2: colour distances
  colour_distance_t [Size-1:0] horizontal_sum_q;
  logic             [Size-1:0] horizontal_mask_q;
  logic                        frame_last_q;
  logic                        out_valid_q;
  coord_t                      out_x_q;
  coord_t                      out_y_q;
  logic                        out_inv_left_q;
  logic                        out_inv_right_q;

  // Stage 3: side information
  tmk_hside_t                  side_q;

  // Right flag delay, indexed by the output step of the centre entry
  typedef logic [DelayIndexWidth-1:0] delay_index_t;

  delay_index_t                  centre_step_q;
  logic         [DelayDepth-1:0] right_flag_q;
  delay_index_t                  delay_index;
  logic                          delay_bypass;
  logic                          partner_inside;
  logic                          centre_inv_right;

  logic                          enable;
  logic                          accept;

  assign enable = col_ready_i;
  assign accept = col_valid_i && enable;

  // Stage 1
  always_comb begin
    new_entry.colour = tmk_colour(centre_i.y_left, centre_i.u_left, centre_i.v_left);
    new_entry.inv_left = centre_i.inv_left;
    new_entry.inv_right = centre_i.inv_right;
    new_entry.x = centre_i.xc;
    new_entry.y = centre_i.y;
    new_entry.phantom = centre_i.phantom;
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      column_last_q <= centre_i.frame_last;
      for (int i = 0; i < Size - 1; i++) begin
        entry_q[i] <= entry_q[i+1];
      end
      entry_q[Size-1] <= new_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (frame_start_i || frame_abort_i) begin
      entry_valid_q <= '0;
    end else if (accept) begin
      entry_valid_q <= {1'b1, entry_valid_q[Size-1:1]};
    end
  end

  // Output step of the centre entry, which moves on as the entry leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centre_step_q <= '0;
    end else if (frame_start_i || frame_abort_i) begin
      centre_step_q <= '0;
    end else if (accept && entry_valid_q[Half]) begin
      centre_step_q <= centre_step_q + 1'b1;
    end
  end

  // A flag is read o steps after its write, and only by an output of its own
  // row (x >= o), so an entry left from an earlier row or frame is never used
  always_ff @(posedge clk_i) begin
    if (enable && entry_valid_q[Half]) begin
      right_flag_q[centre_step_q] <= entry_q[Half].inv_right;
    end
  end

  assign delay_index = centre_step_q - delay_index_t'(cfg_i.search_offset);
  assign delay_bypass = cfg_i.search_offset == '0;
  assign partner_inside = entry_q[Half].x >= coord_t'(cfg_i.search_offset);

  always_comb begin
    if (delay_bypass) begin
      centre_inv_right = entry_q[Half].inv_right;
    end else begin
      centre_inv_right = partner_inside && right_flag_q[delay_index];
    end
  end

  // Stage 2
  always_ff @(posedge clk_i) begin
    if (enable) begin
      for (int i = 0; i < Size; i++) begin
        horizontal_mask_q[i] <= entry_valid_q[Half] && entry_valid_q[i] && !entry_q[i].phantom &&
            (entry_q[i].y == entry_q[Half].y);
        horizontal_sum_q[i] <= tmk_colour_distance(entry_q[Half].colour, entry_q[i].colour);
      end
      frame_last_q    <= column_last_q;
      out_valid_q     <= entry_valid_q[Half];
      out_x_q         <= entry_valid_q[Half] ? entry_q[Half].x : '0;
      out_y_q         <= entry_valid_q[Half] ? entry_q[Half].y : '0;
      out_inv_left_q  <= entry_valid_q[Half] && entry_q[Half].inv_left;
      out_inv_right_q <= entry_valid_q[Half] && centre_inv_right;
    end
  end

  // Stage 3
  always_ff @(posedge clk_i) begin
    if (enable) begin
      for (int i = 0; i < Size; i++) begin
        side_q.wh[i] <= horizontal_mask_q[i] ?
            tmk_weight_code(horizontal_sum_q[i], cfg_i.weight_shift, cfg_i.weight_table) : '0;
      end
      side_q.out_x      <= out_x_q;
      side_q.out_y      <= out_y_q;
      side_q.out_valid  <= out_valid_q;
      side_q.inv_left   <= out_inv_left_q;
      side_q.inv_right  <= out_inv_right_q;
      side_q.frame_last <= frame_last_q;
    end
  end

  assign side_o = side_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.Window == WindowSize)
    else $fatal(1, "tmk_cwgt_hweight: window differs from the package");
    assert (2 ** SearchOffsetWidth <= DelayDepth)
    else $fatal(1, "tmk_cwgt_hweight: right flag delay shorter than the largest offset");
  end

  // Colour distance sums stay within three full-scale differences
  for (genvar i = 0; i < Size; i++) begin : gen_sum_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_valid_q |-> horizontal_sum_q[i] <= colour_distance_t'(ColourDistanceBound))
    else $error("tmk_cwgt_hweight: distance sum beyond its bound");
  end

  // The window fills from its newest end, so its empty entries are the lowest ones
  logic [Size-1:0] entry_empty;

  assign entry_empty = ~entry_valid_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (entry_empty & (entry_empty + Size'(1))) == '0)
  else $error("tmk_cwgt_hweight: gap in the window");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !col_ready_i |=> $stable(side_o))
  else $error("tmk_cwgt_hweight: side information changed while stalled");

  // Right flag delay. A shadow of every entry records the pixel and the frame
  // that wrote it, and the step count is checked against the pixel position.
  int unsigned frame_count_q;
  int unsigned centre_pixel_q;
  coord_t      flag_x_q       [DelayDepth];
  coord_t      flag_y_q       [DelayDepth];
  int unsigned flag_frame_q   [DelayDepth];
  logic        output_formed;
  int unsigned centre_pixel;

  assign output_formed = enable && entry_valid_q[Half] && !frame_start_i && !frame_abort_i;
  assign centre_pixel  = int'(entry_q[Half].y) * int'(cfg_i.width) + int'(entry_q[Half].x);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_q  <= 0;
      centre_pixel_q <= 0;
    end else if (frame_start_i || frame_abort_i) begin
      frame_count_q  <= frame_count_q + 1;
      centre_pixel_q <= 0;
    end else if (accept && entry_valid_q[Half]) begin
      centre_pixel_q <= centre_pixel_q + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (output_formed) begin
      flag_x_q[centre_step_q]     <= entry_q[Half].x;
      flag_y_q[centre_step_q]     <= entry_q[Half].y;
      flag_frame_q[centre_step_q] <= frame_count_q;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   output_formed |-> centre_pixel == centre_pixel_q &&
                   centre_step_q == delay_index_t'(centre_pixel_q) &&
                   !entry_q[Half].phantom && entry_q[Half].x < cfg_i.width)
  else
    $error(
        "tmk_cwgt_hweight: step count %0d off the centre pixel (%0d, %0d)",
        centre_pixel_q,
        entry_q[Half].x,
        entry_q[Half].y
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   output_formed |-> (SearchOffsetWidth + 1)'(cfg_i.search_offset)
                   + (SearchOffsetWidth + 1)'(cfg_i.ndisp) <= (SearchOffsetWidth + 1)'(SearchRange))
  else $error("tmk_cwgt_hweight: search window beyond the range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   output_formed && delay_bypass |->
                   centre_inv_right == entry_q[Half].inv_right)
  else $error("tmk_cwgt_hweight: right flag delayed without an offset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   output_formed && !delay_bypass && partner_inside |->
                   flag_frame_q[delay_index] == frame_count_q &&
                   flag_y_q[delay_index] == entry_q[Half].y &&
                   flag_x_q[delay_index] == entry_q[Half].x - coord_t'(cfg_i.search_offset))
  else
    $error(
        "tmk_cwgt_hweight: right flag of output (%0d, %0d) from another pixel",
        entry_q[Half].x,
        entry_q[Half].y
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   output_formed && !partner_inside |-> !centre_inv_right)
  else $error("tmk_cwgt_hweight: right flag on an output without a partner");
`endif

endmodule
