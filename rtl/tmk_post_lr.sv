// Left-right check
//
// Final right disparities go into a 256-entry history indexed by raster
// position, and each left result waits until right pixel x - o of its row has
// arrived, or leaves at once when x < o, where it has no candidate. A stored
// right result is taken only while it is at most 128 positions past that
// pixel, and a left result reads at most 127 positions before it, so no entry
// is overwritten while it is still needed. Right pixels W - o to W - 1 are
// counted but neither stored nor held back, because no left pixel reads them.
module tmk_post_lr
  import tmk_pkg::*;
#(
    parameter int unsigned HistoryDepth = 256,
    parameter int unsigned DelayDepth   = 256
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    input  logic                                   drop_i,
    input  coord_t                                 width_i,
    input  coord_t                                 height_i,
    // The window size is read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [          DispWidth:0] ndisp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [SearchOffsetWidth-1:0] offset_i,
    input  logic                                   lr_enable_i,
    input  logic           [        DispWidth-1:0] lr_threshold_i,
    input  tmk_left_res_t                          left_i,
    input  logic                                   left_valid_i,
    output logic                                   left_ready_o,
    input  tmk_right_res_t                         right_i,
    input  logic                                   right_valid_i,
    output logic                                   right_ready_o,
    output logic           [     OutDispWidth-1:0] disp_o,
    output logic           [        ConfWidth-1:0] conf_o,
    output coord_t                                 x_o,
    output coord_t                                 y_o,
    output logic                                   last_o,
    output logic                                   valid_o,
    input  logic                                   ready_i
);

  localparam int unsigned IndexWidth = $clog2(HistoryDepth);
  localparam int unsigned TagWidth = 2;
  localparam int unsigned LeadLimit = HistoryDepth / 2;
  // Two bits above the index, so a lead between -2 and +2 histories never wraps
  localparam int unsigned PositionWidth = IndexWidth + 2;

  typedef logic [FullDispWidth-1:0] disp_t;
  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [CoordWidth:0] column_sum_t;

  typedef struct packed {
    logic [OutDispWidth-1:0] disp;
    disp_t                   d1;
    logic [ConfWidth-1:0]    conf;
    logic                    invalid;
  } delay_t;

  typedef struct packed {
    disp_t               disp;
    logic                inv_right;
    logic [TagWidth-1:0] tag;
  } history_t;

  // Delay FIFO
  delay_t delay_in;
  delay_t head;
  logic   head_valid;
  logic   head_pop;
  logic   delay_ready;

  assign delay_in = '{
          disp: left_i.disp,
          d1: left_i.d1,
          conf: left_i.conf,
          invalid: left_i.invalid
      };
  assign left_ready_o = delay_ready || drop_i;

  tmk_post_delay #(
      .Depth(DelayDepth),
      .Width($bits(delay_t))
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i || drop_i),
      .data_i (delay_in),
      .valid_i(left_valid_i && !drop_i),
      .ready_o(delay_ready),
      .data_o (head),
      .valid_o(head_valid),
      .ready_i(head_pop)
  );

  // Right pixels matched by no left pixel of their row
  coord_t right_x_q;
  logic   right_tail;

  assign right_tail = (column_sum_t'(right_x_q) + column_sum_t'(offset_i)) >=
      column_sum_t'(width_i);

  // History, written in raster order
  history_t [HistoryDepth-1:0] history_q;
  position_t right_count_q;
  position_t left_count_q;
  position_t base_q;
  position_t lead;
  logic lead_ok;
  logic right_take;

  // base_q is the position of right pixel x - o for the next left result,
  // or the row start while x < o
  assign lead = right_count_q - base_q;
  assign lead_ok = $signed(lead) <= $signed(PositionWidth'(LeadLimit));
  assign right_ready_o = drop_i || right_tail || lead_ok;
  assign right_take = right_valid_i && right_ready_o && !drop_i;

  always_ff @(posedge clk_i) begin
    if (right_take && !right_tail) begin
      history_q[right_count_q[IndexWidth-1:0]] <= '{
          disp: right_i.disp,
          inv_right: right_i.inv_right,
          tag: right_i.y[TagWidth-1:0]
      };
    end
  end

  // Check one left result
  coord_t x_q;
  coord_t y_q;
  coord_t x_next;
  logic row_end;
  logic out_valid_q;
  logic no_candidate;
  logic partner_final;
  logic advance;
  history_t partner;
  disp_t distance;
  logic invalid;

  assign row_end = x_q == width_i - 1'b1;
  assign x_next = row_end ? '0 : x_q + 1'b1;
  assign no_candidate = x_q < coord_t'(offset_i);
  assign partner_final = $signed(lead) > $signed(PositionWidth'(0));

  assign advance = head_valid && (no_candidate || partner_final) && (!out_valid_q || ready_i) &&
      !drop_i;
  assign head_pop = advance;
  assign partner = history_q[left_count_q[IndexWidth-1:0]-IndexWidth'(head.d1)];
  assign distance = (head.d1 > partner.disp) ? head.d1 - partner.disp : partner.disp - head.d1;
  assign invalid = head.invalid || no_candidate || partner.inv_right ||
      (lr_enable_i && (distance > disp_t'(lr_threshold_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_count_q <= '0;
      right_x_q     <= '0;
      left_count_q  <= '0;
      base_q        <= '0;
      x_q           <= '0;
      y_q           <= '0;
      out_valid_q   <= 1'b0;
    end else if (flush_i || drop_i) begin
      right_count_q <= '0;
      right_x_q     <= '0;
      left_count_q  <= '0;
      base_q        <= '0;
      x_q           <= '0;
      y_q           <= '0;
      out_valid_q   <= 1'b0;
    end else begin
      if (right_take) begin
        right_count_q <= right_count_q + 1'b1;
        right_x_q     <= (right_x_q == width_i - 1'b1) ? '0 : right_x_q + 1'b1;
      end
      if (advance) begin
        left_count_q <= left_count_q + 1'b1;
        x_q          <= x_next;
        if (row_end) begin
          y_q    <= y_q + 1'b1;
          base_q <= left_count_q + 1'b1;
        end else if (x_next > coord_t'(offset_i)) begin
          base_q <= base_q + 1'b1;
        end
        out_valid_q <= 1'b1;
      end else if (ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      disp_o <= invalid ? DispInvalid : head.disp;
      conf_o <= invalid ? '0 : head.conf;
      x_o    <= x_q;
      y_o    <= y_q;
      last_o <= row_end && (y_q == height_i - 1'b1);
    end
  end

  assign valid_o = out_valid_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned DispCodeMax = 16 * (SearchRange - 1);

  coord_t left_x_q;
  coord_t left_y_q;
  coord_t right_row_q;
  int width;
  int offset;
  int window_top;
  int right_position;
  int head_position;
  int head_base;
  int oldest_needed;
  bit left_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_x_q    <= '0;
      left_y_q    <= '0;
      right_row_q <= '0;
    end else if (flush_i || drop_i) begin
      left_x_q    <= '0;
      left_y_q    <= '0;
      right_row_q <= '0;
    end else begin
      if (left_valid_i && left_ready_o) begin
        left_x_q <= (left_x_q == width_i - 1'b1) ? '0 : left_x_q + 1'b1;
        left_y_q <= (left_x_q == width_i - 1'b1) ? left_y_q + 1'b1 : left_y_q;
      end
      if (right_take && right_x_q == width_i - 1'b1) begin
        right_row_q <= right_row_q + 1'b1;
      end
    end
  end

  // Raster positions at full width, beside the modular counters
  always_comb begin
    width = int'(width_i);
    offset = int'(offset_i);
    window_top = offset + int'(ndisp_i) - 1;
    right_position = int'(right_row_q) * width + int'(right_x_q);
    head_position = int'(y_q) * width + int'(x_q);
    head_base = head_position - ((int'(x_q) < offset) ? int'(x_q) : offset);
    // x - d1 >= max(0, x - o - D + 1) for a left pixel with a candidate
    oldest_needed = head_base;
    if (int'(x_q) >= window_top) begin
      oldest_needed = head_base - (int'(ndisp_i) - 1);
    end else if (int'(x_q) >= offset) begin
      oldest_needed = int'(y_q) * width;
    end
    left_window = int'(left_i.x) >= offset;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      left_valid_i && left_ready_o |-> left_i.x == left_x_q && left_i.y == left_y_q)
  else $error("tmk_post_lr: left result out of raster order");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      left_valid_i && left_ready_o |->
      left_i.frame_last == (left_i.x == width_i - 1'b1 && left_i.y == height_i - 1'b1))
  else $error("tmk_post_lr: left frame end flag out of place");

  // A winner lies in the window and matches a right pixel inside the frame
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      left_valid_i && left_ready_o && left_window |->
      int'(left_i.d1) >= offset && int'(left_i.d1) <= window_top &&
      int'(left_i.d1) <= int'(left_i.x))
  else $error("tmk_post_lr: left winner outside the window");

  // 8.4 code of a valid result, at most 0x0FF0
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      left_valid_i && left_ready_o && left_window && !left_i.invalid |->
      int'(left_i.disp) >= 16 * offset && int'(left_i.disp) <= 16 * window_top &&
      int'(left_i.disp) <= DispCodeMax)
  else $error("tmk_post_lr: left disparity code out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      right_take |->
      right_i.frame_last == (right_i.x == width_i - 1'b1 && right_i.y == height_i - 1'b1))
  else $error("tmk_post_lr: right frame end flag out of place");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      right_take |-> right_i.x == right_x_q && right_i.y == right_row_q)
  else $error("tmk_post_lr: right result out of raster order");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      right_take && right_tail |-> right_i.inv_right)
  else $error("tmk_post_lr: right pixel past W - o not invalid");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      right_take && !right_tail |->
      int'(right_i.disp) >= offset && int'(right_i.disp) <= window_top &&
      int'(right_i.x) + int'(right_i.disp) <= width - 1)
  else $error("tmk_post_lr: right disparity outside the window");

  // Release rule: x >= o waits for right pixel x - o of its row, x < o leaves at once
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      advance && !no_candidate |-> right_position > head_position - offset)
  else $error("tmk_post_lr: left result released before its right pixel");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      head_valid && no_candidate && (!out_valid_q || ready_i) |-> advance)
  else $error("tmk_post_lr: left result without a candidate held");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      head_valid && !no_candidate && (!out_valid_q || ready_i) &&
      right_position > head_position - offset |-> advance)
  else $error("tmk_post_lr: left result held after its right pixel");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      int'(x_q) < offset |-> no_candidate)
  else $error("tmk_post_lr: release at once missed");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      advance && !no_candidate |-> partner.tag == y_q[TagWidth-1:0] &&
      int'(head.d1) >= offset && int'(head.d1) <= int'(x_q))
  else $error("tmk_post_lr: right partner of another row");

  // The modular lead equals the full one wherever a real right pixel exists
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      width > offset |-> int'($signed(
      lead
  )) == right_position - head_base)
  else $error("tmk_post_lr: lead counter wrapped");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      left_count_q == position_t'(head_position) && base_q == position_t'(head_base))
  else $error("tmk_post_lr: left position counters out of step");

  // A stored right result never replaces an entry that a waiting left result can read
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      right_take && !right_tail && width > offset |->
      right_position - oldest_needed < int'(HistoryDepth))
  else $error("tmk_post_lr: history entry overwritten while needed");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      valid_o && !ready_i |=> valid_o && $stable(
      disp_o
  ) && $stable(
      conf_o
  ) && $stable(
      x_o
  ))
  else $error("tmk_post_lr: output changed before ready");
`endif

endmodule
