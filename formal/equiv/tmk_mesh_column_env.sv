// tmk_mesh_column as the sampler sees it. A column is popped only while it
// is valid, as on every stream of the design, and its value counts only under
// its valid.
module tmk_mesh_column_env
  import tmk_pkg::*;
#(
    localparam tmk_cfg_t    Cfg          = TmkDefaultCfg,
    localparam int unsigned NodeBeats    = (Cfg.MaxWidth / 2 + 8 + 15) / 16,
    localparam int unsigned RamAddrWidth = $clog2(Cfg.MeshRowBuffers * NodeBeats),
    localparam int unsigned NodeRowWidth = $clog2(Cfg.MaxHeight / 16 + 2),
    localparam int unsigned Buffers      = Cfg.MeshRowBuffers,
    localparam int unsigned ColumnWidth  = 32 + 4
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       frame_start_i,
    input  logic                                       frame_abort_i,
    input  coord_t                                     width_i,
    input  coord_t                                     height_i,
    input  logic   [NodeRowWidth-1:0]                  rows_started_i,
    input  logic   [     Buffers-1:0]                  buffer_full_i,
    output logic   [NodeRowWidth-1:0]                  node_row_o,
    input  logic                                       write_i,
    output logic                                       read_o,
    output logic   [RamAddrWidth-1:0]                  read_addr_o,
    input  logic   [   DataWidth-1:0]                  read_data_i,
    output logic   [             1:0][ColumnWidth-1:0] column_o,
    output logic                                       column_valid_o,
    input  logic                                       column_pop_i
);

  logic [1:0][ColumnWidth-1:0] column;

  tmk_mesh_column #(
      .Cfg(Cfg)
  ) u_column (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_start_i (frame_start_i),
      .frame_abort_i (frame_abort_i),
      .width_i       (width_i),
      .height_i      (height_i),
      .rows_started_i(rows_started_i),
      .buffer_full_i (buffer_full_i),
      .node_row_o    (node_row_o),
      .write_i       (write_i),
      .read_o        (read_o),
      .read_addr_o   (read_addr_o),
      .read_data_i   (read_data_i),
      .column_o      (column),
      .column_valid_o(column_valid_o),
      .column_pop_i  (column_pop_i && column_valid_o)
  );

  assign column_o = column_valid_o ? column : '0;

endmodule
