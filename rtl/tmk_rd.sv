// AXI4 read manager
//
// Three clients share one AR channel: the mesh fetcher has fixed priority and
// the two tile caches take turns. Each burst takes an AXI ID from a free list,
// and a per-ID table keeps the client, its tag and the beat count so that R
// beats of any order and interleaving go back to their owner two cycles later.
// The ID returns to the free list with the last beat of its burst.
module tmk_rd
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg      = TmkDefaultCfg,
    parameter type      axi_ar_t = tmk_axi_ar_t,
    parameter type      axi_r_t  = tmk_axi_r_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         frame_abort_i,
    input  tmk_rd_req_t  [RdClients-1:0] req_i,
    input  logic         [RdClients-1:0] req_valid_i,
    output logic         [RdClients-1:0] req_ready_o,
    output tmk_rd_beat_t                 beat_o,
    output logic         [RdClients-1:0] beat_valid_o,
    output axi_ar_t                      axi_ar_o,
    output logic                         axi_ar_valid_o,
    input  logic                         axi_ar_ready_i,
    input  axi_r_t                       axi_r_i,
    input  logic                         axi_r_valid_i,
    output logic                         axi_r_ready_o,
    output logic                         idle_o,
    output tmk_err_t                     err_o,
    output logic                         burst_o
);

  localparam int unsigned Ids = Cfg.ReadIds;
  localparam int unsigned IdBits = Cfg.AxiIdWidth;
  localparam int unsigned IdIndexWidth = (Ids > 1) ? $clog2(Ids) : 1;
  localparam int unsigned CountWidth = $clog2(Ids + 1);
  localparam int unsigned ClientWidth = $clog2(RdClients);

  typedef logic [IdIndexWidth-1:0] id_index_t;
  typedef logic [ClientWidth-1:0] client_t;

  // Free list of IDs, reset full with 0 to Ids-1
  id_index_t                  free_id_q     [Ids];
  id_index_t                  free_head_q;
  id_index_t                  free_tail_q;
  logic      [CountWidth-1:0] free_count_q;
  logic                       free_pop;
  logic                       free_push;
  id_index_t                  free_push_id;

  // Per-ID table
  client_t                    table_client_q[Ids];
  logic      [RdTagWidth-1:0] table_tag_q   [Ids];
  logic      [ BeatWidth-1:0] table_len_q   [Ids];
  logic      [ BeatWidth-1:0] table_beat_q  [Ids];
  logic      [       Ids-1:0] outstanding_q;

  // AR register
  logic                       ar_valid_q;
  id_index_t                  ar_id_q;
  addr_t                      ar_addr_q;
  logic      [ BeatWidth-1:0] ar_len_q;
  logic                       ar_handshake;

  // Arbitration
  logic                       can_issue;
  logic                       issue;
  client_t                    grant;
  logic      [ RdClients-1:0] grant_onehot;
  logic                       cache_turn_q;

  // R stages
  logic                       r_ready_q;
  logic                       r_valid_q;
  id_index_t                  r_id_q;
  logic      [ DataWidth-1:0] r_data_q;
  logic      [           1:0] r_resp_q;
  logic                       r_last_q;
  logic                       r_error;

  logic                       burst_q;
  tmk_err_t                   err_q;
  logic      [RdTagWidth-1:0] beat_tag_q;
  logic      [ BeatWidth-1:0] beat_index_q;
  logic                       beat_last_q;
  logic                       beat_err_q;
  logic      [ DataWidth-1:0] beat_data_q;
  logic      [ RdClients-1:0] beat_valid_q;

  // Client arbitration
  always_comb begin
    grant = client_t'(RdClientMesh);
    if (req_valid_i[RdClientMesh]) begin
      grant = client_t'(RdClientMesh);
    end else if (req_valid_i[RdClientLeft] && req_valid_i[RdClientRight]) begin
      grant = cache_turn_q ? client_t'(RdClientRight) : client_t'(RdClientLeft);
    end else if (req_valid_i[RdClientLeft]) begin
      grant = client_t'(RdClientLeft);
    end else begin
      grant = client_t'(RdClientRight);
    end
  end

  assign can_issue = !ar_valid_q && !frame_abort_i && (free_count_q != '0);
  assign issue = can_issue && (req_valid_i != '0);

  always_comb begin
    grant_onehot        = '0;
    grant_onehot[grant] = 1'b1;
  end

  assign req_ready_o = can_issue ? grant_onehot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_turn_q <= 1'b0;
    end else if (issue && (grant == client_t'(RdClientLeft))) begin
      cache_turn_q <= 1'b1;
    end else if (issue && (grant == client_t'(RdClientRight))) begin
      cache_turn_q <= 1'b0;
    end
  end

  // AR channel
  assign ar_handshake = ar_valid_q && axi_ar_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
      ar_id_q    <= free_id_q[free_head_q];
      ar_addr_q  <= req_i[grant].addr;
      ar_len_q   <= req_i[grant].len;
    end else if (ar_handshake) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_comb begin
    axi_ar_o        = '0;
    axi_ar_o.id     = IdBits'(ar_id_q);
    axi_ar_o.addr   = ar_addr_q;
    axi_ar_o.len    = 8'(ar_len_q);
    axi_ar_o.size   = AxiSize16;
    axi_ar_o.burst  = AxiBurstIncr;
    axi_ar_o.lock   = 1'b0;
    axi_ar_o.cache  = AxiCacheModifiable;
    axi_ar_o.prot   = '0;
    axi_ar_o.qos    = '0;
    axi_ar_o.region = '0;
  end

  assign axi_ar_valid_o = ar_valid_q;

  // Free list
  assign free_pop = issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Ids; i++) begin
        free_id_q[i] <= id_index_t'(i);
      end
      free_head_q  <= '0;
      free_tail_q  <= '0;
      free_count_q <= CountWidth'(Ids);
    end else begin
      if (free_push) begin
        free_id_q[free_tail_q] <= free_push_id;
        free_tail_q            <= (free_tail_q == id_index_t'(Ids - 1)) ? '0 : free_tail_q + 1'b1;
      end
      if (free_pop) begin
        free_head_q <= (free_head_q == id_index_t'(Ids - 1)) ? '0 : free_head_q + 1'b1;
      end
      free_count_q <= free_count_q + CountWidth'(free_push) - CountWidth'(free_pop);
    end
  end

  // R input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= '0;
      r_last_q  <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      r_valid_q <= axi_r_valid_i && r_ready_q;
      if (axi_r_valid_i && r_ready_q) begin
        r_id_q   <= id_index_t'(axi_r_i.id);
        r_resp_q <= axi_r_i.resp;
        r_last_q <= axi_r_i.last;
      end
    end
  end

  // The beat data carries no control, so it stays out of reset
  always_ff @(posedge clk_i) begin
    if (axi_r_valid_i && r_ready_q) begin
      r_data_q <= axi_r_i.data;
    end
  end

  assign axi_r_ready_o = r_ready_q;
  assign r_error = (r_resp_q != AxiRespOkay);
  assign free_push = r_valid_q && r_last_q;
  assign free_push_id = r_id_q;

  // ID table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Ids; i++) begin
        table_client_q[i] <= '0;
        table_tag_q[i]    <= '0;
        table_len_q[i]    <= '0;
        table_beat_q[i]   <= '0;
      end
      outstanding_q <= '0;
    end else begin
      if (issue) begin
        table_client_q[free_id_q[free_head_q]] <= grant;
        table_tag_q[free_id_q[free_head_q]]    <= req_i[grant].tag;
        table_len_q[free_id_q[free_head_q]]    <= req_i[grant].len;
        table_beat_q[free_id_q[free_head_q]]   <= '0;
      end
      if (r_valid_q) begin
        table_beat_q[r_id_q] <= table_beat_q[r_id_q] + 1'b1;
      end
      for (int unsigned i = 0; i < Ids; i++) begin
        if (ar_handshake && (ar_id_q == id_index_t'(i))) begin
          outstanding_q[i] <= 1'b1;
        end else if (r_valid_q && r_last_q && (r_id_q == id_index_t'(i))) begin
          outstanding_q[i] <= 1'b0;
        end
      end
    end
  end

  // Beat routing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
      beat_tag_q   <= '0;
      beat_index_q <= '0;
      beat_last_q  <= 1'b0;
      beat_err_q   <= 1'b0;
    end else begin
      beat_valid_q <= '0;
      if (r_valid_q) begin
        beat_valid_q[table_client_q[r_id_q]] <= 1'b1;
        beat_tag_q <= table_tag_q[r_id_q];
        beat_index_q <= table_beat_q[r_id_q];
        beat_last_q <= r_last_q;
        beat_err_q <= r_error;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      beat_data_q <= r_data_q;
    end
  end

  always_comb begin
    beat_o.data = beat_data_q;
    beat_o.tag  = beat_tag_q;
    beat_o.beat = beat_index_q;
    beat_o.last = beat_last_q;
    beat_o.err  = beat_err_q;
  end

  assign beat_valid_o = beat_valid_q;

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= 1'b0;
      err_q   <= '0;
    end else begin
      burst_q         <= ar_handshake;
      err_q.rd_slverr <= r_valid_q && ((r_resp_q == AxiRespSlvErr) || (r_resp_q == AxiRespExOkay));
      err_q.rd_decerr <= r_valid_q && (r_resp_q == AxiRespDecErr);
      err_q.wr_slverr <= 1'b0;
      err_q.wr_decerr <= 1'b0;
    end
  end

  assign burst_o = burst_q;
  assign err_o   = err_q;
  assign idle_o  = !ar_valid_q && (outstanding_q == '0);

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Ids >= 2 && Ids <= 2 ** IdBits && (Ids & (Ids - 1)) == 0)
    else $fatal(1, "tmk_rd: ReadIds must be a power of two that fits the AXI ID");
  end

  // AR valid and payload hold until ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(
      axi_ar_o
  ));

  // Clients hold a request until ready, unless the frame aborts
  for (genvar c = 0; c < RdClients; c++) begin : gen_client_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[c] && !req_ready_o[c] && !frame_abort_i |=>
        frame_abort_i || (req_valid_i[c] && $stable(
        req_i[c]
    )));
  end

  // No new request while aborting
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_abort_i |-> !issue);

  // Every R beat belongs to an outstanding ID and stays within its burst
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_r_valid_i && axi_r_ready_o |-> outstanding_q[id_index_t'(axi_r_i.id)]);
  if (Ids < 2 ** IdBits) begin : gen_id_range_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_r_valid_i |-> (axi_r_i.id < IdBits'(Ids)));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q |-> table_beat_q[r_id_q] <= table_len_q[r_id_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q |-> r_last_q == (table_beat_q[r_id_q] == table_len_q[r_id_q]));

  // An ID is issued only while free and returns exactly once
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_handshake |-> !outstanding_q[ar_id_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> !outstanding_q[free_id_q[free_head_q]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q && r_last_q |-> outstanding_q[r_id_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) CountWidth'($countones(
      outstanding_q
  )) + CountWidth'(ar_valid_q) + free_count_q == CountWidth'(Ids));

  // Free list bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_push |-> free_count_q < CountWidth'(Ids) || free_pop);
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_pop |-> free_count_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_q <= CountWidth'(Ids));

  // R ready stays high once out of reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_ready_q |=> r_ready_q);

  // At most one client per routed beat
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(beat_valid_o));
`endif

  // The same invariants as single expressions for the formal tools
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (CountWidth'($countones(
          outstanding_q
      )) + CountWidth'(ar_valid_q) + free_count_q == CountWidth'(Ids));
      assert (!ar_valid_q || !outstanding_q[ar_id_q]);
      assert (!issue || !outstanding_q[free_id_q[free_head_q]]);
      assert (!r_valid_q || outstanding_q[r_id_q]);
      assert (!r_valid_q || (table_beat_q[r_id_q] <= table_len_q[r_id_q]));
      assert (!r_valid_q || (r_last_q == (table_beat_q[r_id_q] == table_len_q[r_id_q])));
      assert (free_count_q <= CountWidth'(Ids));
      assert (!frame_abort_i || !issue);
      assert ((beat_valid_o & (beat_valid_o - 1'b1)) == '0);
    end
  end
`endif

endmodule
