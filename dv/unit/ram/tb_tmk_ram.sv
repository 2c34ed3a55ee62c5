// RAM wrapper test over the shapes the design uses and a few odd ones
module tb_tmk_ram;

  localparam int ShapeCount = 9;
  localparam int Depths[ShapeCount] = '{1280, 1280, 1280, 256, 640, 64, 100, 300, 2048};
  localparam int Widths[ShapeCount] = '{72, 36, 32, 128, 16, 64, 50, 40, 1};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [ShapeCount-1:0] done;
  int errors[ShapeCount];
  int reads[ShapeCount];

  always #5 clk = ~clk;

  for (genvar shape = 0; shape < ShapeCount; shape++) begin : gen_shape
    tb_ram_check #(
        .Depth(Depths[shape]),
        .Width(Widths[shape])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (done[shape]),
        .errors_o(errors[shape]),
        .reads_o (reads[shape])
    );
  end

  initial begin
    int total_errors;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    @(posedge clk);
    total_errors = 0;
    for (int shape = 0; shape < ShapeCount; shape++) begin
      $display("ram %0dx%0d: %0d reads checked, %0d errors", Depths[shape], Widths[shape],
               reads[shape], errors[shape]);
      total_errors += errors[shape];
      if (reads[shape] < 1000) begin
        $fatal(1, "ram %0dx%0d: too few reads checked", Depths[shape], Widths[shape]);
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", total_errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
