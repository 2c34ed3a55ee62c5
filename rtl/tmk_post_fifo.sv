// Register FIFO with a valid/ready output
module tmk_post_fifo #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    output logic                  full_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  valid_o,
    input  logic                  ready_i,
    output logic [     Width-1:0] data_o
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [PointerWidth-1:0] pointer_t;

  logic [Depth-1:0][Width-1:0] entry_q;
  pointer_t write_q;
  pointer_t read_q;
  logic [CountWidth-1:0] count_q;
  logic pop;

  assign pop = valid_o && ready_i;

  function automatic pointer_t next_pointer(input pointer_t pointer);
    next_pointer = (pointer == pointer_t'(Depth - 1)) ? '0 : pointer + 1'b1;
  endfunction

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
      if (push_i) begin
        write_q <= next_pointer(write_q);
      end
      if (pop) begin
        read_q <= next_pointer(read_q);
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_q] <= data_i;
    end
  end

  assign valid_o = count_q != '0;
  assign data_o  = entry_q[read_q];
  assign full_o  = count_q == CountWidth'(Depth);
  assign count_o = count_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o || pop)
  else $error("tmk_post_fifo: push into a full FIFO");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth))
  else $error("tmk_post_fifo: count beyond depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i && !flush_i |=> valid_o && $stable(
      data_o
  ))
  else $error("tmk_post_fifo: output changed before ready");
`endif

endmodule
