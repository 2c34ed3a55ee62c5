// Winner finish: second cost, uniqueness, margin, refinement and confidence
//
// Both divisions are restoring dividers with one quotient bit per stage, and
// the result leaves twelve cycles after its pixel's pairs. Refinement uses
// floor((16 a + den) / (2 den)) = (floor(32 a / den) + 2) >> 2, which holds
// because a <= den, so its divider needs only six quotient bits. Everything
// runs on window indices until the offset is added to the winner in stage 2.
// A pixel without a candidate arrives with every key masked, and leaves
// invalid at disparity o with confidence 0.
module tmk_sel_finish
  import tmk_pkg::*;
#(
    parameter int unsigned KeyWidth = HSumWidth + 1
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 flush_i,
    input  logic          [          DispWidth:0]                ndisp_i,
    input  logic          [SearchOffsetWidth-1:0]                offset_i,
    input  logic          [  UniquenessWidth-1:0]                uniqueness_i,
    input  logic          [ MarginFloorWidth-1:0]                margin_floor_i,
    input  logic                                                 refine_enable_i,
    input  logic          [    ConfGainWidth-1:0]                conf_gain_i,
    input  logic                                                 valid_i,
    input  logic          [                  3:0][ KeyWidth-1:0] key_i,
    input  logic          [                  3:0][DispWidth-1:0] idx_i,
    input  hsum_t                                                minus_i,
    input  hsum_t                                                plus_i,
    input  coord_t                                               x_i,
    input  coord_t                                               y_i,
    input  logic                                                 inv_left_i,
    input  logic          [ TotalWeightWidth-1:0]                total_weight_i,
    input  logic                                                 frame_last_i,
    output logic                                                 valid_o,
    output tmk_left_res_t                                        res_o
);

  localparam int unsigned Stages = 11;
  localparam int unsigned RefineStart = 3;
  localparam int unsigned RefineSteps = 5;
  localparam int unsigned ConfStart = 3;
  localparam int unsigned ConfSteps = 8;
  localparam int unsigned DenWidth = HSumWidth + 1;
  localparam int unsigned FloorProductBound = (2 ** MarginFloorWidth - 1) * TotalWeightBound;
  // The margin gap is counted in steps of 1/512 of a bit
  localparam int unsigned MarginScaleWidth = 9;
  localparam int unsigned ConfScaledWidth = ConfSteps + 2 ** ConfGainWidth;
  localparam int unsigned SubpixelWidth = 4;

  // Shift-add products r C2 and f Wt, two multiplier bits per digit
  localparam int unsigned Products = 2;
  localparam int unsigned ProductRatio = 0;
  localparam int unsigned ProductFloor = 1;
  localparam int unsigned MultiplierWidth =
      UniquenessWidth > MarginFloorWidth ? UniquenessWidth : MarginFloorWidth;
  localparam int unsigned DigitWidth = 2;
  localparam int unsigned Digits = MultiplierWidth / DigitWidth;
  localparam int unsigned OperandWidth =
      HSumWidth > TotalWeightWidth ? HSumWidth : TotalWeightWidth;
  localparam int unsigned PartialWidth = OperandWidth + DigitWidth;
  localparam int unsigned PartialSumWidth = OperandWidth + 2 * DigitWidth;
  localparam int unsigned ProductWidth = OperandWidth + MultiplierWidth;

  // The partial sums add the digits in pairs and the result adds the two sums
  if (Digits != 4) begin : gen_digit_check
    $error("tmk_sel_finish: the product tree holds exactly four digits");
  end

  typedef logic [DispWidth-1:0] disp_t;
  typedef logic [FullDispWidth-1:0] whole_t;
  typedef logic [DenWidth-1:0] den_t;

  typedef struct packed {
    logic [Digits-1:0][PartialWidth-1:0]      partial;
    logic [Digits/2-1:0][PartialSumWidth-1:0] partial_sum;
    logic [ProductWidth-1:0]                  result;
  } product_t;

  typedef struct packed {
    disp_t                       d1;
    whole_t                      whole;
    logic                        none;
    hsum_t                       c1;
    hsum_t                       c2;
    logic                        c2_exists;
    logic                        refine;
    coord_t                      x;
    coord_t                      y;
    logic                        inv_left;
    logic                        frame_last;
    // refinement
    den_t                        minus_excess;
    den_t                        plus_excess;
    den_t                        den;
    den_t                        refine_rem;
    logic                        negative;
    logic [RefineSteps:0]        refine_quot;
    // confidence
    hsum_t                       margin;
    logic                        c1_zero;
    logic                        conf_valid;
    hsum_t                       conf_rem;
    logic [ConfSteps-1:0]        conf_quot;
    // uniqueness and margin
    product_t [Products-1:0]     products;
    logic                        unique_on;
    logic                        unique_fail;
    logic [TotalWeightWidth-1:0] total_weight;
    logic                        margin_fail;
  } stage_t;

  logic   [Stages:1] valid_q;
  stage_t [Stages:1] stage_q;
  stage_t [Stages:1] stage_d;

  // One restoring step, remainder stays below the divisor
  function automatic logic [DenWidth:0] divide_step(input den_t remainder, input den_t divisor);
    logic [DenWidth+1:0] trial;
    trial = {remainder, 1'b0} - {2'b00, divisor};
    if (!trial[DenWidth+1]) begin
      divide_step = {1'b1, trial[DenWidth-1:0]};
    end else begin
      divide_step = {1'b0, remainder[DenWidth-2:0], 1'b0};
    end
  endfunction

  // Stage 1, second cost and refinement operands
  always_comb begin
    coord_t reach;
    disp_t  dmax;
    logic   found;
    stage_d[1] = '0;
    stage_d[1].d1 = idx_i[0];
    stage_d[1].none = key_i[0][KeyWidth-1];
    stage_d[1].c1 = key_i[0][HSumWidth-1:0];
    stage_d[1].x = x_i;
    stage_d[1].y = y_i;
    stage_d[1].inv_left = inv_left_i;
    stage_d[1].total_weight = total_weight_i;
    stage_d[1].frame_last = frame_last_i;

    found = 1'b0;
    for (int i = 1; i < 4; i++) begin
      if (!found && !key_i[i][KeyWidth-1] &&
          (({1'b0, idx_i[i]} > {1'b0, idx_i[0]} + 1'b1) ||
           ({1'b0, idx_i[i]} + 1'b1 < {1'b0, idx_i[0]}))) begin
        found = 1'b1;
        stage_d[1].c2 = key_i[i][HSumWidth-1:0];
      end
    end
    stage_d[1].c2_exists = found;

    // Top window index min(x - o, ndisp - 1), meaningful only with a candidate
    reach = x_i - coord_t'(offset_i);
    dmax = (reach < coord_t'(ndisp_i) - 1'b1) ? disp_t'(reach) : disp_t'(ndisp_i - 1'b1);
    stage_d[1].refine = refine_enable_i && !stage_d[1].none && (idx_i[0] != '0) &&
        (idx_i[0] < dmax);
    stage_d[1].minus_excess = den_t'(minus_i) - den_t'(key_i[0][HSumWidth-1:0]);
    stage_d[1].plus_excess = den_t'(plus_i) - den_t'(key_i[0][HSumWidth-1:0]);
  end

  // Stage 2, denominator, numerator magnitude, first partial products
  always_comb begin
    logic [Products-1:0][OperandWidth-1:0] operand;
    logic [Products-1:0][MultiplierWidth-1:0] multiplier;
    stage_d[2] = stage_q[1];
    stage_d[2].whole = whole_t'(offset_i) + whole_t'(stage_q[1].d1);
    stage_d[2].den = stage_q[1].minus_excess + stage_q[1].plus_excess;
    stage_d[2].negative = stage_q[1].minus_excess < stage_q[1].plus_excess;
    stage_d[2].refine_rem = stage_d[2].negative ?
        stage_q[1].plus_excess - stage_q[1].minus_excess :
        stage_q[1].minus_excess - stage_q[1].plus_excess;
    stage_d[2].margin = stage_q[1].c2 - stage_q[1].c1;
    stage_d[2].c1_zero = stage_q[1].c1 == '0;
    stage_d[2].conf_valid = stage_q[1].c2_exists && (stage_q[1].c2 != '0);
    stage_d[2].unique_on = uniqueness_i != '0;

    operand[ProductRatio] = OperandWidth'(stage_q[1].c2);
    operand[ProductFloor] = OperandWidth'(stage_q[1].total_weight);
    multiplier[ProductRatio] = MultiplierWidth'(uniqueness_i);
    multiplier[ProductFloor] = MultiplierWidth'(margin_floor_i);
    for (int p = 0; p < Products; p++) begin
      for (int k = 0; k < Digits; k++) begin
        stage_d[2].products[p].partial[k] =
            (multiplier[p][DigitWidth*k] ? PartialWidth'(operand[p]) : '0) +
            (multiplier[p][DigitWidth*k+1] ? PartialWidth'({operand[p], 1'b0}) : '0);
      end
    end
  end

  // Stage 3, divider set-up and second partial sums
  always_comb begin
    stage_d[3] = stage_q[2];
    stage_d[3].refine_quot = '0;
    if (stage_q[2].refine_rem >= stage_q[2].den) begin
      stage_d[3].refine_quot[RefineSteps] = 1'b1;
      stage_d[3].refine_rem = '0;
    end
    stage_d[3].conf_rem  = stage_q[2].c1_zero ? '0 : stage_q[2].margin;
    stage_d[3].conf_quot = '0;
    for (int p = 0; p < Products; p++) begin
      for (int k = 0; k < Digits / 2; k++) begin
        stage_d[3].products[p].partial_sum[k] =
            PartialSumWidth'(stage_q[2].products[p].partial[2*k]) +
            PartialSumWidth'({stage_q[2].products[p].partial[2*k+1], DigitWidth'(0)});
      end
    end
  end

  // Stages 4 to 11, one quotient bit each
  for (genvar s = 4; s <= Stages; s++) begin : gen_step
    localparam int unsigned RefineBit = (s < RefineStart + 1 + RefineSteps) ?
        RefineSteps - (s - RefineStart) : 0;
    localparam int unsigned ConfBit = (s < ConfStart + 1 + ConfSteps) ?
        ConfSteps - (s - ConfStart) : 0;

    always_comb begin
      logic [DenWidth:0] refine_next;
      logic [DenWidth:0] conf_next;
      stage_d[s] = stage_q[s-1];

      if (s < RefineStart + 1 + RefineSteps) begin
        refine_next = divide_step(stage_q[s-1].refine_rem, stage_q[s-1].den);
        stage_d[s].refine_rem = refine_next[DenWidth-1:0];
        stage_d[s].refine_quot[RefineBit] = refine_next[DenWidth];
      end

      if (s < ConfStart + 1 + ConfSteps) begin
        conf_next = divide_step(den_t'(stage_q[s-1].conf_rem), den_t'(stage_q[s-1].c2));
        stage_d[s].conf_rem = conf_next[HSumWidth-1:0];
        stage_d[s].conf_quot[ConfBit] = conf_next[DenWidth];
      end

      if (s == 4) begin
        for (int p = 0; p < Products; p++) begin
          stage_d[s].products[p].result = ProductWidth'(stage_q[s-1].products[p].partial_sum[0]) +
              ProductWidth'({stage_q[s-1].products[p].partial_sum[1], (2 * DigitWidth)'(0)});
        end
      end

      // 256 C1 >= (256 - r) C2 is r C2 >= 256 (C2 - C1), off at r = 0
      if (s == 5) begin
        stage_d[s].unique_fail = stage_q[s-1].unique_on && stage_q[s-1].c2_exists &&
            (stage_q[s-1].products[ProductRatio].result >=
             {stage_q[s-1].margin, UniquenessWidth'(0)});
      end

      // 512 (C2 - C1) < f Wt, never at f = 0
      if (s == 5) begin
        stage_d[s].margin_fail = stage_q[s-1].c2_exists &&
            ({stage_q[s-1].margin, MarginScaleWidth'(0)} <
             (HSumWidth + MarginScaleWidth)'(stage_q[s-1].products[ProductFloor].result));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q <= stage_d;
  end

  // Result
  logic [ConfScaledWidth-1:0] conf_scaled;
  logic [ConfSteps:0] conf_quotient;
  logic [SubpixelWidth-1:0] delta;
  logic [OutDispWidth-1:0] disp_base;
  tmk_left_res_t res_d;
  tmk_left_res_t res_q;
  logic res_valid_q;

  always_comb begin
    conf_quotient = {stage_q[Stages].c1_zero, stage_q[Stages].conf_quot};
    conf_scaled = ConfScaledWidth'(conf_quotient) << conf_gain_i;
    delta = SubpixelWidth'((stage_q[Stages].refine_quot + (RefineSteps + 1)'(2)) >> 2);
    disp_base = OutDispWidth'({stage_q[Stages].whole, SubpixelWidth'(0)});

    res_d = '0;
    res_d.d1 = stage_q[Stages].whole;
    res_d.x = stage_q[Stages].x;
    res_d.y = stage_q[Stages].y;
    res_d.frame_last = stage_q[Stages].frame_last;
    res_d.invalid = stage_q[Stages].none || stage_q[Stages].unique_fail ||
        stage_q[Stages].margin_fail || stage_q[Stages].inv_left;
    if (!stage_q[Stages].refine) begin
      res_d.disp = disp_base;
    end else if (stage_q[Stages].negative) begin
      res_d.disp = disp_base - OutDispWidth'(delta);
    end else begin
      res_d.disp = disp_base + OutDispWidth'(delta);
    end
    if (!stage_q[Stages].conf_valid) begin
      res_d.conf = '0;
    end else if (conf_scaled > ConfScaledWidth'(2 ** ConfWidth - 1)) begin
      res_d.conf = '1;
    end else begin
      res_d.conf = conf_scaled[ConfWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (flush_i) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= valid_q[Stages];
    end
  end

  always_ff @(posedge clk_i) begin
    res_q <= res_d;
  end

  assign valid_o = res_valid_q;
  assign res_o   = res_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[2] && stage_q[2].refine |-> stage_q[2].den != '0 &&
      stage_q[2].refine_rem <= stage_q[2].den)
  else $error("tmk_sel_finish: refinement operands out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[2] && stage_q[2].c2_exists |-> stage_q[2].c1 <= stage_q[2].c2)
  else $error("tmk_sel_finish: second cost below the winner");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] && !stage_q[1].none |-> stage_q[1].c1 <= hsum_t'(HSumBound))
  else $error("tmk_sel_finish: winner cost beyond its bound");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] |-> stage_q[1].total_weight <= TotalWeightWidth'(TotalWeightBound))
  else $error("tmk_sel_finish: total weight beyond its bound");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[4] |-> stage_q[4].products[ProductFloor].result <= ProductWidth'(FloorProductBound))
  else $error("tmk_sel_finish: floor product beyond its bound");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[Stages] && stage_q[Stages].refine |->
      stage_q[Stages].refine_quot <= (RefineSteps + 1)'(2 ** RefineSteps))
  else $error("tmk_sel_finish: refinement quotient beyond 32");

  // The winner lies in the window o to o + ndisp - 1, the 8.4 result within 16 times that
  logic [ FullDispWidth:0] window_top;
  logic [OutDispWidth-1:0] disp_low;
  logic [OutDispWidth-1:0] disp_high;

  assign window_top = (FullDispWidth + 1)'(offset_i) + (FullDispWidth + 1)'(ndisp_i) - 1'b1;
  assign disp_low   = OutDispWidth'({offset_i, SubpixelWidth'(0)});
  assign disp_high  = OutDispWidth'({window_top, SubpixelWidth'(0)});

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> res_o.d1 >= offset_i)
  else $error("tmk_sel_finish: winner %0d below the offset %0d", res_o.d1, offset_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> (FullDispWidth + 1)'(res_o.d1) <= window_top)
  else $error("tmk_sel_finish: winner %0d above the window top %0d", res_o.d1, window_top);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> res_o.disp >= disp_low && res_o.disp <= disp_high)
  else $error("tmk_sel_finish: disparity %0h outside the window", res_o.disp);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> window_top < (FullDispWidth + 1)'(SearchRange))
  else $error("tmk_sel_finish: window beyond the search range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[Stages] && stage_q[Stages].none |->
      !stage_q[Stages].refine && !stage_q[Stages].conf_valid && stage_q[Stages].d1 == '0)
  else $error("tmk_sel_finish: pixel without a candidate refined or given a confidence");
`endif

endmodule
