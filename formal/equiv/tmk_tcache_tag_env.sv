// Tag stage of the left tile cache, instantiated as tmk_tcache does, at the
// shipping cache size unless CacheBytes is set. The stage types are the package
// ones, sized for the shipping 16 KB, so a smaller cache zero-extends into
// their set and line fields.
module tmk_tcache_tag_env
  import tmk_pkg::*;
#(
    parameter  int unsigned CacheBytes  = TmkDefaultCfg.CacheBytes,
    localparam int unsigned Banks       = CacheBanks,
    localparam int unsigned Lines       = CacheBytes / TmkDefaultCfg.LineBytes,
    localparam int unsigned Ways        = TmkDefaultCfg.CacheWays,
    localparam int unsigned SetsPerBank = Lines / (Banks * Ways),
    localparam int unsigned SetWidth    = $clog2(SetsPerBank),
    localparam int unsigned WayWidth    = $clog2(Ways),
    localparam int unsigned LineWidth   = $clog2(Lines)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  tmk_sample_t                                     sample_i,
    input  logic                                            sample_valid_i,
    output logic                                            sample_pop_o,
    output tmk_tcache_entry_t                               entry_o,
    output logic                                            entry_push_o,
    input  logic                                            entry_full_i,
    output tmk_tcache_miss_t  [    Banks-1:0]               miss_o,
    output logic              [    Banks-1:0]               miss_push_o,
    input  logic              [    Banks-1:0]               miss_full_i,
    input  logic              [    Banks-1:0]               release_valid_i,
    input  logic              [    Banks-1:0][SetWidth-1:0] release_set_i,
    input  logic              [    Banks-1:0][WayWidth-1:0] release_way_i,
    input  logic                                            fill_done_i,
    input  logic              [LineWidth-1:0]               fill_line_i,
    output logic              [    Lines-1:0]               filled_o
);

  function automatic tmk_cfg_t env_cfg();
    tmk_cfg_t cfg = TmkDefaultCfg;
    cfg.CacheBytes = CacheBytes;
    return cfg;
  endfunction

  localparam tmk_cfg_t Cfg = env_cfg();

  tmk_tcache_tag #(
      .Cfg      (Cfg),
      .Right    (1'b0),
      .FifoDepth(Cfg.LeftFifoDepth),
      .entry_t  (tmk_tcache_entry_t),
      .miss_t   (tmk_tcache_miss_t)
  ) u_tag (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .sample_i       (sample_i),
      .sample_valid_i (sample_valid_i),
      .sample_pop_o   (sample_pop_o),
      .entry_o        (entry_o),
      .entry_push_o   (entry_push_o),
      .entry_full_i   (entry_full_i),
      .miss_o         (miss_o),
      .miss_push_o    (miss_push_o),
      .miss_full_i    (miss_full_i),
      .release_valid_i(release_valid_i),
      .release_set_i  (release_set_i),
      .release_way_i  (release_way_i),
      .fill_done_i    (fill_done_i),
      .fill_line_i    (fill_line_i),
      .filled_o       (filled_o)
  );

endmodule
