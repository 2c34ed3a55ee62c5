// Left-right check
//
// Final right disparities go into a 256-entry history indexed by raster
// position, and each left result waits until the right result of its own
// position has arrived. A right result is taken only while it is at most 128
// positions ahead of the next left result, so it never overwrites an entry
// that a waiting left result still needs.
module tmk_post_lr
  import tmk_pkg::*;
#(
    parameter int unsigned HistoryDepth = 256,
    parameter int unsigned DelayDepth   = 256
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    input  logic                              drop_i,
    input  coord_t                            width_i,
    input  coord_t                            height_i,
    input  logic                              lr_enable_i,
    input  logic           [   DispWidth-1:0] lr_threshold_i,
    input  tmk_left_res_t                     left_i,
    input  logic                              left_valid_i,
    output logic                              left_ready_o,
    input  tmk_right_res_t                    right_i,
    input  logic                              right_valid_i,
    output logic                              right_ready_o,
    output logic           [OutDispWidth-1:0] disp_o,
    output logic           [   ConfWidth-1:0] conf_o,
    output coord_t                            x_o,
    output coord_t                            y_o,
    output logic                              last_o,
    output logic                              valid_o,
    input  logic                              ready_i
);

  localparam int unsigned IndexWidth = $clog2(HistoryDepth);
  localparam int unsigned TagWidth = 2;
  localparam int unsigned LeadLimit = HistoryDepth / 2;

  typedef logic [DispWidth-1:0] disp_t;
  typedef logic [IndexWidth:0] position_t;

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

  // History, written in raster order
  history_t [HistoryDepth-1:0] history_q;
  position_t right_count_q;
  position_t left_count_q;
  position_t lead;
  logic right_take;

  assign lead = right_count_q - left_count_q;
  assign right_ready_o = drop_i || (lead <= position_t'(LeadLimit));
  assign right_take = right_valid_i && right_ready_o && !drop_i;

  always_ff @(posedge clk_i) begin
    if (right_take) begin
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
  logic out_valid_q;
  logic advance;
  history_t partner;
  disp_t distance;
  logic invalid;

  assign advance = head_valid && (lead != '0) && (!out_valid_q || ready_i) && !drop_i;
  assign head_pop = advance;
  assign partner = history_q[left_count_q[IndexWidth-1:0]-IndexWidth'(head.d1)];
  assign distance = (head.d1 > partner.disp) ? head.d1 - partner.disp : partner.disp - head.d1;
  assign invalid  = head.invalid || partner.inv_right ||
      (lr_enable_i && (distance > lr_threshold_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_count_q <= '0;
      left_count_q  <= '0;
      x_q           <= '0;
      y_q           <= '0;
      out_valid_q   <= 1'b0;
    end else if (flush_i || drop_i) begin
      right_count_q <= '0;
      left_count_q  <= '0;
      x_q           <= '0;
      y_q           <= '0;
      out_valid_q   <= 1'b0;
    end else begin
      if (right_take) begin
        right_count_q <= right_count_q + 1'b1;
      end
      if (advance) begin
        left_count_q <= left_count_q + 1'b1;
        if (x_q == width_i - 1'b1) begin
          x_q <= '0;
          y_q <= y_q + 1'b1;
        end else begin
          x_q <= x_q + 1'b1;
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
      last_o <= (x_q == width_i - 1'b1) && (y_q == height_i - 1'b1);
    end
  end

  assign valid_o = out_valid_q;

  // Assertions
`ifndef SYNTHESIS
  coord_t left_x_q;
  coord_t left_y_q;
  coord_t right_x_q;
  coord_t right_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_x_q  <= '0;
      left_y_q  <= '0;
      right_x_q <= '0;
      right_y_q <= '0;
    end else if (flush_i || drop_i) begin
      left_x_q  <= '0;
      left_y_q  <= '0;
      right_x_q <= '0;
      right_y_q <= '0;
    end else begin
      if (left_valid_i && left_ready_o) begin
        left_x_q <= (left_x_q == width_i - 1'b1) ? '0 : left_x_q + 1'b1;
        left_y_q <= (left_x_q == width_i - 1'b1) ? left_y_q + 1'b1 : left_y_q;
      end
      if (right_take) begin
        right_x_q <= (right_x_q == width_i - 1'b1) ? '0 : right_x_q + 1'b1;
        right_y_q <= (right_x_q == width_i - 1'b1) ? right_y_q + 1'b1 : right_y_q;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      left_valid_i && left_ready_o |-> left_i.x == left_x_q && left_i.y == left_y_q)
  else $error("tmk_post_lr: left result out of raster order");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      left_valid_i && left_ready_o |->
      left_i.frame_last == (left_i.x == width_i - 1'b1 && left_i.y == height_i - 1'b1))
  else $error("tmk_post_lr: left frame end flag out of place");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      right_take |->
      right_i.frame_last == (right_i.x == width_i - 1'b1 && right_i.y == height_i - 1'b1))
  else $error("tmk_post_lr: right frame end flag out of place");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      right_take |-> right_i.x == right_x_q && right_i.y == right_y_q)
  else $error("tmk_post_lr: right result out of raster order");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || drop_i)
      advance |-> partner.tag == y_q[TagWidth-1:0] && coord_t'(head.d1) <= x_q)
  else $error("tmk_post_lr: right partner of another row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lead <= position_t'(LeadLimit + 1))
  else $error("tmk_post_lr: right results too far ahead");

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
