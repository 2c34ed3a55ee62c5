// Cost normalization for the right view
//
// Each group scales its costs by the reciprocal of its pixel's total weight,
// Hn = (H r) >> e. With Wt shifted up to m, its top bit at bit 21, the
// reciprocal is r = floor(2^30 / m). That is 512 for a power of two and
// otherwise nine quotient bits of 2^21 / m, which a restoring divider forms
// with one bit and then four radix-4 digits, one per stage. A zero weight
// comes only with zero costs, so it needs no case of its own.
module tmk_sel_norm
  import tmk_pkg::*;
#(
    parameter int unsigned PayloadWidth = 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  logic                                            valid_i,
    input  hsum_t [       LaneCount-1:0]                    cost_i,
    input  logic  [TotalWeightWidth-1:0]                    weight_i,
    input  logic  [    PayloadWidth-1:0]                    payload_i,
    output logic                                            valid_o,
    output logic  [       LaneCount-1:0][NormCostWidth-1:0] norm_o,
    output logic  [    PayloadWidth-1:0]                    payload_o
);

  localparam int unsigned WeightWidth = TotalWeightWidth;
  localparam int unsigned ExponentWidth = $clog2(WeightWidth);
  localparam int unsigned QuotientWidth = 9;
  localparam int unsigned DigitStages = 4;
  localparam int unsigned DivideEnd = DigitStages + 2;
  localparam int unsigned Latency = DivideEnd + 2;
  localparam int unsigned ReciprocalWidth = QuotientWidth + 1;
  localparam int unsigned ProductWidth = HSumWidth + ReciprocalWidth;
  localparam int unsigned TrialWidth = WeightWidth + 3;

  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic [WeightWidth+1:0] triple_t;
  typedef logic [TrialWidth-1:0] trial_t;
  typedef logic [ExponentWidth-1:0] exponent_t;

  // Control and payload along the whole path
  logic [Latency:1] valid_q;
  logic [Latency:1][PayloadWidth-1:0] payload_q;
  exponent_t [Latency:1] exponent_q;

  // Stage 1, exponent and normalized weight
  exponent_t exponent;
  weight_t normalized;

  always_comb begin
    exponent = '0;
    for (int k = 0; k < WeightWidth; k++) begin
      if (weight_i[k]) begin
        exponent = exponent_t'(k);
      end
    end
    normalized = weight_i << (exponent_t'(WeightWidth - 1) - exponent);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    payload_q  <= {payload_q[Latency-1:1], payload_i};
    exponent_q <= {exponent_q[Latency-1:1], exponent};
  end

  // Reciprocal, the remainder stays below the divisor
  weight_t [DivideEnd-1:1] divisor_q;
  triple_t [DivideEnd-1:2] triple_q;
  weight_t [DivideEnd-1:1] remainder_q;
  logic [DivideEnd:2][QuotientWidth-1:0] quotient_q;
  logic [DivideEnd:1] exact_q;
  hsum_t [DivideEnd:1][LaneCount-1:0] cost_q;

  always_ff @(posedge clk_i) begin
    divisor_q[1]   <= normalized;
    remainder_q[1] <= weight_t'(1) << (WeightWidth - 1);
    exact_q[1]     <= normalized == (weight_t'(1) << (WeightWidth - 1));
    cost_q[1]      <= cost_i;
  end

  // Stage 2, the top quotient bit and three times the divisor
  trial_t first_trial;

  assign first_trial = trial_t'({remainder_q[1], 1'b0}) - trial_t'(divisor_q[1]);

  always_ff @(posedge clk_i) begin
    divisor_q[2] <= divisor_q[1];
    triple_q[2] <= triple_t'(divisor_q[1]) + triple_t'({divisor_q[1], 1'b0});
    remainder_q[2] <= first_trial[TrialWidth-1] ? {remainder_q[1][WeightWidth-2:0], 1'b0} :
        first_trial[WeightWidth-1:0];
    quotient_q[2] <= '0;
    quotient_q[2][QuotientWidth-1] <= !first_trial[TrialWidth-1];
    exact_q[2] <= exact_q[1];
    cost_q[2] <= cost_q[1];
  end

  // Stages 3 to 6, one radix-4 digit each
  for (genvar s = 3; s <= DivideEnd; s++) begin : gen_digit
    localparam int unsigned DigitBit = QuotientWidth - 2 - 2 * (s - 3);

    trial_t shifted;
    trial_t [3:1] trial;
    logic [1:0] digit;
    weight_t remainder;

    always_comb begin
      shifted  = trial_t'({remainder_q[s-1], 2'b00});
      trial[1] = shifted - trial_t'(divisor_q[s-1]);
      trial[2] = shifted - trial_t'({divisor_q[s-1], 1'b0});
      trial[3] = shifted - trial_t'(triple_q[s-1]);
      if (!trial[3][TrialWidth-1]) begin
        digit = 2'd3;
        remainder = trial[3][WeightWidth-1:0];
      end else if (!trial[2][TrialWidth-1]) begin
        digit = 2'd2;
        remainder = trial[2][WeightWidth-1:0];
      end else if (!trial[1][TrialWidth-1]) begin
        digit = 2'd1;
        remainder = trial[1][WeightWidth-1:0];
      end else begin
        digit = 2'd0;
        remainder = shifted[WeightWidth-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      quotient_q[s] <= quotient_q[s-1];
      quotient_q[s][DigitBit-:2] <= digit;
      exact_q[s] <= exact_q[s-1];
      cost_q[s] <= cost_q[s-1];
    end

    // The last digit leaves only its quotient bits
    if (s < DivideEnd) begin : gen_carry
      always_ff @(posedge clk_i) begin
        divisor_q[s]   <= divisor_q[s-1];
        triple_q[s]    <= triple_q[s-1];
        remainder_q[s] <= remainder;
      end
    end else begin : gen_last
      logic unused_remainder;
      assign unused_remainder = ^remainder;
    end
  end

  logic [ReciprocalWidth-1:0] reciprocal;

  assign reciprocal = exact_q[DivideEnd] ? ReciprocalWidth'(1) << QuotientWidth :
      ReciprocalWidth'(quotient_q[DivideEnd]);

  // Stage 7, product, and stage 8, shift down
  logic [LaneCount-1:0][ ProductWidth-1:0] product_q;
  logic [LaneCount-1:0][ ProductWidth-1:0] shifted_product;
  logic [LaneCount-1:0][NormCostWidth-1:0] norm_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LaneCount; l++) begin
      product_q[l] <= ProductWidth'(cost_q[DivideEnd][l]) * ProductWidth'(reciprocal);
    end
  end

  always_comb begin
    for (int l = 0; l < LaneCount; l++) begin
      shifted_product[l] = product_q[l] >> exponent_q[Latency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LaneCount; l++) begin
      norm_q[l] <= NormCostWidth'(shifted_product[l]);
    end
  end

  assign valid_o   = valid_q[Latency];
  assign norm_o    = norm_q;
  assign payload_o = payload_q[Latency];

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> weight_i <= TotalWeightWidth'(TotalWeightBound))
  else $error("tmk_sel_norm: total weight beyond its bound");

  // A pixel without weight has only zero costs, so its product is zero as well
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && weight_i == '0 |-> cost_i == '0)
  else $error("tmk_sel_norm: nonzero cost without weight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[DivideEnd] |->
      reciprocal >= ReciprocalWidth'(256) && reciprocal <= ReciprocalWidth'(512))
  else $error("tmk_sel_norm: reciprocal out of range");

  for (genvar l = 0; l < LaneCount; l++) begin : gen_bound_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[Latency-1] |-> shifted_product[l] <= ProductWidth'(NormCostBound))
    else $error("tmk_sel_norm: normalized cost beyond its bound in lane %0d", l);
  end
`endif

endmodule
