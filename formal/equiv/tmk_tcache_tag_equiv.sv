// Miter of the left tile cache's tag stage against its m024 mutant, instantiated
// as tmk_tcache does, at the shipping cache size unless CacheBytes is set
module tmk_tcache_tag_equiv
  import tmk_pkg::*;
#(
    parameter  int unsigned CacheBytes  = TmkDefaultCfg.CacheBytes,
    localparam int unsigned Banks       = 4,
    localparam int unsigned Lines       = CacheBytes / TmkDefaultCfg.LineBytes,
    localparam int unsigned Ways        = TmkDefaultCfg.CacheWays,
    localparam int unsigned SetsPerBank = Lines / (Banks * Ways),
    localparam int unsigned SetWidth    = $clog2(SetsPerBank),
    localparam int unsigned WayWidth    = $clog2(Ways),
    localparam int unsigned LineWidth   = $clog2(Lines)
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      flush_i,
    input tmk_sample_t                               sample_i,
    input logic                                      sample_valid_i,
    input logic                                      entry_full_i,
    input logic        [    Banks-1:0]               miss_full_i,
    input logic        [    Banks-1:0]               release_valid_i,
    input logic        [    Banks-1:0][SetWidth-1:0] release_set_i,
    input logic        [    Banks-1:0][WayWidth-1:0] release_way_i,
    input logic                                      fill_done_i,
    input logic        [LineWidth-1:0]               fill_line_i
);

  function automatic tmk_cfg_t equiv_cfg();
    tmk_cfg_t cfg = TmkDefaultCfg;
    cfg.CacheBytes = CacheBytes;
    return cfg;
  endfunction

  localparam tmk_cfg_t Cfg = equiv_cfg();

  // The stage types are the package ones, sized for the shipping 16 KB. In a
  // smaller cache their set and line fields are wider than the stage drives,
  // and both copies zero-extend into them alike.
  typedef struct packed {
    logic                         sample_pop;
    tmk_tcache_entry_t            entry;
    logic                         entry_push;
    tmk_tcache_miss_t [Banks-1:0] miss;
    logic [Banks-1:0]             miss_push;
    logic [Lines-1:0]             filled;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  tmk_tcache_tag #(
      .Cfg      (Cfg),
      .Right    (1'b0),
      .FifoDepth(Cfg.LeftFifoDepth),
      .entry_t  (tmk_tcache_entry_t),
      .miss_t   (tmk_tcache_miss_t)
  ) u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .sample_i       (sample_i),
      .sample_valid_i (sample_valid_i),
      .sample_pop_o   (original.sample_pop),
      .entry_o        (original.entry),
      .entry_push_o   (original.entry_push),
      .entry_full_i   (entry_full_i),
      .miss_o         (original.miss),
      .miss_push_o    (original.miss_push),
      .miss_full_i    (miss_full_i),
      .release_valid_i(release_valid_i),
      .release_set_i  (release_set_i),
      .release_way_i  (release_way_i),
      .fill_done_i    (fill_done_i),
      .fill_line_i    (fill_line_i),
      .filled_o       (original.filled)
  );

  tmk_tcache_tag_mutant #(
      .Cfg      (Cfg),
      .Right    (1'b0),
      .FifoDepth(Cfg.LeftFifoDepth),
      .entry_t  (tmk_tcache_entry_t),
      .miss_t   (tmk_tcache_miss_t)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .sample_i       (sample_i),
      .sample_valid_i (sample_valid_i),
      .sample_pop_o   (mutant.sample_pop),
      .entry_o        (mutant.entry),
      .entry_push_o   (mutant.entry_push),
      .entry_full_i   (entry_full_i),
      .miss_o         (mutant.miss),
      .miss_push_o    (mutant.miss_push),
      .miss_full_i    (miss_full_i),
      .release_valid_i(release_valid_i),
      .release_set_i  (release_set_i),
      .release_way_i  (release_way_i),
      .fill_done_i    (fill_done_i),
      .fill_line_i    (fill_line_i),
      .filled_o       (mutant.filled)
  );

  // Reset in the first cycle, any input after it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Induction invariant: the control registers agree, a tag agrees while its
  // line is valid and the lookup registers agree while they hold a sample.
  // Tags and lookup registers have no reset, so the copies start apart.
  always_comb begin
    if (rst_ni) begin
      assert (u_original.valid_q == u_mutant.valid_q);
      assert (u_original.pending_q == u_mutant.pending_q);
      assert (u_original.ref_q == u_mutant.ref_q);
      assert (u_original.rotate_q == u_mutant.rotate_q);
      assert (u_original.lookup_valid_q == u_mutant.lookup_valid_q);
      if (u_original.lookup_valid_q) begin
        assert (u_original.lookup_key_q == u_mutant.lookup_key_q);
        assert (u_original.lookup_set_q == u_mutant.lookup_set_q);
        assert (u_original.lookup_used_q == u_mutant.lookup_used_q);
        assert (u_original.lookup_entry_q == u_mutant.lookup_entry_q);
      end
      for (int unsigned b = 0; b < Banks; b++) begin
        for (int unsigned s = 0; s < SetsPerBank; s++) begin
          for (int unsigned w = 0; w < Ways; w++) begin
            if (u_original.valid_q[b][s][w]) begin
              assert (u_original.tag_q[b][s][w] == u_mutant.tag_q[b][s][w]);
            end
          end
        end
      end
    end
  end

  // Outputs, each payload in the cycles its push or pop defines it
  always_comb begin
    if (rst_ni) begin
      assert (original.sample_pop == mutant.sample_pop);
      assert (original.entry_push == mutant.entry_push);
      if (original.entry_push) begin
        assert (original.entry == mutant.entry);
      end
      assert (original.miss_push == mutant.miss_push);
      for (int unsigned b = 0; b < Banks; b++) begin
        if (original.miss_push[b]) begin
          assert (original.miss[b] == mutant.miss[b]);
        end
      end
      assert (original.filled == mutant.filled);
    end
  end

endmodule
