// Skid buffer between two units, so that valid, payload and ready each leave
// from a flop.
//
// The output register takes a new word every cycle while the consumer is
// ready. When it stalls, the word already in flight is caught in the spare
// register and ready falls a cycle later, so the stream keeps full rate and
// gains one cycle of latency. A flush empties both registers.
module tmk_skid #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic  flush_i,
    input  data_t data_i,
    input  logic  valid_i,
    output logic  ready_o,
    output data_t data_o,
    output logic  valid_o,
    input  logic  ready_i
);

  data_t data_q;
  data_t spare_q;
  logic  valid_q;
  logic  spare_valid_q;
  logic  take;
  logic  drain;

  assign take  = valid_i && ready_o;
  assign drain = !valid_q || ready_i;

  // Valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (flush_i) begin
      valid_q       <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (drain) begin
      valid_q       <= spare_valid_q || take;
      spare_valid_q <= 1'b0;
    end else if (take) begin
      spare_valid_q <= 1'b1;
    end
  end

  // Payload, no reset
  always_ff @(posedge clk_i) begin
    if (drain) begin
      data_q <= spare_valid_q ? spare_q : data_i;
    end
    if (!drain && take) begin
      spare_q <= data_i;
    end
  end

  assign ready_o = !spare_valid_q;
  assign valid_o = valid_q;
  assign data_o  = data_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> valid_q)
  else $error("tmk_skid: spare word without an output word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> !take)
  else $error("tmk_skid: word taken with both registers full");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i && !flush_i |=> valid_o && $stable(
      data_o
  ))
  else $error("tmk_skid: output changed while it waited");

  // Full rate: a consumer that is always ready never sees the spare used
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !spare_valid_q && (ready_i || !valid_q) |=> !spare_valid_q)
  else $error("tmk_skid: spare filled while the consumer took every word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && !flush_i && (ready_i || !valid_q) && !spare_valid_q |=> valid_o && data_o == $past(
      data_i
  ))
  else $error("tmk_skid: word not passed on in the next cycle");
`endif

endmodule
