// Proof harness of the right-column delay, by default at 8 entries of 4 bits
module tmk_vagg_delay_proof #(
    parameter int unsigned Depth = 8,
    parameter int unsigned Bits = 4,
    localparam int unsigned StepWidth = $clog2(Depth)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic [StepWidth-1:0] offset_i,
    input logic [     Bits-1:0] column_i,
    input logic                 offer_i,
    input logic                 pick_i
);

  typedef logic [Bits-1:0] column_t;
  localparam int unsigned DistanceWidth = StepWidth + 1;

  logic ready;
  logic step;
  column_t column;

  assign step = offer_i && ready && !flush_i;

  tmk_vagg_delay #(
      .Depth   (Depth),
      .column_t(column_t)
  ) u_delay (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .offset_i(offset_i),
      .column_i(column_i),
      .step_i  (step),
      .ready_o (ready),
      .column_o(column)
  );

  // One watched step, picked freely among the steps of a frame: its codes,
  // and the steps taken since, saturating at the depth
  logic armed_q;
  column_t watched_q;
  logic [DistanceWidth-1:0] distance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      distance_q <= '0;
    end else if (flush_i) begin
      armed_q    <= 1'b0;
      distance_q <= '0;
    end else if (step) begin
      if (!armed_q && pick_i) begin
        armed_q    <= 1'b1;
        distance_q <= DistanceWidth'(1);
      end else if (armed_q && distance_q != DistanceWidth'(Depth)) begin
        distance_q <= distance_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step && !armed_q && pick_i) begin
      watched_q <= column_i;
    end
  end

  // A step gets the codes of the step o before it, its own at o = 0
  logic bypass_ok;
  logic delay_ok;

  assign bypass_ok = !(step && offset_i == '0) || column == column_i;
  assign delay_ok = !(step && armed_q && offset_i != '0 && distance_q == DistanceWidth'(offset_i)) ||
      column == watched_q;

  // Ready returns in the cycle after a step or a flush
  logic stepped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stepped_q <= 1'b0;
    end else begin
      stepped_q <= step || flush_i;
    end
  end

  logic progress_ok;

  assign progress_ok = ready || stepped_q || flush_i;

  // The offset changes only in reset or with a flush
  logic [StepWidth-1:0] offset_q;
  logic was_reset_q;

  always_ff @(posedge clk_i) begin
    offset_q    <= offset_i;
    was_reset_q <= !rst_ni;
  end

`ifdef FORMAL
  // Reset in the first cycle, anything after it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else if (rst_ni && !was_reset_q && !flush_i) begin
      assume (offset_i == offset_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (bypass_ok);
      assert (delay_ok);
    end
    if (rst_ni && !first_q && !was_reset_q) begin
      assert (progress_ok);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (step && armed_q && distance_q == DistanceWidth'(offset_i) &&
             offset_i == StepWidth'(Depth - 1));
      cover (step && armed_q && distance_q == DistanceWidth'(offset_i) &&
             offset_i == StepWidth'(1));
    end
  end

`else
  // The same checks as concurrent assertions for the Verilator run
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_ok)
  else $error("tmk_vagg_delay_proof: codes changed at offset 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni) delay_ok)
  else $error("tmk_vagg_delay_proof: step did not get the codes of the step %0d before", offset_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !was_reset_q |-> progress_ok)
  else $error("tmk_vagg_delay_proof: ready low two cycles in a row");
`endif

endmodule
