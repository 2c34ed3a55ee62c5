// Right-column delay of the vertical pass: the right codes taken at column
// step s leave at step s + o, so the window sees column xc - o.
//
// Entry s mod Depth of a single-port RAM holds the codes of step s. The read
// for step s (entry s - o) is made in the first free cycle after step s - 1 is
// taken, and the write of step s in the cycle it is taken, so even at o = 1
// the read comes after the write it needs. At o = 0 the RAM stays idle and the
// codes pass straight through.
module tmk_vagg_delay
  import tmk_pkg::*;
#(
    parameter int unsigned Depth = SearchRange,
    parameter type column_t = code_t[WindowSize-1:0],
    localparam int unsigned StepWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    flush_i,
    input  logic    [StepWidth-1:0] offset_i,
    // Codes of the step taken this cycle
    input  column_t                 column_i,
    input  logic                    step_i,
    // Delayed codes of the next step are ready
    output logic                    ready_o,
    output column_t                 column_o
);

  localparam int unsigned Width = $bits(column_t);

  if (Depth < 2 || 2 ** StepWidth != Depth) begin : gen_config_check
    $error("tmk_vagg_delay: the depth must be a power of two");
  end

  logic bypass;
  logic [StepWidth-1:0] step_q;
  logic fetched_q;
  logic read;
  logic write;
  logic [StepWidth-1:0] read_address;
  logic [StepWidth-1:0] address;
  logic [Width-1:0] read_column;

  assign bypass = offset_i == '0;
  assign read = !bypass && !flush_i && !fetched_q;
  assign write = !bypass && step_i;
  assign read_address = step_q - offset_i;
  assign address = write ? step_q : read_address;

  // Step count and read state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q    <= '0;
      fetched_q <= 1'b0;
    end else if (flush_i) begin
      step_q    <= '0;
      fetched_q <= 1'b0;
    end else begin
      if (step_i) begin
        step_q <= step_q + 1'b1;
      end
      if (step_i) begin
        fetched_q <= 1'b0;
      end else if (read) begin
        fetched_q <= 1'b1;
      end
    end
  end

  // Delay RAM
  tmk_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (read || write),
      .we_i   (write),
      .addr_i (address),
      .wdata_i(column_i),
      .rdata_o(read_column)
  );

  assign ready_o  = bypass || fetched_q;
  assign column_o = bypass ? column_i : column_t'(read_column);

  // Assertions
`ifndef SYNTHESIS
  // Handshake and the contract on the offset
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> ready_o && !flush_i)
  else $error("tmk_vagg_delay: step taken without its delayed codes");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read && write));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i && $past(
      rst_ni
  ) |-> $stable(
      offset_i
  ))
  else $error("tmk_vagg_delay: offset changed inside a frame");

  // The read of a step never meets the entry that the step writes
  logic [StepWidth-1:0] read_address_q;

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_address_q <= read_address;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> read_address_q != step_q)
  else $error("tmk_vagg_delay: read of step %0d returned its own entry", step_q);

  // Every entry carries the step since the flush that wrote it, so the codes
  // of step s must be those written at step s - o
  int unsigned steps_q;
  int unsigned written_step_q[Depth];
  column_t written_column_q[Depth];
  logic [Depth-1:0] written_q;
  logic check;
  logic [StepWidth-1:0] entry;

  assign check = step_i && !bypass && steps_q >= int'(offset_i);
  assign entry = read_address;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_q   <= 0;
      written_q <= '0;
    end else if (flush_i) begin
      steps_q   <= 0;
      written_q <= '0;
    end else if (step_i) begin
      steps_q <= steps_q + 1;
      if (write) begin
        written_q[step_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      written_step_q[step_q]   <= steps_q;
      written_column_q[step_q] <= column_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check |-> written_q[entry] && written_step_q[entry] == steps_q - int'(offset_i) &&
    column_o == written_column_q[entry])
  else
    $error(
        "tmk_vagg_delay: step %0d did not get the codes of step %0d",
        steps_q,
        steps_q - int'(offset_i)
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i && bypass |-> column_o == column_i);
`endif

endmodule
