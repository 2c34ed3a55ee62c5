// Random run of the delay proof harness in Verilator, so that its checks and
// the assertions of tmk_vagg_delay also run as concurrent SVA
module tb_vagg_delay_proof #(
    parameter int unsigned Depth  = 8,
    parameter int unsigned Bits   = 4,
    parameter int unsigned Cycles = 200000
);

  localparam int unsigned StepWidth = $clog2(Depth);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush;
  logic [StepWidth-1:0] offset;
  logic [Bits-1:0] column;
  logic offer;
  logic pick;

  tmk_vagg_delay_proof #(
      .Depth(Depth),
      .Bits (Bits)
  ) u_proof (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .flush_i (flush),
      .offset_i(offset),
      .column_i(column),
      .offer_i (offer),
      .pick_i  (pick)
  );

  always #5 clk = !clk;

  // Stimulus: a new offset at each flush, rare resets, input gaps, and one
  // watched step picked at random in each frame
  int unsigned seed;
  int unsigned cycle;

  initial begin
    if (!$value$plusargs("tb_seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    flush  = 1'b0;
    offset = '0;
    column = '0;
    offer  = 1'b0;
    pick   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if ($urandom_range(4999) == 0) begin
        rst_n  = 1'b0;
        offset = StepWidth'($urandom);
        @(negedge clk);
        rst_n = 1'b1;
      end
      flush = $urandom_range(Depth * 8) == 0;
      if (flush) begin
        case ($urandom_range(
            3
        ))
          0: offset = '0;
          1: offset = StepWidth'(Depth - 1);
          default: offset = StepWidth'($urandom);
        endcase
      end
      for (int k = 0; k < Bits; k++) begin
        column[k] = 1'($urandom);
      end
      offer = $urandom_range(3) != 0;
      pick  = $urandom_range(Depth) == 0;
    end
    $display("PASS tb_vagg_delay_proof depth %0d, %0d bits, %0d cycles", Depth, Bits, Cycles);
    $finish;
  end

endmodule
