// Horizontal weight codes over a 31-step window of centre pixels
//
// The centre pixel of every column step enters a 31-step window, whose middle
// entry is the output pixel of the step, and the horizontal codes are taken
// between that pixel and every entry of its own row. Each entry carries its
// row, so entries of the neighbouring row, phantoms and the empty entries at
// the frame start weigh 0. The window follows the column handshake of
// tmk_cwgt_vweight and keeps its stages in step with that part's stages.
module tmk_cwgt_hweight
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Only the weight shift and table are used here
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

  logic                        enable;
  logic                        accept;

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
      out_inv_right_q <= entry_valid_q[Half] && entry_q[Half].inv_right;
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
`endif

endmodule
