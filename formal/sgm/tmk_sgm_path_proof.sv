// Proof harness of the access order of an upper-path memory of SGM mode
module tmk_sgm_path_proof
  import tmk_pkg::*;
#(
    parameter int unsigned Path        = 2,
    // Columns of the memories, and the frame sizes taken at each frame start
    parameter int unsigned Columns     = 4,
    parameter int unsigned MinWidth    = 2,
    parameter int unsigned MinRows     = 1,
    parameter int unsigned Rows        = 3,
    // tmk_sgm_path takes its group index width from the package, so the
    // levels stay at the shipping 128 and only the frame shrinks
    parameter int unsigned MaxDisp     = 128,
    parameter int unsigned MinLevels   = 16,
    parameter int unsigned MaxLevels   = MaxDisp,
    // A running frame with groups left never holds ready low this long
    parameter int unsigned StallCycles = 16,
    // Whole frames in a row that the first cover asks for
    parameter int unsigned CoverFrames = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            frame_start_i,
    input logic                            frame_abort_i,
    input logic                            sgm_i,
    input coord_t                          width_i,
    input coord_t                          height_i,
    input logic      [        DispWidth:0] ndisp_i,
    input logic                            take_i,
    input sgm_cost_t [      LaneCount-1:0] cost_i,
    input logic      [SgmPenaltyWidth-1:0] p1_i,
    input logic      [SgmPenaltyWidth-1:0] p2_i
);

  localparam int unsigned MaxGroups = MaxDisp / LaneCount;
  localparam int unsigned ColumnWords = MaxDisp / (2 * LaneCount);
  localparam int unsigned Words = Columns * ColumnWords;
  localparam int unsigned ColumnBits = $clog2(Columns);
  localparam int unsigned RowBits = $clog2(Rows + 1);
  localparam int unsigned GroupBits = $clog2(MaxGroups + 1);
  localparam int unsigned StuckBits = $clog2(StallCycles + 1);
  localparam int unsigned WordBits = (Words > 1) ? $clog2(Words) : 1;

  function automatic tmk_cfg_t proof_cfg();
    tmk_cfg_t cfg = TmkDefaultCfg;
    cfg.MaxWidth  = Columns;
    cfg.MaxHeight = Rows;
    cfg.MaxDisp   = MaxDisp;
    return cfg;
  endfunction

  localparam tmk_cfg_t ProofCfg = proof_cfg();

  // Frame configuration: free at a frame start and in reset, held otherwise.
  // The penalties and the costs reach only the data path, which no property
  // reads, so they stay free in every cycle.
  logic [ColumnBits:0] width;
  logic [RowBits-1:0] height;
  logic [GroupBits-1:0] groups;
  logic sgm_q;
  logic [ColumnBits:0] width_q;
  logic [RowBits-1:0] height_q;
  logic [GroupBits-1:0] groups_q;
  logic cfg_held;

  assign width  = (ColumnBits + 1)'(width_i);
  assign height = RowBits'(height_i);
  assign groups = GroupBits'(ndisp_i >> LaneWidth);

  always_ff @(posedge clk_i) begin
    sgm_q    <= sgm_i;
    width_q  <= width;
    height_q <= height;
    groups_q <= groups;
  end

  assign cfg_held = (sgm_i == sgm_q) && (width == width_q) && (height == height_q) &&
      (groups == groups_q);

  tmk_frame_cfg_t cfg;

  always_comb begin
    cfg            = '0;
    cfg.width      = width_i;
    cfg.height     = height_i;
    cfg.ndisp      = ndisp_i;
    cfg.sgm_enable = sgm_i;
    cfg.sgm_p1     = p1_i;
    cfg.sgm_p2     = p2_i;
  end

  // Groups in raster order (y, x, g) from each frame start
  logic running_q;
  logic done_q;
  logic [RowBits-1:0] in_y_q;
  logic [ColumnBits:0] in_x_q;
  logic [GroupBits-1:0] in_g_q;
  logic group_last;
  logic pixel_last;
  logic frame_last;
  tmk_sgm_group_t group;

  assign group_last = in_g_q == groups - 1'b1;
  assign pixel_last = group_last && (in_x_q == width - 1'b1);
  assign frame_last = pixel_last && (in_y_q == height - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      done_q    <= 1'b0;
      in_y_q    <= '0;
      in_x_q    <= '0;
      in_g_q    <= '0;
    end else if (frame_abort_i) begin
      running_q <= 1'b0;
      done_q    <= 1'b0;
    end else if (frame_start_i) begin
      running_q <= 1'b1;
      done_q    <= 1'b0;
      in_y_q    <= '0;
      in_x_q    <= '0;
      in_g_q    <= '0;
    end else if (take_i) begin
      if (frame_last) begin
        running_q <= 1'b0;
        done_q    <= 1'b1;
      end else if (pixel_last) begin
        in_g_q <= '0;
        in_x_q <= '0;
        in_y_q <= in_y_q + 1'b1;
      end else if (group_last) begin
        in_g_q <= '0;
        in_x_q <= in_x_q + 1'b1;
      end else begin
        in_g_q <= in_g_q + 1'b1;
      end
    end
  end

  always_comb begin
    group.cost       = cost_i;
    group.group      = GroupWidth'(in_g_q);
    group.group_last = group_last;
    group.x          = coord_t'(in_x_q);
    group.y          = coord_t'(in_y_q);
  end

  // Path module under proof
  logic ready;
  sgm_path_t [LaneCount-1:0] path;
  logic path_valid;

  tmk_sgm_path #(
      .Cfg (ProofCfg),
      .Path(Path)
  ) u_path (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .ready_o      (ready),
      .take_i       (take_i),
      .group_i      (group),
      .path_o       (path),
      .path_valid_o (path_valid)
  );

  // Accesses of the two memories of the path
  logic vector_read;
  logic vector_write;
  logic [WordBits-1:0] vector_word;
  logic minimum_read;
  logic minimum_write;
  logic [ColumnBits-1:0] minimum_column;

  assign vector_read = u_path.u_path_memory.req_i && !u_path.u_path_memory.we_i;
  assign vector_write = u_path.u_path_memory.req_i && u_path.u_path_memory.we_i;
  assign vector_word = WordBits'(u_path.u_path_memory.addr_i);
  assign minimum_read = u_path.u_minimum_memory.req_i && !u_path.u_minimum_memory.we_i;
  assign minimum_write = u_path.u_minimum_memory.req_i && u_path.u_minimum_memory.we_i;
  assign minimum_column = ColumnBits'(u_path.u_minimum_memory.addr_i);

  // Columns that no pixel of this path reads: the left predecessor of column
  // 0 is outside for path 3, and path 1 never reads column W-1
  function automatic logic column_read(input logic [ColumnBits:0] column);
    if (Path == 1) begin
      return column != width - 1'b1;
    end else if (Path == 3) begin
      return column != '0;
    end
    return 1'b1;
  endfunction

  logic [ColumnBits:0] vector_column;
  logic [ColumnBits:0] minimum_column_wide;

  assign vector_column = (ColumnBits + 1)'(vector_word / WordBits'(ColumnWords));
  assign minimum_column_wide = (ColumnBits + 1)'(minimum_column);

  // A word holds a write of this frame that no read has returned yet. A read
  // must find its word so, because the row above wrote it and nothing read it
  // since, and a write must find it not so, because the row it serves has
  // read it, unless no pixel reads that column.
  logic [Words-1:0] vector_held_q;
  logic [Columns-1:0] minimum_held_q;
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_held_q  <= '0;
      minimum_held_q <= '0;
      active_q       <= 1'b0;
    end else if (frame_start_i) begin
      vector_held_q  <= '0;
      minimum_held_q <= '0;
      active_q       <= sgm_i;
    end else begin
      if (frame_abort_i) begin
        active_q <= 1'b0;
      end
      if (vector_write) begin
        vector_held_q[vector_word] <= 1'b1;
      end else if (vector_read) begin
        vector_held_q[vector_word] <= 1'b0;
      end
      if (minimum_write) begin
        minimum_held_q[minimum_column] <= 1'b1;
      end else if (minimum_read) begin
        minimum_held_q[minimum_column] <= 1'b0;
      end
    end
  end

  logic vector_read_ok;
  logic vector_write_ok;
  logic minimum_read_ok;
  logic minimum_write_ok;
  logic place_ok;

  assign vector_read_ok = !vector_read || (vector_held_q[vector_word] && column_read(
      vector_column
  ));
  assign vector_write_ok = !vector_write || !vector_held_q[vector_word] || !column_read(
      vector_column
  );
  assign minimum_read_ok = !minimum_read || (minimum_held_q[minimum_column] && column_read(
      minimum_column_wide
  ));
  assign minimum_write_ok = !minimum_write || !minimum_held_q[minimum_column] || !column_read(
      minimum_column_wide
  );

  // Every access lies in a frame of SGM mode, inside the frame's columns and
  // the words of its level count
  assign place_ok = (!(u_path.u_path_memory.req_i || u_path.u_minimum_memory.req_i) || active_q) &&
      (!u_path.u_path_memory.req_i || ((32'(vector_word) < Words) &&
      (vector_column < width) &&
      (32'(vector_word % WordBits'(ColumnWords)) < (32'(groups) + 1) / 2))) &&
      (!u_path.u_minimum_memory.req_i || (minimum_column_wide < width));

  // Cycles of a running frame with groups left and ready low
  logic [StuckBits-1:0] stuck_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_q <= '0;
    end else if (frame_start_i || frame_abort_i || !running_q || !sgm_i || ready) begin
      stuck_q <= '0;
    end else if (stuck_q != '1) begin
      stuck_q <= stuck_q + 1'b1;
    end
  end

  // Whole frames of SGM mode, and a whole frame after a frame start or an
  // abort that dropped groups already taken
  logic [1:0] frames_q;
  logic holds_data;
  logic started_over_q;
  logic aborted_q;

  assign holds_data = running_q && sgm_i && ((in_y_q != '0) || (in_x_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q       <= '0;
      started_over_q <= 1'b0;
      aborted_q      <= 1'b0;
    end else begin
      if (take_i && frame_last && sgm_i && (height > RowBits'(2)) && !frame_abort_i && !frame_start_i) begin
        frames_q <= (frames_q == '1) ? frames_q : frames_q + 1'b1;
      end
      if (frame_start_i && !frame_abort_i && holds_data) begin
        started_over_q <= 1'b1;
      end
      if (frame_abort_i && holds_data) begin
        aborted_q <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle, anything after it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The contract of tmk_sgm: a legal frame size, stable through the frame,
  // and a group taken only in SGM mode, in a running frame, while ready, and
  // never in the cycle of a frame start or an abort
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else if (rst_ni && !frame_start_i) begin
      assume (cfg_held);
    end
    assume ((width_i >= coord_t'(MinWidth)) && (width_i <= coord_t'(Columns)));
    assume ((height_i >= coord_t'(MinRows)) && (height_i <= coord_t'(Rows)));
    assume ((ndisp_i >= (DispWidth + 1)'(MinLevels)) &&
            (ndisp_i <= (DispWidth + 1)'(MaxLevels)) && (ndisp_i[LaneWidth-1:0] == '0));
    if (take_i) begin
      assume (running_q && sgm_i && ready && !frame_start_i && !frame_abort_i);
    end
  end

  // An access in the cycle of a frame start belongs to the frame that ends
  // there, whose order is dropped with it, so it is not checked
  always_comb begin
    if (rst_ni && !frame_start_i) begin
      assert (vector_read_ok);
      assert (vector_write_ok);
      assert (minimum_read_ok);
      assert (minimum_write_ok);
      assert (place_ok);
    end
    if (rst_ni) begin
      assert (stuck_q < StuckBits'(StallCycles));
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (frames_q == 2'(CoverFrames));
      cover (started_over_q && done_q);
      cover (aborted_q && done_q);
    end
  end

`else
  // The same checks as concurrent assertions for the Verilator run
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !frame_start_i |-> vector_read_ok && minimum_read_ok)
  else $error("tmk_sgm_path_proof: read of a word whose write of the row above is not done");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !frame_start_i |-> vector_write_ok && minimum_write_ok)
  else $error("tmk_sgm_path_proof: write over a word before its read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !frame_start_i |-> place_ok)
  else $error("tmk_sgm_path_proof: access outside the frame's words or outside SGM mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni) stuck_q < StuckBits'(StallCycles))
  else $error("tmk_sgm_path_proof: ready low too long");
`endif

endmodule
