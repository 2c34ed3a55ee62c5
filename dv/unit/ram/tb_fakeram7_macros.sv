// Named fakeram7 stand-ins for the synthesis mapping test

`define TB_FAKERAM7(DEPTH, WIDTH, ADDR_WIDTH)                \
module fakeram7_``DEPTH``x``WIDTH (                          \
    input  logic                  clk,                       \
    input  logic                  ce_in,                     \
    input  logic                  we_in,                     \
    input  logic [ADDR_WIDTH-1:0] addr_in,                   \
    input  logic [     WIDTH-1:0] wd_in,                     \
    output logic [     WIDTH-1:0] rd_out                     \
);                                                           \
  tb_fakeram7 #(                                             \
      .Depth(DEPTH),                                         \
      .Width(WIDTH)                                          \
  ) u_model (                                                \
      .clk    (clk),                                         \
      .ce_in  (ce_in),                                       \
      .we_in  (we_in),                                       \
      .addr_in(addr_in),                                     \
      .wd_in  (wd_in),                                       \
      .rd_out (rd_out)                                       \
  );                                                         \
endmodule

`TB_FAKERAM7(2048, 39, 11)
`TB_FAKERAM7(256, 256, 8)
`TB_FAKERAM7(64, 256, 6)
`TB_FAKERAM7(256, 32, 8)
`TB_FAKERAM7(256, 34, 8)
`TB_FAKERAM7(128, 64, 7)
`TB_FAKERAM7(64, 21, 6)
`TB_FAKERAM7(64, 25, 6)
`TB_FAKERAM7(64, 28, 6)
