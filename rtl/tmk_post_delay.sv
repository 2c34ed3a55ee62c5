// Left-result delay FIFO on a single-port RAM
//
// A read wins the RAM when the two-entry output buffer has room, and a write
// from the two-entry input buffer takes the other cycles. The unit sees at
// most one result per two cycles, so both sides keep up.
module tmk_post_delay #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic [Width-1:0] data_i,
    input  logic             valid_i,
    output logic             ready_o,
    output logic [Width-1:0] data_o,
    output logic             valid_o,
    input  logic             ready_i
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  typedef logic [AddrWidth:0] pointer_t;
  typedef logic [Width-1:0] data_t;

  // Input buffer
  logic in_full;
  logic in_valid;
  logic [Width-1:0] in_data;
  logic in_pop;
  logic [1:0] in_count;

  tmk_fifo #(
      .Depth  (2),
      .entry_t(data_t)
  ) u_in (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (valid_i && ready_o),
      .data_i (data_i),
      .full_o (in_full),
      .pop_i  (in_pop),
      .valid_o(in_valid),
      .data_o (in_data),
      .count_o(in_count)
  );

  assign ready_o = !in_full;

  // RAM schedule
  pointer_t write_q;
  pointer_t read_q;
  logic read_pending_q;
  logic [1:0] out_count;
  logic out_full;
  logic ram_empty;
  logic ram_full;
  logic ram_read;
  logic ram_write;
  logic [Width-1:0] ram_rdata;

  assign ram_empty = write_q == read_q;
  assign ram_full  = write_q == {~read_q[AddrWidth], read_q[AddrWidth-1:0]};
  assign ram_read  = !ram_empty && (2'(out_count) + 2'(read_pending_q) < 2'd2);
  assign ram_write = !ram_read && in_valid && !ram_full;
  assign in_pop    = ram_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q        <= '0;
      read_q         <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      write_q        <= '0;
      read_q         <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        write_q <= write_q + 1'b1;
      end
      if (ram_read) begin
        read_q <= read_q + 1'b1;
      end
      read_pending_q <= ram_read;
    end
  end

  tmk_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_read || ram_write),
      .we_i   (ram_write),
      .addr_i (ram_read ? read_q[AddrWidth-1:0] : write_q[AddrWidth-1:0]),
      .wdata_i(in_data),
      .rdata_o(ram_rdata)
  );

  // Output buffer
  tmk_fifo #(
      .Depth  (2),
      .entry_t(data_t)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (read_pending_q),
      .data_i (ram_rdata),
      .full_o (out_full),
      .pop_i  (valid_o && ready_i),
      .valid_o(valid_o),
      .data_o (data_o),
      .count_o(out_count)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_pending_q |-> !out_full || (valid_o && ready_i))
  else $error("tmk_post_delay: read data without room");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ram_read && ram_write))
  else $error("tmk_post_delay: two RAM accesses in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_count <= 2'd2)
  else $error("tmk_post_delay: input buffer count out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      valid_i && !ready_o |=> valid_i && $stable(
      data_i
  ))
  else $error("tmk_post_delay: input changed before ready");
`endif

endmodule
