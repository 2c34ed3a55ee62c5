// One upper path of SGM mode: path 1 from the upper left, 2 from above, 3 from
// the upper right.
//
// The path vectors of the row above sit in one single-port RAM (two groups to a
// word) and their per-column minima in another. Both RAMs read in one cycle and
// write in the next, whatever the input does. Reads run ahead of the input in
// tmk_sgm_prefetch, and each group is taken only once the words it needs are
// queued, so L_r leaves exactly SgmPathLatency cycles after the take. Path 1
// holds a pixel's vector until the next pixel has read that column of the row
// above, then writes it.
module tmk_sgm_path
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t    Cfg  = TmkDefaultCfg,
    parameter int unsigned Path = 2
) (
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the frame size, ndisp, the mode and the penalties are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           frame_start_i,
    input  logic                           frame_abort_i,
    output logic                           ready_o,
    input  logic                           take_i,
    input  tmk_sgm_group_t                 group_i,
    output sgm_path_t      [LaneCount-1:0] path_o,
    output logic                           path_valid_o
);

  localparam int unsigned Lanes = LaneCount;
  localparam int unsigned ColumnWords = Cfg.MaxDisp / (2 * Lanes);
  localparam int unsigned WordIndexWidth = (ColumnWords > 1) ? $clog2(ColumnWords) : 1;
  localparam int unsigned ColumnWidth = $clog2(Cfg.MaxWidth);
  localparam int unsigned PathDepth = Cfg.MaxWidth * ColumnWords;
  localparam int unsigned PathAddressWidth = $clog2(PathDepth);
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned WriteDepth = 1;
  // L_r is registered two cycles after the take, written from the line at
  // take + 4 and leaves at take + SgmPathLatency
  localparam int unsigned LineStages = SgmPathLatency - 1;
  localparam int unsigned WriteStage = 2;
  localparam int unsigned ControlStages = WriteStage + 2;

  if (Path < 1 || Path > 3 || Cfg.Lanes != LaneCount ||
      Cfg.MaxDisp / LaneCount != 2 ** GroupWidth || 2 ** WordIndexWidth != ColumnWords ||
      ColumnWidth + WordIndexWidth != PathAddressWidth || ColumnWidth > CoordWidth ||
      LineStages <= WriteStage) begin : gen_config_check
    $error("tmk_sgm_path: configuration does not match the package widths");
  end

  typedef sgm_path_t [Lanes-1:0] vector_t;
  typedef vector_t [1:0] word_t;
  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [PathAddressWidth-1:0] path_address_t;
  typedef logic [ColumnWidth-1:0] column_t;
  typedef logic [SgmPathWidth:0] wide_t;

  typedef struct packed {
    logic        group_first;
    logic        group_odd;
    logic        word_end;
    logic        pixel_end;
    logic        write;
    column_t     column;
    word_index_t word;
  } control_t;

  typedef struct packed {
    path_address_t address;
    word_t         data;
    logic          has_minimum;
    sgm_path_t     minimum;
  } write_t;

  logic flush;
  assign flush = frame_start_i || frame_abort_i;

  // Frame constants
  logic active_q;
  logic [GroupWidth-1:0] group_max_q;
  coord_t column_max_q;
  coord_t row_max_q;
  word_index_t word_max;
  wide_t penalty_small;
  wide_t penalty_large;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      group_max_q  <= '0;
      column_max_q <= '0;
      row_max_q    <= '0;
    end else if (frame_start_i) begin
      active_q     <= cfg_i.sgm_enable;
      group_max_q  <= GroupWidth'(cfg_i.ndisp[DispWidth:LaneWidth] - 1'b1);
      column_max_q <= cfg_i.width - 1'b1;
      row_max_q    <= cfg_i.height - 1'b1;
    end else if (frame_abort_i) begin
      active_q <= 1'b0;
    end
  end

  assign word_max      = word_index_t'(group_max_q >> 1);
  assign penalty_small = wide_t'(cfg_i.sgm_p1);
  assign penalty_large = wide_t'(cfg_i.sgm_p2);

  // Fixed memory slots
  logic slot_q;
  logic read_slot;
  logic write_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
    end else begin
      slot_q <= !slot_q;
    end
  end

  assign read_slot  = !slot_q;
  assign write_slot = slot_q;

  // Position of the next group taken
  logic [GroupWidth-1:0] take_group_q;
  coord_t take_column_q;
  coord_t take_row_q;
  logic group_last;
  logic column_first;
  logic column_last;
  logic pixel_start;
  logic word_end;
  logic pixel_write;

  assign group_last   = take_group_q == group_max_q;
  assign column_first = take_column_q == '0;
  assign column_last  = take_column_q == column_max_q;
  assign word_end     = take_group_q[0] || group_last;

  // A pixel whose predecessor lies outside the frame starts from C and reads nothing
  if (Path == 1) begin : gen_start_left
    assign pixel_start = take_row_q == '0 || column_first;
    assign pixel_write = take_row_q != row_max_q && !column_first;
  end else if (Path == 2) begin : gen_start_above
    assign pixel_start = take_row_q == '0;
    assign pixel_write = take_row_q != row_max_q;
  end else begin : gen_start_right
    assign pixel_start = take_row_q == '0 || column_last;
    assign pixel_write = take_row_q != row_max_q && !column_first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_group_q  <= '0;
      take_column_q <= '0;
      take_row_q    <= '0;
    end else if (flush) begin
      take_group_q  <= '0;
      take_column_q <= '0;
      take_row_q    <= '0;
    end else if (take_i) begin
      if (!group_last) begin
        take_group_q <= take_group_q + 1'b1;
      end else begin
        take_group_q <= '0;
        if (!column_last) begin
          take_column_q <= take_column_q + 1'b1;
        end else begin
          take_column_q <= '0;
          take_row_q    <= take_row_q + 1'b1;
        end
      end
    end
  end

  // Prefetch queue
  word_t head_data;
  sgm_path_t next_lane;
  sgm_path_t head_minimum;
  logic [PrefetchCountWidth-1:0] prefetch_count;
  logic prefetch_read;
  coord_t read_column;
  word_index_t read_word;
  word_t read_data;
  sgm_path_t read_minimum;
  logic write_issue;
  logic pop;

  assign pop = take_i && !pixel_start && word_end;

  tmk_sgm_prefetch #(
      .Cfg  (Cfg),
      .Path (Path),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (frame_start_i && cfg_i.sgm_enable && cfg_i.height > coord_t'(1)),
      .flush_i       (flush),
      .enable_i      (active_q),
      .column_max_i  (column_max_q),
      .row_max_i     (row_max_q),
      .word_max_i    (word_max),
      .read_slot_i   (read_slot),
      .write_done_i  (write_issue),
      .read_o        (prefetch_read),
      .read_column_o (read_column),
      .read_word_o   (read_word),
      .read_data_i   (read_data),
      .read_minimum_i(read_minimum),
      .pop_i         (pop),
      .head_data_o   (head_data),
      .head_minimum_o(head_minimum),
      .next_lane_o   (next_lane),
      .count_o       (prefetch_count)
  );

  // Take control
  logic words_ready;
  logic word_end_q;

  assign words_ready = pixel_start || ((take_group_q[0] && !group_last) ?
      prefetch_count >= PrefetchCountWidth'(2) : prefetch_count != '0);

  // Words end at most every other cycle, so the write slots keep up
  assign ready_o = active_q && words_ready && !(word_end_q && word_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_end_q <= 1'b0;
    end else if (flush) begin
      word_end_q <= 1'b0;
    end else begin
      word_end_q <= take_i && word_end;
    end
  end

  // Lane 15 of the word before and the minimum M_r(q) of the pixel
  sgm_path_t lane_below_q;
  sgm_path_t pixel_minimum_q;

  always_ff @(posedge clk_i) begin
    if (pop) begin
      lane_below_q <= head_data[1][Lanes-1];
    end
    if (take_i && take_group_q == '0) begin
      pixel_minimum_q <= head_minimum;
    end
  end

  // min(A_r, M_r + P2) from the queued words
  vector_t previous;
  sgm_path_t below;
  sgm_path_t above;
  logic has_below;
  logic has_above;
  sgm_path_t minimum;
  wide_t minimum_bound;
  vector_t best;

  assign previous      = head_data[take_group_q[0]];
  assign below         = take_group_q[0] ? head_data[0][Lanes-1] : lane_below_q;
  assign above         = take_group_q[0] ? next_lane : head_data[1][0];
  assign has_below     = take_group_q != '0;
  assign has_above     = !group_last;
  assign minimum       = (take_group_q == '0) ? head_minimum : pixel_minimum_q;
  assign minimum_bound = wide_t'(minimum) + penalty_large;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      wide_t own;
      wide_t lower;
      wide_t upper;
      wide_t nearest;
      wide_t step;

      own   = wide_t'(previous[l]);
      lower = '1;
      upper = '1;
      if (l > 0) begin
        lower = wide_t'(previous[l-1]) + penalty_small;
      end else if (has_below) begin
        lower = wide_t'(below) + penalty_small;
      end
      if (l < Lanes - 1) begin
        upper = wide_t'(previous[l+1]) + penalty_small;
      end else if (has_above) begin
        upper = wide_t'(above) + penalty_small;
      end

      nearest = (own < minimum_bound) ? own : minimum_bound;
      step    = (lower < upper) ? lower : upper;
      // At most L_r(q, d), so it fits the path width
      best[l] = SgmPathWidth'((nearest < step) ? nearest : step);
    end
  end

  // Stage 1, a start pixel takes A = M = 0 so that L_r = C
  vector_t best_q;
  sgm_cost_t [Lanes-1:0] cost_q;
  sgm_path_t minimum_q;
  control_t control;
  control_t [ControlStages-1:0] control_q;

  assign control.group_first = take_group_q == '0;
  assign control.group_odd = take_group_q[0];
  assign control.word_end = word_end;
  assign control.pixel_end = group_last;
  assign control.write = pixel_write;
  assign control.column = (Path == 1) ? column_t'(take_column_q - 1'b1) : column_t'(take_column_q);
  assign control.word = word_index_t'(take_group_q >> 1);

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      best_q    <= pixel_start ? '0 : best;
      cost_q    <= group_i.cost;
      minimum_q <= pixel_start ? '0 : minimum;
    end
    control_q[0] <= control;
    for (int s = 1; s < ControlStages; s++) begin
      control_q[s] <= control_q[s-1];
    end
  end

  logic [SgmPathLatency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SgmPathLatency-2:0], take_i};
    end
  end

  // Stage 2, L_r = C + min(A_r, M_r + P2) - M_r, then the line to the output
  vector_t [LineStages-1:0] path_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      path_q[0][l] <= SgmPathWidth'(wide_t'(best_q[l]) - wide_t'(minimum_q) + wide_t'(cost_q[l]));
    end
    for (int s = 1; s < LineStages; s++) begin
      path_q[s] <= path_q[s-1];
    end
  end

  assign path_o       = path_q[LineStages-1];
  assign path_valid_o = valid_q[SgmPathLatency-1];

  // Minimum M_r of the pixel over its groups
  sgm_path_t [3:0] quad_q;
  sgm_path_t group_minimum;
  sgm_path_t running_q;

  function automatic sgm_path_t minimum_of_four(input sgm_path_t [3:0] value);
    sgm_path_t low;
    sgm_path_t high;
    low  = (value[0] < value[1]) ? value[0] : value[1];
    high = (value[2] < value[3]) ? value[2] : value[3];
    return (low < high) ? low : high;
  endfunction

  assign group_minimum = minimum_of_four(quad_q);

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < 4; q++) begin
      quad_q[q] <= minimum_of_four(path_q[0][4*q+:4]);
    end
    if (valid_q[WriteStage]) begin
      if (control_q[WriteStage].group_first || group_minimum < running_q) begin
        running_q <= group_minimum;
      end
    end
  end

  // Words of two groups at take + 4
  // The first-group flag ends at the minimum
  /* verilator lint_off UNUSEDSIGNAL */
  control_t write_control;
  /* verilator lint_on UNUSEDSIGNAL */
  logic word_valid;
  vector_t even_q;
  word_t word;

  assign write_control = control_q[WriteStage+1];
  assign word_valid    = valid_q[WriteStage+1] && write_control.word_end;
  assign word[0]       = write_control.group_odd ? even_q : path_q[WriteStage];
  assign word[1]       = write_control.group_odd ? path_q[WriteStage] : '0;

  always_ff @(posedge clk_i) begin
    if (valid_q[WriteStage+1] && !write_control.word_end) begin
      even_q <= path_q[WriteStage];
    end
  end

  write_t write_entry;
  logic   write_push;

  if (Path == 1) begin : gen_held
    // Column x - 1 of the row above is read by pixel x, so the vector of pixel
    // x - 1 is held and written word by word as pixel x forms its own
    word_t [ColumnWords-1:0] held_q;
    sgm_path_t held_minimum_q;

    always_ff @(posedge clk_i) begin
      if (word_valid) begin
        held_q[write_control.word] <= word;
        if (write_control.pixel_end) begin
          held_minimum_q <= running_q;
        end
      end
    end

    assign write_entry.data    = held_q[write_control.word];
    assign write_entry.minimum = held_minimum_q;
  end else begin : gen_direct
    assign write_entry.data    = word;
    assign write_entry.minimum = running_q;
  end

  assign write_entry.address     = {write_control.column, write_control.word};
  assign write_entry.has_minimum = write_control.pixel_end;
  assign write_push              = word_valid && write_control.write;

  // Write queue
  write_t write_head;
  logic write_valid;
  logic write_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WriteDepth+1)-1:0] write_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_issue = write_slot && write_valid;

  tmk_fifo #(
      .Depth  (WriteDepth),
      .entry_t(write_t)
  ) u_write_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .push_i (write_push),
      .data_i (write_entry),
      .full_o (write_full),
      .pop_i  (write_issue),
      .valid_o(write_valid),
      .data_o (write_head),
      .count_o(write_count)
  );

  // Path and minimum memories
  path_address_t read_address;
  path_address_t path_address;
  column_t minimum_address;
  logic path_request;
  logic minimum_request;

  assign read_address = {column_t'(read_column), read_word};
  assign path_request = prefetch_read || write_issue;
  assign path_address = write_issue ? write_head.address : read_address;
  assign minimum_request = (prefetch_read && read_word == '0) ||
      (write_issue && write_head.has_minimum);
  assign minimum_address = write_issue ? write_head.address[PathAddressWidth-1-:ColumnWidth] :
      column_t'(read_column);

  tmk_ram_sp #(
      .Depth(PathDepth),
      .Width($bits(word_t))
  ) u_path_memory (
      .clk_i  (clk_i),
      .req_i  (path_request),
      .we_i   (write_issue),
      .addr_i (path_address),
      .wdata_i(write_head.data),
      .rdata_o(read_data)
  );

  tmk_ram_sp #(
      .Depth(Cfg.MaxWidth),
      .Width(SgmPathWidth)
  ) u_minimum_memory (
      .clk_i  (clk_i),
      .req_i  (minimum_request),
      .we_i   (write_issue),
      .addr_i (minimum_address),
      .wdata_i(write_head.minimum),
      .rdata_o(read_minimum)
  );

  // Assertions
`ifndef SYNTHESIS
  // Take handshake and position
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> ready_o && !flush)
  else $error("tmk_sgm_path: take while not ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> group_i.group == take_group_q && group_i.group_last == group_last &&
    group_i.x == take_column_q && group_i.y == take_row_q)
  else
    $error(
        "tmk_sgm_path: group (%0d, %0d, %0d) out of raster order",
        group_i.x,
        group_i.y,
        group_i.group
    );

  // P2 of each vector in flight
  // The bounds take the P2 that a vector was formed with. Vectors in flight at
  // a frame start leave in its cycle, when cfg_i already holds the next P2.
  logic [SgmPathLatency-1:0][SgmPenaltyWidth-1:0] taken_penalty_q;
  wide_t path_limit;
  wide_t minimum_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_penalty_q <= '0;
    end else begin
      taken_penalty_q <= {taken_penalty_q[SgmPathLatency-2:0], cfg_i.sgm_p2};
    end
  end

  assign path_limit    = wide_t'(CensusPointCount) + wide_t'(taken_penalty_q[SgmPathLatency-1]);
  assign minimum_limit = wide_t'(CensusPointCount) + wide_t'(taken_penalty_q[WriteStage+1]);

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> group_i.cost[l] <= sgm_cost_t'(CensusPointCount))
    else $error("tmk_sgm_path: C = %0d in lane %0d", group_i.cost[l], l);

    // A_r >= M_r(q) holds only if the words and the minimum belong together
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[0] |-> best_q[l] >= minimum_q)
    else $error("tmk_sgm_path: A below M in lane %0d", l);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      path_valid_o |-> path_o[l] <= sgm_path_t'(SgmPathBound) && wide_t'(path_o[l]) <= path_limit)
    else $error("tmk_sgm_path: L %0d beyond its bound in lane %0d", path_o[l], l);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid && write_control.pixel_end |-> wide_t'(running_q) <= minimum_limit)
  else $error("tmk_sgm_path: M %0d beyond its bound", running_q);

  // Queues
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_push |-> !write_full || write_issue)
  else $error("tmk_sgm_path: write queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> prefetch_count != '0)
  else $error("tmk_sgm_path: prefetch queue underflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !active_q |-> !prefetch_read && !write_valid && !write_push)
  else $error("tmk_sgm_path: memory access or queued write outside an SGM frame");

  // Read-before-write order, kept per address as writes and reads of the frame.
  // A read must find exactly one more write than reads (the row above is in,
  // nothing newer), and a write must find the word read as often as written.
  int unsigned path_writes[PathDepth];
  int unsigned path_reads[PathDepth];
  int unsigned minimum_writes[Cfg.MaxWidth];
  int unsigned minimum_reads[Cfg.MaxWidth];

  always_ff @(posedge clk_i) begin
    if (flush) begin
      for (int a = 0; a < PathDepth; a++) begin
        path_writes[a] <= 0;
        path_reads[a]  <= 0;
      end
      for (int a = 0; a < Cfg.MaxWidth; a++) begin
        minimum_writes[a] <= 0;
        minimum_reads[a]  <= 0;
      end
    end else begin
      if (path_request) begin
        if (write_issue) begin
          path_writes[path_address] <= path_writes[path_address] + 1;
        end else begin
          path_reads[path_address] <= path_reads[path_address] + 1;
        end
      end
      if (minimum_request) begin
        if (write_issue) begin
          minimum_writes[minimum_address] <= minimum_writes[minimum_address] + 1;
        end else begin
          minimum_reads[minimum_address] <= minimum_reads[minimum_address] + 1;
        end
      end
    end
  end

  logic path_order;
  logic minimum_order;

  assign path_order = write_issue ? path_writes[path_address] == path_reads[path_address] :
      path_writes[path_address] == path_reads[path_address] + 1;
  assign minimum_order = write_issue ?
      minimum_writes[minimum_address] == minimum_reads[minimum_address] :
      minimum_writes[minimum_address] == minimum_reads[minimum_address] + 1;

  assert property (@(posedge clk_i) disable iff (!rst_ni) path_request && !flush |-> path_order)
  else
    $error(
        "tmk_sgm_path: %s of path word %0d out of order",
        write_issue ? "write" : "read",
        path_address
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    minimum_request && !flush |-> minimum_order)
  else
    $error(
        "tmk_sgm_path: %s of minimum %0d out of order",
        write_issue ? "write" : "read",
        minimum_address
    );

  // Coverage
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    prefetch_count == PrefetchCountWidth'(PrefetchDepth));

  cover property (@(posedge clk_i) disable iff (!rst_ni) write_full && write_push && write_issue);

  cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && take_row_q == '0 && !column_first);

  if (Path == 1) begin : gen_cover_left
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && take_row_q != '0 && column_first);
  end

  if (Path == 3) begin : gen_cover_right
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && take_row_q != '0 && column_last);
  end
`endif

endmodule
