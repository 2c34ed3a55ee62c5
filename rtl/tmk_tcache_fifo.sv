// Tile cache FIFO with show-ahead output and flush
module tmk_tcache_fifo #(
    parameter  int unsigned Depth      = 4,
    parameter  type         entry_t    = logic,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic                    push_i,
    input  entry_t                  data_i,
    input  logic                    pop_i,
    output entry_t                  data_o,
    output logic                    empty_o,
    output logic                    full_o,
    output logic   [CountWidth-1:0] count_o
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [PointerWidth-1:0] pointer_t;

  entry_t                    storage_q[Depth];
  pointer_t                  write_q;
  pointer_t                  read_q;
  logic     [CountWidth-1:0] count_q;
  logic                      do_push;
  logic                      do_pop;

  assign do_push = push_i && !flush_i;
  assign do_pop  = pop_i && !flush_i;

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
      if (do_push) begin
        write_q <= (write_q == pointer_t'(Depth - 1)) ? '0 : write_q + 1'b1;
      end
      if (do_pop) begin
        read_q <= (read_q == pointer_t'(Depth - 1)) ? '0 : read_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(do_push) - CountWidth'(do_pop);
    end
  end

  // Payload storage, no reset
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      storage_q[write_q] <= data_i;
    end
  end

  assign data_o  = storage_q[read_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));
  assign count_o = count_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o || flush_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o || flush_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));
`endif

endmodule
