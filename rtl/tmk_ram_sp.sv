// Single-port RAM, simulation model
module tmk_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] memory_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      memory_q[addr_i] <= wdata_i;
    end
  end

  // Read data holds until the next read
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= memory_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  // Assertions
`ifndef SYNTHESIS
  if (2 ** AddrWidth != Depth) begin : gen_address_check
    assert property (@(posedge clk_i) req_i |-> addr_i < AddrWidth'(Depth))
    else $error("tmk_ram_sp: address %0d beyond depth %0d", addr_i, Depth);
  end
`endif

endmodule
