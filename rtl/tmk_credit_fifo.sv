// Valid bits and output FIFO of a fixed-latency pipeline that issues only
// against free FIFO entries.
//
// A credit is taken when an entry is issued and given back when the entry
// leaves the FIFO, so every entry in flight already owns a FIFO place and the
// pipeline never stalls. The result of the last stage is pushed when that
// stage is valid. A credit given back in a cycle is used from the next one,
// which keeps the consumer's ready out of the issue path.
module tmk_credit_fifo #(
    parameter int unsigned Latency = 1,
    parameter int unsigned Depth   = Latency + 2,
    parameter type         entry_t = logic
) (
    input  logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 flush_i,
    input  logic                 issue_i,
    output logic                 available_o,
    output logic   [Latency-1:0] stage_valid_o,
    input  entry_t               data_i,
    output logic                 valid_o,
    output entry_t               data_o,
    input  logic                 ready_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  if (Latency < 1 || Depth < 1) begin : gen_size_check
    $error("tmk_credit_fifo: Latency and Depth must be at least 1");
  end

  // Pipeline stages holding an issued entry
  logic [Latency-1:0] stage_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (flush_i) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= Latency'({stage_valid_q, issue_i});
    end
  end

  assign stage_valid_o = stage_valid_q;

  // Credits taken by issued entries
  logic [CountWidth-1:0] taken_q;
  logic pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (flush_i) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q + CountWidth'(issue_i) - CountWidth'(pop);
    end
  end

  assign available_o = taken_q < CountWidth'(Depth);

  // Entries
  logic fifo_full;
  logic fifo_valid;
  logic [CountWidth-1:0] fifo_count;

  assign valid_o = fifo_valid && !flush_i;
  assign pop = valid_o && ready_i;

  tmk_fifo #(
      .Depth  (Depth),
      .entry_t(entry_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (stage_valid_q[Latency-1]),
      .data_i (data_i),
      .full_o (fifo_full),
      .pop_i  (pop),
      .valid_o(fifo_valid),
      .data_o (data_o),
      .count_o(fifo_count)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i && !flush_i |-> available_o)
  else $error("tmk_credit_fifo: issue without a free entry");

  // Every credit belongs to exactly one entry, in a stage or in the FIFO
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(taken_q) == $countones(
      stage_valid_q
  ) + int'(fifo_count))
  else
    $error(
        "tmk_credit_fifo: %0d credits taken for %0d entries in flight and %0d in the FIFO",
        taken_q,
        $countones(
            stage_valid_q
        ),
        fifo_count
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_full |-> !available_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && !ready_i |=> flush_i || valid_o && $stable(
      data_o
  ));
`endif

endmodule
