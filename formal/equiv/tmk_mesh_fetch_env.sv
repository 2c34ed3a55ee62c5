// tmk_mesh_fetch of camera 0 as the column stage and the read manager see it.
// Request and write payloads count only under their valid. The width is held
// to the specified 1280 until the first frame start or abort, because the
// width register accepts wider values but no frame runs with them.
module tmk_mesh_fetch_env
  import tmk_pkg::*;
#(
    localparam tmk_cfg_t    Cfg          = TmkDefaultCfg,
    localparam int unsigned NodeBeats    = (Cfg.MaxWidth / 2 + 8 + 15) / 16,
    localparam int unsigned RamAddrWidth = $clog2(Cfg.MeshRowBuffers * NodeBeats),
    localparam int unsigned NodeRowWidth = $clog2(Cfg.MaxHeight / 16 + 2),
    localparam int unsigned Buffers      = Cfg.MeshRowBuffers
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            frame_start_i,
    input  logic                            frame_abort_i,
    input  coord_t                          width_i,
    input  coord_t                          height_i,
    input  addr_t                           base_i,
    input  addr_t                           stride_i,
    input  logic         [NodeRowWidth-1:0] node_row_i,
    output logic         [NodeRowWidth-1:0] rows_started_o,
    output logic         [     Buffers-1:0] buffer_full_o,
    output tmk_rd_req_t                     req_o,
    output logic                            req_valid_o,
    input  logic                            req_ready_i,
    input  tmk_rd_beat_t                    beat_i,
    input  logic                            beat_valid_i,
    output logic                            write_o,
    output logic         [RamAddrWidth-1:0] write_addr_o,
    output logic         [   DataWidth-1:0] write_data_o
);

  // Frame start or abort seen since reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= started_q || frame_start_i || frame_abort_i;
    end
  end

  coord_t                         width;
  tmk_rd_req_t                    req;
  logic        [RamAddrWidth-1:0] write_addr;
  logic        [   DataWidth-1:0] write_data;

  assign width = (!started_q && (width_i > coord_t'(Cfg.MaxWidth))) ? coord_t'(Cfg.MaxWidth) : width_i;

  tmk_mesh_fetch #(
      .Cfg   (Cfg),
      .Camera(1'b0)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_start_i (frame_start_i),
      .frame_abort_i (frame_abort_i),
      .width_i       (width),
      .height_i      (height_i),
      .base_i        (base_i),
      .stride_i      (stride_i),
      .node_row_i    (node_row_i),
      .rows_started_o(rows_started_o),
      .buffer_full_o (buffer_full_o),
      .req_o         (req),
      .req_valid_o   (req_valid_o),
      .req_ready_i   (req_ready_i),
      .beat_i        (beat_i),
      .beat_valid_i  (beat_valid_i),
      .write_o       (write_o),
      .write_addr_o  (write_addr),
      .write_data_o  (write_data)
  );

  assign req_o        = req_valid_o ? req : '0;
  assign write_addr_o = write_o ? write_addr : '0;
  assign write_data_o = write_o ? write_data : '0;

endmodule
