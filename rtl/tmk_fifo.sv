// Flop FIFO with a show-ahead head, shared by every unit.
//
// The entries sit in a packed vector so that synthesis keeps them in flops.
// A flush empties the FIFO and wins over a push or a pop in the same cycle.
// A push into a full FIFO is allowed only together with a pop.
module tmk_fifo #(
    parameter  int unsigned Depth      = 2,
    parameter  type         entry_t    = logic,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                    clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    flush_i,
    input  logic                    push_i,
    input  entry_t                  data_i,
    output logic                    full_o,
    input  logic                    pop_i,
    output logic                    valid_o,
    output entry_t                  data_o,
    output logic   [CountWidth-1:0] count_o
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [PointerWidth-1:0] pointer_t;

  if (Depth < 1) begin : gen_depth_check
    $error("tmk_fifo: Depth must be at least 1");
  end

  entry_t [Depth-1:0] entry_q;
  pointer_t write_q;
  pointer_t read_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  assign push = push_i && !flush_i;
  assign pop  = pop_i && !flush_i;

  function automatic pointer_t next_pointer(input pointer_t pointer);
    return (pointer == pointer_t'(Depth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_q <= next_pointer(write_q);
      end
      if (pop) begin
        read_q <= next_pointer(read_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Storage, no reset
  for (genvar i = 0; i < Depth; i++) begin : gen_entry
    always_ff @(posedge clk_i) begin
      if (push && write_q == pointer_t'(i)) begin
        entry_q[i] <= data_i;
      end
    end
  end

  assign valid_o = count_q != '0;
  assign data_o  = entry_q[read_q];
  assign full_o  = count_q == CountWidth'(Depth);
  assign count_o = count_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && full_o |-> pop)
  else $error("tmk_fifo: push into a full FIFO");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> valid_o)
  else $error("tmk_fifo: pop from an empty FIFO");

  // The count can pass the depth only where its width holds a larger value
  if (2 ** CountWidth - 1 > Depth) begin : gen_count_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth))
    else $error("tmk_fifo: count beyond depth");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !pop_i && !flush_i |=> valid_o && $stable(
      data_o
  ))
  else $error("tmk_fifo: head changed while it waited");
`endif

endmodule
