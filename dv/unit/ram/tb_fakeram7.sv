// Behavioral stand-in for a fakeram7 macro. The output is scrambled after
// writes and idle cycles so that the wrapper cannot rely on it holding.
module tb_fakeram7 #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Depth)-1:0] addr_in,
    input  logic [        Width-1:0] wd_in,
    output logic [        Width-1:0] rd_out
);

  logic [Width-1:0] memory[Depth];

  function automatic logic [Width-1:0] scramble();
    logic [Width-1:0] value;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      value = (value << 32) | Width'($urandom);
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
      rd_out <= scramble();
    end else if (ce_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= scramble();
    end
  end

endmodule
