// Layout top of the miss queues of the left tile cache
module tmk_tcache_miss_layout
  import tmk_pkg::*;
  import tmk_tcache_layout_pkg::*;
#(
    parameter logic        Right      = 1'b0,
    parameter int unsigned QueueDepth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  tmk_frame_cfg_t             cfg_i,
    input  logic                       flush_i,
    input  miss_t          [Banks-1:0] miss_i,
    input  logic           [Banks-1:0] miss_push_i,
    output logic           [Banks-1:0] miss_full_o,
    output tmk_rd_req_t                rd_req_o,
    output logic                       rd_req_valid_o,
    input  logic                       rd_req_ready_i
);

  tmk_tcache_miss #(
      .Cfg       (Cfg),
      .Right     (Right),
      .QueueDepth(QueueDepth),
      .miss_t    (miss_t)
  ) u_miss (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .flush_i       (flush_i),
      .miss_i        (miss_i),
      .miss_push_i   (miss_push_i),
      .miss_full_o   (miss_full_o),
      .rd_req_o      (rd_req_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i)
  );

endmodule
