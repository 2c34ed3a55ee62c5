// Mesh interpolation of one camera: node-row fetch, row buffers, column and pixel stages
module tmk_mesh_camera
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg,
    parameter logic Camera = 1'b0,
    parameter logic Chroma = 1'b1
) (
    input  logic         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         frame_start_i,
    input  logic         frame_abort_i,
    input  coord_t       width_i,
    input  coord_t       height_i,
    input  addr_t        base_i,
    input  addr_t        stride_i,
    output tmk_rd_req_t  req_o,
    output logic         req_valid_o,
    input  logic         req_ready_i,
    input  tmk_rd_beat_t beat_i,
    input  logic         beat_valid_i,
    output tmk_sample_t  sample_o,
    output logic         sample_valid_o,
    input  logic         sample_ready_i
);

  localparam int unsigned NodeBeats = (Cfg.MaxWidth / 2 + 8 + 15) / 16;
  localparam int unsigned RamAddrWidth = $clog2(Cfg.MeshRowBuffers * NodeBeats);
  localparam int unsigned NodeRowWidth = $clog2(Cfg.MaxHeight / 16 + 2);
  localparam int unsigned Buffers = Cfg.MeshRowBuffers;
  localparam int unsigned ColumnWidth = 36;

  // Fetch
  logic [NodeRowWidth-1:0] node_row;
  logic [NodeRowWidth-1:0] rows_started;
  logic [     Buffers-1:0] buffer_full;
  logic                    write;
  logic [RamAddrWidth-1:0] write_addr;
  logic [   DataWidth-1:0] write_data;

  tmk_mesh_fetch #(
      .Cfg   (Cfg),
      .Camera(Camera)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_start_i (frame_start_i),
      .frame_abort_i (frame_abort_i),
      .width_i       (width_i),
      .height_i      (height_i),
      .base_i        (base_i),
      .stride_i      (stride_i),
      .node_row_i    (node_row),
      .rows_started_o(rows_started),
      .buffer_full_o (buffer_full),
      .req_o         (req_o),
      .req_valid_o   (req_valid_o),
      .req_ready_i   (req_ready_i),
      .beat_i        (beat_i),
      .beat_valid_i  (beat_valid_i),
      .write_o       (write),
      .write_addr_o  (write_addr),
      .write_data_o  (write_data)
  );

  // Row buffers, all three in one RAM so that the node rows of a camera
  // take few macros. Writes and reads never meet, the column stage waits.
  logic                    read;
  logic [RamAddrWidth-1:0] read_addr;
  logic [   DataWidth-1:0] read_data;

  tmk_ram_sp #(
      .Depth(Buffers * NodeBeats),
      .Width(DataWidth)
  ) u_rows (
      .clk_i  (clk_i),
      .req_i  (write || read),
      .we_i   (write),
      .addr_i (write ? write_addr : read_addr),
      .wdata_i(write_data),
      .rdata_o(read_data)
  );

  // Column values
  logic [1:0][ColumnWidth-1:0] column;
  logic                        column_valid;
  logic                        column_pop;

  tmk_mesh_column #(
      .Cfg(Cfg)
  ) u_column (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_start_i (frame_start_i),
      .frame_abort_i (frame_abort_i),
      .width_i       (width_i),
      .height_i      (height_i),
      .rows_started_i(rows_started),
      .buffer_full_i (buffer_full),
      .node_row_o    (node_row),
      .write_i       (write),
      .read_o        (read),
      .read_addr_o   (read_addr),
      .read_data_i   (read_data),
      .column_o      (column),
      .column_valid_o(column_valid),
      .column_pop_i  (column_pop)
  );

  // Pixels and samples
  tmk_mesh_pixel #(
      .Chroma(Chroma)
  ) u_pixel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_start_i (frame_start_i),
      .frame_abort_i (frame_abort_i),
      .width_i       (width_i),
      .height_i      (height_i),
      .column_i      (column),
      .column_valid_i(column_valid),
      .column_pop_o  (column_pop),
      .sample_o      (sample_o),
      .sample_valid_o(sample_valid_o),
      .sample_ready_i(sample_ready_i)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && read))
  else $error("tmk_mesh_camera: row buffer read and written in one cycle");
`endif

endmodule
