// Source tile cache of one camera
//
// A prefetching, non-blocking cache: the tag stage allocates the lines of each
// sample far ahead of use and counts references, an in-order FIFO holds the
// samples, and the data stage serves each sample once its lines are filled.
// The left instance holds left luma and left chroma lines, the right instance
// right luma. A frame start or abort drops every line and sample.
module tmk_tcache
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t    Cfg       = TmkDefaultCfg,
    parameter logic        Right     = 1'b0,
    parameter int unsigned FifoDepth = Cfg.LeftFifoDepth
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  tmk_frame_cfg_t cfg_i,
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    input  tmk_sample_t    sample_i,
    input  logic           sample_valid_i,
    output logic           sample_ready_o,
    output tmk_rd_req_t    rd_req_o,
    output logic           rd_req_valid_o,
    input  logic           rd_req_ready_i,
    input  tmk_rd_beat_t   rd_beat_i,
    input  logic           rd_beat_valid_i,
    output tmk_quad_t      quad_o,
    output logic           quad_valid_o,
    input  logic           quad_ready_i
);

  localparam int unsigned Banks = CacheBanks;
  localparam int unsigned Lines = Cfg.CacheBytes / Cfg.LineBytes;
  localparam int unsigned Ways = Cfg.CacheWays;
  localparam int unsigned SetsPerBank = Lines / (Banks * Ways);
  localparam int unsigned SetWidth = $clog2(SetsPerBank);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned LineWidth = $clog2(Lines);
  localparam int unsigned OffsetWidth = $clog2(Cfg.LineBytes);
  localparam int unsigned MissQueueDepth = 4;

  logic                                            flush;

  tmk_sample_t                                     input_sample;
  logic                                            input_valid;
  logic                                            input_pop;

  tmk_tcache_entry_t                               tag_entry;
  logic                                            tag_entry_push;
  tmk_tcache_miss_t  [    Banks-1:0]               tag_miss;
  logic              [    Banks-1:0]               tag_miss_push;
  logic              [    Banks-1:0]               miss_full;

  tmk_tcache_entry_t                               fifo_entry;
  logic                                            fifo_valid;
  logic                                            fifo_full;
  logic                                            fifo_pop;

  logic              [    Lines-1:0]               filled;
  logic              [    Banks-1:0]               release_valid;
  logic              [    Banks-1:0][SetWidth-1:0] release_set;
  logic              [    Banks-1:0][WayWidth-1:0] release_way;
  logic                                            fill_done;
  logic              [LineWidth-1:0]               fill_line;

  tmk_tcache_fifo #(
      .Cfg      (Cfg),
      .FifoDepth(FifoDepth)
  ) u_fifo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_start_i (frame_start_i),
      .frame_abort_i (frame_abort_i),
      .flush_o       (flush),
      .sample_i      (sample_i),
      .sample_valid_i(sample_valid_i),
      .sample_ready_o(sample_ready_o),
      .input_sample_o(input_sample),
      .input_valid_o (input_valid),
      .input_pop_i   (input_pop),
      .entry_i       (tag_entry),
      .entry_push_i  (tag_entry_push),
      .entry_full_o  (fifo_full),
      .entry_o       (fifo_entry),
      .entry_valid_o (fifo_valid),
      .entry_pop_i   (fifo_pop)
  );

  tmk_tcache_tag #(
      .Cfg      (Cfg),
      .Right    (Right),
      .FifoDepth(FifoDepth),
      .entry_t  (tmk_tcache_entry_t),
      .miss_t   (tmk_tcache_miss_t)
  ) u_tag (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .sample_i       (input_sample),
      .sample_valid_i (input_valid),
      .sample_pop_o   (input_pop),
      .entry_o        (tag_entry),
      .entry_push_o   (tag_entry_push),
      .entry_full_i   (fifo_full),
      .miss_o         (tag_miss),
      .miss_push_o    (tag_miss_push),
      .miss_full_i    (miss_full),
      .release_valid_i(release_valid),
      .release_set_i  (release_set),
      .release_way_i  (release_way),
      .fill_done_i    (fill_done),
      .fill_line_i    (fill_line),
      .filled_o       (filled)
  );

  tmk_tcache_miss #(
      .Cfg       (Cfg),
      .Right     (Right),
      .QueueDepth(MissQueueDepth),
      .miss_t    (tmk_tcache_miss_t)
  ) u_miss (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .flush_i       (flush),
      .miss_i        (tag_miss),
      .miss_push_i   (tag_miss_push),
      .miss_full_o   (miss_full),
      .rd_req_o      (rd_req_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i)
  );

  tmk_tcache_data #(
      .Cfg    (Cfg),
      .entry_t(tmk_tcache_entry_t)
  ) u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .entry_i        (fifo_entry),
      .entry_valid_i  (fifo_valid),
      .entry_pop_o    (fifo_pop),
      .filled_i       (filled),
      .release_valid_o(release_valid),
      .release_set_o  (release_set),
      .release_way_o  (release_way),
      .rd_beat_i      (rd_beat_i),
      .rd_beat_valid_i(rd_beat_valid_i),
      .fill_done_o    (fill_done),
      .fill_line_o    (fill_line),
      .quad_o         (quad_o),
      .quad_valid_o   (quad_valid_o),
      .quad_ready_i   (quad_ready_i)
  );

  // Assertions
  if (Banks != CacheBanks || Lines != CacheLines || SetWidth != CacheSetWidth ||
      WayWidth != CacheWayWidth || OffsetWidth != CacheOffsetWidth) begin : gen_config_check
    $error("tmk_tcache: cache geometry does not match the package stage types");
  end

`ifndef SYNTHESIS
  // Quiet during an abort
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frame_abort_i |-> !quad_valid_o && !rd_req_valid_o);
`endif

endmodule
