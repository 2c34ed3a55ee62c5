// Formal harness of the read manager at four IDs
module tmk_rd_formal
  import tmk_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        frame_abort_i,
    input tmk_rd_req_t [RdClients-1:0] req_i,
    input logic        [RdClients-1:0] req_valid_i,
    input logic                        axi_ar_ready_i,
    input tmk_axi_r_t                  axi_r_i,
    input logic                        axi_r_valid_i
);

  localparam int unsigned Ids = 4;

  function automatic tmk_cfg_t small_cfg();
    tmk_cfg_t cfg;
    cfg = TmkDefaultCfg;
    cfg.ReadIds = Ids;
    return cfg;
  endfunction

  localparam tmk_cfg_t Cfg = small_cfg();

  logic         [RdClients-1:0] req_ready;
  tmk_rd_beat_t                 beat;
  logic         [RdClients-1:0] beat_valid;
  tmk_axi_ar_t                  axi_ar;
  logic                         axi_ar_valid;
  logic                         axi_r_ready;
  logic                         idle;
  tmk_err_t                     err;
  logic                         burst;

  tmk_rd #(
      .Cfg     (Cfg),
      .axi_ar_t(tmk_axi_ar_t),
      .axi_r_t (tmk_axi_r_t)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_abort_i (frame_abort_i),
      .req_i         (req_i),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready),
      .beat_o        (beat),
      .beat_valid_o  (beat_valid),
      .axi_ar_o      (axi_ar),
      .axi_ar_valid_o(axi_ar_valid),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_r_i       (axi_r_i),
      .axi_r_valid_i (axi_r_valid_i),
      .axi_r_ready_o (axi_r_ready),
      .idle_o        (idle),
      .err_o         (err),
      .burst_o       (burst)
  );

  // Reset in the first cycle only
  logic started = 1'b0;
  always @(posedge clk_i) started <= 1'b1;
  always @(*) assume (rst_ni == started);

  // Previous-cycle values
  logic                        past_valid = 1'b0;
  logic        [RdClients-1:0] past_req_valid;
  logic        [RdClients-1:0] past_req_ready;
  tmk_rd_req_t [RdClients-1:0] past_req;
  logic                        past_abort;
  logic                        past_ar_valid;
  logic                        past_ar_ready;
  tmk_axi_ar_t                 past_ar;

  always @(posedge clk_i) begin
    past_valid     <= rst_ni;
    past_req_valid <= req_valid_i;
    past_req_ready <= req_ready;
    past_req       <= req_i;
    past_abort     <= frame_abort_i;
    past_ar_valid  <= axi_ar_valid;
    past_ar_ready  <= axi_ar_ready_i;
    past_ar        <= axi_ar;
  end

  // Narrow payloads keep the solver on the control logic; the upper bits only flow through
  for (genvar c = 0; c < RdClients; c++) begin : gen_narrow
    always @(*) begin
      assume (req_i[c].addr[31:8] == '0);
      assume (req_i[c].tag[7:2] == '0);
    end
  end
  always @(*) assume (axi_r_i.data[127:4] == '0);

  // Clients hold a request until ready unless the frame aborts
  for (genvar c = 0; c < RdClients; c++) begin : gen_client
    always @(*) begin
      if (past_valid && past_req_valid[c] && !past_req_ready[c] && !past_abort) begin
        assume (req_valid_i[c] && req_i[c] == past_req[c]);
      end
    end
  end

  // Shadow of the ID table, filled from the port behaviour only
  logic        [Ids-1:0] shadow_out = '0;
  logic        [    1:0] shadow_client   [Ids];
  logic        [    7:0] shadow_tag      [Ids];
  logic        [    3:0] shadow_len      [Ids];
  logic        [    3:0] shadow_beat     [Ids];
  logic                  pending = 1'b0;
  logic        [    1:0] pending_client;
  tmk_rd_req_t           pending_req;
  logic        [    1:0] granted;
  logic                  handshake;
  logic                  ar_handshake;
  logic                  r_handshake;
  logic        [    1:0] r_id;

  always @(*) begin
    granted = 2'd0;
    for (int c = RdClients - 1; c >= 0; c--) begin
      if (req_valid_i[c] && req_ready[c]) granted = 2'(c);
    end
  end

  assign handshake = (req_valid_i & req_ready) != '0;
  assign ar_handshake = axi_ar_valid && axi_ar_ready_i;
  assign r_handshake = axi_r_valid_i && axi_r_ready;
  assign r_id = axi_r_i.id[1:0];

  // The subordinate returns beats of outstanding bursts only, last on the last beat
  always @(*) begin
    if (axi_r_valid_i) begin
      assume (axi_r_ready);
      assume (axi_r_i.id < 4'(Ids));
      assume (shadow_out[r_id]);
      assume (axi_r_i.last == (shadow_beat[r_id] == shadow_len[r_id]));
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      pending <= handshake;
      if (handshake) begin
        pending_client <= granted;
        pending_req    <= req_i[granted];
      end
      if (pending) begin
        shadow_client[axi_ar.id[1:0]] <= pending_client;
        shadow_tag[axi_ar.id[1:0]]    <= pending_req.tag;
        shadow_len[axi_ar.id[1:0]]    <= pending_req.len;
        shadow_beat[axi_ar.id[1:0]]   <= '0;
      end
      if (ar_handshake) shadow_out[axi_ar.id[1:0]] <= 1'b1;
      if (r_handshake) begin
        shadow_beat[r_id] <= shadow_beat[r_id] + 1'b1;
        if (axi_r_i.last) shadow_out[r_id] <= 1'b0;
      end
    end
  end

  // Expected routed beat, two cycles after the R handshake
  logic               stage1_valid = 1'b0;
  logic               stage2_valid = 1'b0;
  logic         [1:0] stage1_client;
  logic         [1:0] stage2_client;
  tmk_rd_beat_t       stage1_beat;
  tmk_rd_beat_t       stage2_beat;
  logic         [1:0] stage1_resp;
  logic         [1:0] stage2_resp;

  always @(posedge clk_i) begin
    stage1_valid <= rst_ni && r_handshake;
    stage2_valid <= rst_ni && stage1_valid;
    stage1_client <= shadow_client[r_id];
    stage1_beat.data <= axi_r_i.data;
    stage1_beat.tag <= shadow_tag[r_id];
    stage1_beat.beat <= shadow_beat[r_id];
    stage1_beat.last <= axi_r_i.last;
    stage1_beat.err <= axi_r_i.resp != 2'b00;
    stage1_resp <= axi_r_i.resp;
    stage2_client <= stage1_client;
    stage2_beat <= stage1_beat;
    stage2_resp <= stage1_resp;
  end

  always @(posedge clk_i) begin
    if (rst_ni && past_valid) begin
      // AR valid and payload hold until ready, and no new AR while aborting
      if (past_ar_valid && !past_ar_ready) assert (axi_ar_valid && axi_ar == past_ar);
      if (axi_ar_valid && !past_ar_valid) assert (!past_abort);
      if (axi_ar_valid) begin
        assert (axi_ar.id < 4'(Ids));
        assert (axi_ar.size == 3'd4 && axi_ar.burst == 2'b01 && axi_ar.cache == 4'b0011);
      end

      // A granted request appears on AR in the next cycle
      if (pending) begin
        assert (axi_ar_valid && axi_ar.addr == pending_req.addr);
        assert (axi_ar.len == 8'(pending_req.len));
      end

      // An ID is never issued while outstanding, and idle means nothing outstanding
      if (ar_handshake) assert (!shadow_out[axi_ar.id[1:0]]);
      // The last beat may still be in the routing stage when idle rises
      if (idle) assert ((shadow_out == '0) && !axi_ar_valid);
      if ((shadow_out == '0) && !axi_ar_valid && !stage1_valid) assert (idle);
      assert (axi_r_ready);

      // Every beat returns exactly once, to its own client, with tag and index
      if (stage2_valid) begin
        assert (beat_valid == (3'b001 << stage2_client));
        assert (beat == stage2_beat);
        assert (err.rd_slverr == (stage2_resp == 2'b10 || stage2_resp == 2'b01));
        assert (err.rd_decerr == (stage2_resp == 2'b11));
      end else begin
        assert (beat_valid == '0);
        assert (err.rd_slverr == 1'b0 && err.rd_decerr == 1'b0);
      end
      assert (burst == (past_ar_valid && past_ar_ready));

      // Reachability of the interesting states
      cover (shadow_out == '1);
      cover (shadow_out == '1 && req_valid_i != '0);
      cover (stage2_valid && beat_valid[RdClientRight] && beat.last && frame_abort_i);
    end
  end

endmodule
