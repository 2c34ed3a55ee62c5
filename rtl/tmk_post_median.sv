// Invalid-aware 3x3 median
//
// A line RAM keeps the values of the two rows above the incoming one, so
// pixel (c, r) completes column c and the window emits centre (c - 1, r - 1).
// A virtual column after each row end emits the row's last centre, and a
// phantom row after the frame end emits the last row. Each centre is ranked
// among the valid values of its window over three stages.
module tmk_post_median
  import tmk_pkg::*;
#(
    parameter int unsigned MaxWidth  = 1280,
    parameter int unsigned FifoDepth = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  coord_t                    width_i,
    input  coord_t                    height_i,
    input  logic                      enable_i,
    input  logic   [OutDispWidth-1:0] disp_i,
    input  logic   [   ConfWidth-1:0] conf_i,
    input  coord_t                    x_i,
    input  coord_t                    y_i,
    input  logic                      last_i,
    input  logic                      valid_i,
    output logic                      ready_o,
    output logic   [OutDispWidth-1:0] disp_o,
    output logic   [   ConfWidth-1:0] conf_o,
    output coord_t                    x_o,
    output coord_t                    y_o,
    output logic                      last_o,
    output logic                      valid_o,
    input  logic                      ready_i
);

  localparam int unsigned LineAddrWidth = $clog2(MaxWidth);
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned Taps = 9;
  localparam int unsigned RankWidth = 4;

  typedef logic [OutDispWidth-1:0] value_t;

  typedef struct packed {
    value_t               above;
    value_t               middle;
    logic [ConfWidth-1:0] conf;
  } line_t;

  typedef struct packed {
    value_t               disp;
    logic [ConfWidth-1:0] conf;
    coord_t               x;
    coord_t               y;
    logic                 last;
  } result_t;

  typedef enum logic [1:0] {
    StepIdle,
    StepRead,
    StepShift,
    StepVirtual
  } step_e;

  // Column steps
  step_e state_q;
  logic phantom_q;
  coord_t column_q;
  coord_t row_q;
  value_t incoming_q;
  logic [ConfWidth-1:0] incoming_conf_q;
  logic credit_ok;
  logic start_real;
  logic start_phantom;
  line_t ram_rdata;

  logic can_start;

  // A real step may follow the previous one's shift directly, except at a row end
  assign can_start = (state_q == StepIdle) ||
      ((state_q == StepShift) && !phantom_q && (column_q != width_i - 1'b1));
  assign ready_o = can_start && !phantom_q && credit_ok;
  assign start_real = ready_o && valid_i;
  assign start_phantom = (state_q == StepIdle) && phantom_q && credit_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StepIdle;
      phantom_q <= 1'b0;
      column_q  <= '0;
      row_q     <= '0;
    end else if (flush_i) begin
      state_q   <= StepIdle;
      phantom_q <= 1'b0;
      column_q  <= '0;
      row_q     <= '0;
    end else begin
      case (state_q)
        StepIdle: begin
          if (start_real) begin
            state_q  <= StepRead;
            column_q <= x_i;
            row_q    <= y_i;
          end else if (start_phantom) begin
            state_q <= StepRead;
          end
        end
        StepRead: begin
          state_q <= StepShift;
        end
        StepShift: begin
          if (column_q == width_i - 1'b1) begin
            state_q <= StepVirtual;
          end else if (start_real) begin
            state_q  <= StepRead;
            column_q <= x_i;
            row_q    <= y_i;
          end else begin
            state_q <= StepIdle;
            if (phantom_q) begin
              column_q <= column_q + 1'b1;
            end
          end
        end
        default: begin
          state_q <= StepIdle;
          if (phantom_q) begin
            phantom_q <= 1'b0;
          end else if (row_q == height_i - 1'b1) begin
            // The frame's last pixel, now run the phantom row
            phantom_q <= 1'b1;
            column_q  <= '0;
            row_q     <= height_i;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_real) begin
      incoming_q      <= disp_i;
      incoming_conf_q <= conf_i;
    end
  end

  // Line RAM, read in StepRead and written back in StepShift
  logic  ram_req;
  logic  ram_write;
  line_t ram_wdata;

  assign ram_write = (state_q == StepShift) && !phantom_q;
  assign ram_req   = (state_q == StepRead) || ram_write;
  assign ram_wdata = '{above: ram_rdata.middle, middle: incoming_q, conf: incoming_conf_q};

  tmk_ram_sp #(
      .Depth(MaxWidth),
      .Width($bits(line_t))
  ) u_line (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_write),
      .addr_i (column_q[LineAddrWidth-1:0]),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Window, column 0 oldest, row 0 above, row 1 middle, row 2 below
  value_t [2:0][2:0] window_q;
  logic [1:0][ConfWidth-1:0] conf_q;
  logic shift;
  logic emit;
  value_t [2:0] column_in;

  assign shift = (state_q == StepShift) || (state_q == StepVirtual);

  always_comb begin
    if (state_q == StepVirtual) begin
      column_in = {DispInvalid, DispInvalid, DispInvalid};
    end else begin
      column_in[0] = (row_q < coord_t'(2)) ? DispInvalid : ram_rdata.above;
      column_in[1] = (row_q < coord_t'(1)) ? DispInvalid : ram_rdata.middle;
      column_in[2] = phantom_q ? DispInvalid : incoming_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      for (int r = 0; r < 3; r++) begin
        window_q[r] <= {column_in[r], window_q[r][2:1]};
      end
      conf_q <= {ram_rdata.conf, conf_q[1]};
    end
  end

  // A centre exists from the second column and the second row
  coord_t centre_x_q;
  coord_t centre_y_q;
  logic   centre_valid_q;
  logic   centre_last_q;

  assign emit = ((state_q == StepShift) && (column_q != '0) || (state_q == StepVirtual)) &&
      (row_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centre_valid_q <= 1'b0;
    end else if (flush_i) begin
      centre_valid_q <= 1'b0;
    end else begin
      centre_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      centre_x_q <= (state_q == StepVirtual) ? column_q : column_q - 1'b1;
      centre_y_q <= row_q - 1'b1;
      centre_last_q <= (state_q == StepVirtual) && phantom_q;
    end
  end

  // Median stage 1, pairwise order among valid in-frame taps
  value_t [Taps-1:0] tap;
  logic   [Taps-1:0] tap_valid;

  always_comb begin
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < 3; c++) begin
        tap[3*r+c] = window_q[r][c];
        tap_valid[3*r+c] = window_q[r][c] != DispInvalid;
      end
    end
  end

  logic [Taps-1:0][Taps-1:0] below_d, below_q;
  value_t [Taps-1:0] tap_q;
  logic [Taps-1:0] tap_valid_q;
  result_t stage1_q;
  result_t stage2_q;
  logic stage1_valid_q;
  logic stage2_valid_q;

  // below[i][j]: tap j sorts ahead of tap i
  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      for (int j = 0; j < Taps; j++) begin
        below_d[i][j] = tap_valid[j] && ((tap[j] < tap[i]) || ((tap[j] == tap[i]) && (j < i)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    below_q <= below_d;
    tap_q <= tap;
    tap_valid_q <= tap_valid;
    stage1_q <= '{
        disp: window_q[1][1],
        conf: conf_q[0],
        x: centre_x_q,
        y: centre_y_q,
        last: centre_last_q
    };
  end

  // Stage 2, ranks and target index
  logic [Taps-1:0][RankWidth-1:0] rank_d, rank_q;
  logic [RankWidth-1:0] count_d;
  logic [RankWidth-1:0] target_q;
  value_t [Taps-1:0] tap2_q;
  logic [Taps-1:0] tap2_valid_q;

  always_comb begin
    count_d = '0;
    for (int i = 0; i < Taps; i++) begin
      count_d   = count_d + RankWidth'(tap_valid_q[i]);
      rank_d[i] = '0;
      for (int j = 0; j < Taps; j++) begin
        rank_d[i] = rank_d[i] + RankWidth'(below_q[i][j]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rank_q       <= rank_d;
    target_q     <= (count_d - 1'b1) >> 1;
    tap2_q       <= tap_q;
    tap2_valid_q <= tap_valid_q;
    stage2_q     <= stage1_q;
  end

  // Stage 3, select
  result_t result_d;
  value_t  median;

  always_comb begin
    median = '0;
    for (int i = 0; i < Taps; i++) begin
      if (tap2_valid_q[i] && rank_q[i] == target_q) begin
        median = median | tap2_q[i];
      end
    end
    result_d = stage2_q;
    if (stage2_q.disp != DispInvalid && enable_i) begin
      result_d.disp = median;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else if (flush_i) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= centre_valid_q;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  // Output FIFO with credits for the centres in flight
  logic [CountWidth-1:0] credit_q;
  logic fifo_full;
  logic [CountWidth-1:0] fifo_count;
  result_t result;
  logic pop;

  assign pop = valid_o && ready_i;
  assign credit_ok = ({1'b0, credit_q} + (CountWidth + 1)'(emit) + (CountWidth + 1)'(2)) <=
      (CountWidth + 1)'(FifoDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (flush_i) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CountWidth'(emit) - CountWidth'(pop);
    end
  end

  tmk_fifo #(
      .Depth  (FifoDepth),
      .entry_t(result_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (stage2_valid_q),
      .data_i (result_d),
      .full_o (fifo_full),
      .pop_i  (pop),
      .valid_o(valid_o),
      .data_o (result),
      .count_o(fifo_count)
  );

  assign disp_o = result.disp;
  assign conf_o = result.conf;
  assign x_o    = result.x;
  assign y_o    = result.y;
  assign last_o = result.last;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_q <= CountWidth'(FifoDepth) && fifo_count <= credit_q)
  else $error("tmk_post_median: credits out of step with the FIFO");

  assert property (@(posedge clk_i) disable iff (!rst_ni) stage2_valid_q |-> !fifo_full || pop)
  else $error("tmk_post_median: result without room");

  // The virtual column at each row end puts invalid values beside both frame edges
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      centre_valid_q && centre_x_q == '0 |-> tap_valid[0] == 1'b0 && tap_valid[3] == 1'b0 &&
      tap_valid[6] == 1'b0)
  else $error("tmk_post_median: left edge of the window not empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      centre_valid_q && centre_x_q == width_i - 1'b1 |-> tap_valid[2] == 1'b0 &&
      tap_valid[5] == 1'b0 && tap_valid[8] == 1'b0)
  else $error("tmk_post_median: right edge of the window not empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage2_valid_q && stage2_q.disp != DispInvalid |-> tap2_valid_q[4])
  else $error("tmk_post_median: valid centre missing from its window");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_real |-> last_i == (x_i == width_i - 1'b1 && y_i == height_i - 1'b1))
  else $error("tmk_post_median: frame end flag out of place");

  // Every tap is an 8.4 code up to 0x0FF0 or the invalid code, so the median is one too
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_real |-> disp_i == DispInvalid || disp_i <= value_t'(16 * (SearchRange - 1)))
  else $error("tmk_post_median: disparity code out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage2_valid_q && stage2_q.disp != DispInvalid && enable_i |->
      median <= value_t'(16 * (SearchRange - 1)) && tap2_valid_q != '0)
  else $error("tmk_post_median: median outside the valid codes");
`endif

endmodule
