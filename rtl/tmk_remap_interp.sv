// Bilinear interpolation of the four channels of one rectified pixel
//
// Each channel is interpolated separably, first across the row with the
// weights 64 - ax and ax, then down the column with 64 - ay and ay. This is
// the same integer as the four-tap sum, so the rounding is exactly
// (sum + 2048) >> 12. The pipeline has four stages and never stalls.
module tmk_remap_interp
  import tmk_pkg::*;
#(
    localparam int unsigned Channels = 4,
    localparam int unsigned Taps = 4
) (
    input  logic                                            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                            clear_i,
    input  logic                                            valid_i,
    input  logic         [Channels-1:0][     Taps-1:0][7:0] texel_i,
    input  logic         [Channels-1:0][FracWidth-1:0]      frac_x_i,
    input  logic         [Channels-1:0][FracWidth-1:0]      frac_y_i,
    input  logic                                            inv_left_i,
    input  logic                                            inv_right_i,
    output tmk_rect_px_t                                    px_o,
    output logic                                            valid_o
);

  localparam int unsigned WeightWidth = FracWidth + 1;
  localparam int unsigned RowWidth = WeightWidth + 8;
  localparam int unsigned SumWidth = 2 * WeightWidth + 8;
  localparam int unsigned Latency = 4;

  localparam logic [RowWidth-1:0] RowBound = RowWidth'(64 * 255);
  localparam logic [SumWidth-1:0] Round = SumWidth'(2048);

  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [SumWidth-1:0] sum_t;

  // Valid and flags
  logic [Latency-1:0] valid_q;
  logic [Latency-1:0] inv_left_q;
  logic [Latency-1:0] inv_right_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    inv_left_q  <= {inv_left_q[Latency-2:0], inv_left_i};
    inv_right_q <= {inv_right_q[Latency-2:0], inv_right_i};
  end

  // Channel pipelines
  row_t [Channels-1:0][Taps-1:0] product_q;
  weight_t [Channels-1:0] product_wy0_q;
  weight_t [Channels-1:0] product_wy1_q;
  row_t [Channels-1:0][1:0] row_q;
  weight_t [Channels-1:0] row_wy0_q;
  weight_t [Channels-1:0] row_wy1_q;
  sum_t [Channels-1:0][1:0] column_q;
  sum_t [Channels-1:0] total;
  logic [Channels-1:0][7:0] value;

  for (genvar ch = 0; ch < Channels; ch++) begin : gen_channel
    weight_t wx0;
    weight_t wx1;

    assign wx0 = WeightWidth'(64) - WeightWidth'(frac_x_i[ch]);
    assign wx1 = WeightWidth'(frac_x_i[ch]);

    // Tap products
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        product_q[ch][0]  <= RowWidth'(wx0) * RowWidth'(texel_i[ch][0]);
        product_q[ch][1]  <= RowWidth'(wx1) * RowWidth'(texel_i[ch][1]);
        product_q[ch][2]  <= RowWidth'(wx0) * RowWidth'(texel_i[ch][2]);
        product_q[ch][3]  <= RowWidth'(wx1) * RowWidth'(texel_i[ch][3]);
        product_wy0_q[ch] <= WeightWidth'(64) - WeightWidth'(frac_y_i[ch]);
        product_wy1_q[ch] <= WeightWidth'(frac_y_i[ch]);
      end
    end

    // Row sums
    always_ff @(posedge clk_i) begin
      if (valid_q[0]) begin
        row_q[ch][0]  <= product_q[ch][0] + product_q[ch][1];
        row_q[ch][1]  <= product_q[ch][2] + product_q[ch][3];
        row_wy0_q[ch] <= product_wy0_q[ch];
        row_wy1_q[ch] <= product_wy1_q[ch];
      end
    end

    // Column products
    always_ff @(posedge clk_i) begin
      if (valid_q[1]) begin
        column_q[ch][0] <= SumWidth'(row_wy0_q[ch]) * SumWidth'(row_q[ch][0]);
        column_q[ch][1] <= SumWidth'(row_wy1_q[ch]) * SumWidth'(row_q[ch][1]);
      end
    end

    // Rounding
    assign total[ch] = column_q[ch][0] + column_q[ch][1] + Round;

    always_ff @(posedge clk_i) begin
      if (valid_q[2]) begin
        value[ch] <= total[ch][2*FracWidth+:8];
      end
    end
  end

  assign px_o.y_left    = value[0];
  assign px_o.u_left    = value[1];
  assign px_o.v_left    = value[2];
  assign px_o.y_right   = value[3];
  assign px_o.inv_left  = inv_left_q[Latency-1];
  assign px_o.inv_right = inv_right_q[Latency-1];
  assign valid_o        = valid_q[Latency-1];

  // Assertions
`ifndef SYNTHESIS
  for (genvar ch = 0; ch < Channels; ch++) begin : gen_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[1] |-> (row_q[ch][0] <= RowBound) && (row_q[ch][1] <= RowBound))
    else $error("tmk_remap_interp: row sum beyond 64 x 255");

    // The weights sum to 4096, so the result never exceeds 255
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[2] |-> total[ch] <= sum_t'(4096 * 255 + 2048))
    else $error("tmk_remap_interp: interpolated value beyond 255");
  end
`endif

endmodule
