// Random traffic on one tmk_ram_sp instance, checked against an array model
module tb_ram_check #(
    parameter int unsigned Depth  = 256,
    parameter int unsigned Width  = 32,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o,
    output int   reads_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                        req;
  logic                        we;
  logic        [AddrWidth-1:0] addr;
  logic        [    Width-1:0] wdata;
  logic        [    Width-1:0] rdata;

  logic        [    Width-1:0] model          [Depth];
  bit                          written        [Depth];
  logic        [    Width-1:0] expected;
  bit                          expected_known;
  bit                          read_pending;
  int unsigned                 cycle;

  tmk_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      value = (value << 32) | Width'($urandom);
    end
    return value;
  endfunction

  // Stimulus and check
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req <= 1'b0;
      we <= 1'b0;
      addr <= '0;
      wdata <= '0;
      cycle <= 0;
      done_o <= 1'b0;
      errors_o <= 0;
      reads_o <= 0;
      read_pending <= 1'b0;
      expected_known <= 1'b0;
      for (int unsigned index = 0; index < Depth; index++) begin
        written[index] = 1'b0;
      end
    end else if (!done_o) begin
      int unsigned choice;
      int unsigned next_addr;

      // Output check, every cycle once a read has returned
      if (expected_known && rdata !== expected) begin
        errors_o <= errors_o + 1;
        $display("MISMATCH ram %0dx%0d cycle %0d: rdata %h expected %h (%s)", Depth, Width, cycle,
                 rdata, expected, read_pending ? "read" : "hold");
      end
      if (read_pending && expected_known) begin
        reads_o <= reads_o + 1;
      end

      // Model update for the request of this cycle
      read_pending <= req && !we;
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
      if (req && !we) begin
        expected <= model[addr];
        expected_known <= written[addr];
      end

      // Next request: idle, write or read, reads in short sequential runs
      choice = $urandom_range(99);
      next_addr = (choice < 20) ? (int'(addr) + 1) % Depth : $urandom_range(Depth - 1);
      req <= choice >= 10;
      we <= choice >= 10 && choice < 55;
      addr <= AddrWidth'(next_addr);
      wdata <= random_word();

      cycle <= cycle + 1;
      if (cycle == Cycles) begin
        req <= 1'b0;
        done_o <= 1'b1;
      end
    end
  end

endmodule
