// Small FIFO in flops for the mesh pipelines
module tmk_mesh_fifo #(
    parameter int unsigned Depth = 8,
    parameter type data_t = logic,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   clear_i,
    input  logic                   push_i,
    input  data_t                  data_i,
    input  logic                   pop_i,
    output data_t                  data_o,
    output logic                   empty_o,
    output logic  [CountWidth-1:0] count_o
);

  // The entries are a packed vector so that synthesis keeps them in flops
  data_t [Depth-1:0] entry_q;
  logic [PtrWidth-1:0] read_q;
  logic [PtrWidth-1:0] write_q;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= next_ptr(write_q);
      end
      if (pop_i) begin
        read_q <= next_ptr(read_q);
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (push_i && (write_q == PtrWidth'(i))) begin
        entry_q[i] <= data_i;
      end
    end
  end

  assign data_o  = entry_q[read_q];
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i && push_i && !pop_i |->
                   count_q < CountWidth'(Depth))
  else $error("tmk_mesh_fifo: overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i && pop_i |-> count_q != '0)
  else $error("tmk_mesh_fifo: underflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth))
  else $error("tmk_mesh_fifo: count beyond depth");
`endif

endmodule
