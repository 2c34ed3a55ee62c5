// Small flop FIFO for the ring write queues
module tmk_lbuf_fifo #(
    parameter  int unsigned Depth        = 2,
    parameter  type         entry_t      = logic,
    localparam int unsigned CountWidth   = $clog2(Depth + 1),
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   flush_i,
    input  entry_t data_i,
    input  logic   valid_i,
    output logic   ready_o,
    output entry_t data_o,
    output logic   valid_o,
    input  logic   ready_i
);

  entry_t                    storage_q       [Depth];
  logic   [PointerWidth-1:0] read_pointer_q;
  logic   [PointerWidth-1:0] write_pointer_q;
  logic   [  CountWidth-1:0] count_q;
  logic                      push;
  logic                      pop;

  assign ready_o = (count_q < CountWidth'(Depth));
  assign valid_o = (count_q != '0);
  assign data_o  = storage_q[read_pointer_q];
  assign push    = valid_i && ready_o;
  assign pop     = valid_o && ready_i;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
      count_q         <= '0;
    end else if (flush_i) begin
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == PointerWidth'(Depth - 1)) ? '0 :
            write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == PointerWidth'(Depth - 1)) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_pointer_q] <= data_i;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth))
  else $error("tmk_lbuf_fifo: count beyond depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop |-> count_q != '0))
  else $error("tmk_lbuf_fifo: underflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (count_q == CountWidth'(Depth) && !pop && !flush_i |=> count_q == CountWidth'(Depth)))
  else $error("tmk_lbuf_fifo: overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (valid_o && !ready_i && !flush_i |=> valid_o && $stable(
      data_o
  )))
  else $error("tmk_lbuf_fifo: head changed while stalled");
`endif

endmodule
