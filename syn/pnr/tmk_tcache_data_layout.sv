// Layout top of the data stage of the left tile cache, with its RAM macros
module tmk_tcache_data_layout
  import tmk_pkg::*;
  import tmk_tcache_layout_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       flush_i,
    input  entry_t                                     entry_i,
    input  logic                                       entry_valid_i,
    output logic                                       entry_pop_o,
    input  logic         [    Lines-1:0]               filled_i,
    output logic         [    Banks-1:0]               release_valid_o,
    output logic         [    Banks-1:0][SetWidth-1:0] release_set_o,
    output logic         [    Banks-1:0][WayWidth-1:0] release_way_o,
    input  tmk_rd_beat_t                               rd_beat_i,
    input  logic                                       rd_beat_valid_i,
    output logic                                       fill_done_o,
    output logic         [LineWidth-1:0]               fill_line_o,
    output tmk_quad_t                                  quad_o,
    output logic                                       quad_valid_o,
    input  logic                                       quad_ready_i
);

  tmk_tcache_data #(
      .Cfg    (Cfg),
      .entry_t(entry_t)
  ) u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .entry_i        (entry_i),
      .entry_valid_i  (entry_valid_i),
      .entry_pop_o    (entry_pop_o),
      .filled_i       (filled_i),
      .release_valid_o(release_valid_o),
      .release_set_o  (release_set_o),
      .release_way_o  (release_way_o),
      .rd_beat_i      (rd_beat_i),
      .rd_beat_valid_i(rd_beat_valid_i),
      .fill_done_o    (fill_done_o),
      .fill_line_o    (fill_line_o),
      .quad_o         (quad_o),
      .quad_valid_o   (quad_valid_o),
      .quad_ready_i   (quad_ready_i)
  );

endmodule
