// Miter of tmk_rd against its m022 mutant at the shipping configuration
module tmk_rd_equiv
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

  typedef struct packed {
    logic [RdClients-1:0] req_ready;
    tmk_rd_beat_t         beat;
    logic [RdClients-1:0] beat_valid;
    tmk_axi_ar_t          axi_ar;
    logic                 axi_ar_valid;
    logic                 axi_r_ready;
    logic                 idle;
    tmk_err_t             err;
    logic                 burst;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  tmk_rd u_original (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_abort_i (frame_abort_i),
      .req_i         (req_i),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (original.req_ready),
      .beat_o        (original.beat),
      .beat_valid_o  (original.beat_valid),
      .axi_ar_o      (original.axi_ar),
      .axi_ar_valid_o(original.axi_ar_valid),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_r_i       (axi_r_i),
      .axi_r_valid_i (axi_r_valid_i),
      .axi_r_ready_o (original.axi_r_ready),
      .idle_o        (original.idle),
      .err_o         (original.err),
      .burst_o       (original.burst)
  );

  tmk_rd_mutant u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_abort_i (frame_abort_i),
      .req_i         (req_i),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (mutant.req_ready),
      .beat_o        (mutant.beat),
      .beat_valid_o  (mutant.beat_valid),
      .axi_ar_o      (mutant.axi_ar),
      .axi_ar_valid_o(mutant.axi_ar_valid),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_r_i       (axi_r_i),
      .axi_r_valid_i (axi_r_valid_i),
      .axi_r_ready_o (mutant.axi_r_ready),
      .idle_o        (mutant.idle),
      .err_o         (mutant.err),
      .burst_o       (mutant.burst)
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

  // The registers without reset start apart and agree from their first load
  logic r_loaded_q;
  logic beat_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_loaded_q    <= 1'b0;
      beat_loaded_q <= 1'b0;
    end else begin
      r_loaded_q    <= r_loaded_q || (axi_r_valid_i && original.axi_r_ready);
      beat_loaded_q <= beat_loaded_q || u_original.r_valid_q;
    end
  end

  // Induction invariant: every register of the two copies agrees, except
  // beat_tag_q, which agrees from the first beat on
  always_comb begin
    if (rst_ni) begin
      for (int unsigned i = 0; i < u_original.Ids; i++) begin
        assert (u_original.free_id_q[i] == u_mutant.free_id_q[i]);
        assert (u_original.table_client_q[i] == u_mutant.table_client_q[i]);
        assert (u_original.table_tag_q[i] == u_mutant.table_tag_q[i]);
        assert (u_original.table_len_q[i] == u_mutant.table_len_q[i]);
        assert (u_original.table_beat_q[i] == u_mutant.table_beat_q[i]);
      end
      assert (u_original.free_head_q == u_mutant.free_head_q);
      assert (u_original.free_tail_q == u_mutant.free_tail_q);
      assert (u_original.free_count_q == u_mutant.free_count_q);
      assert (u_original.outstanding_q == u_mutant.outstanding_q);
      assert (u_original.ar_valid_q == u_mutant.ar_valid_q);
      assert (u_original.ar_id_q == u_mutant.ar_id_q);
      assert (u_original.ar_addr_q == u_mutant.ar_addr_q);
      assert (u_original.ar_len_q == u_mutant.ar_len_q);
      assert (u_original.cache_turn_q == u_mutant.cache_turn_q);
      assert (u_original.r_ready_q == u_mutant.r_ready_q);
      assert (u_original.r_valid_q == u_mutant.r_valid_q);
      assert (u_original.r_id_q == u_mutant.r_id_q);
      assert (u_original.r_resp_q == u_mutant.r_resp_q);
      assert (u_original.r_last_q == u_mutant.r_last_q);
      assert (u_original.burst_q == u_mutant.burst_q);
      assert (u_original.err_q == u_mutant.err_q);
      assert (u_original.beat_index_q == u_mutant.beat_index_q);
      assert (u_original.beat_last_q == u_mutant.beat_last_q);
      assert (u_original.beat_err_q == u_mutant.beat_err_q);
      assert (u_original.beat_valid_q == u_mutant.beat_valid_q);
      assert (!u_original.r_valid_q || r_loaded_q);
      assert (u_original.beat_valid_q == '0 || beat_loaded_q);
      if (r_loaded_q) begin
        assert (u_original.r_data_q == u_mutant.r_data_q);
      end
      if (beat_loaded_q) begin
        assert (u_original.beat_data_q == u_mutant.beat_data_q);
        assert (u_original.beat_tag_q == u_mutant.beat_tag_q);
      end
    end
  end

  // A beat's payload is defined only in a cycle with its valid, as for every
  // client of the read manager
  always_comb begin
    if (rst_ni) begin
      assert (original.req_ready == mutant.req_ready);
      assert (original.beat_valid == mutant.beat_valid);
      if (original.beat_valid != '0) begin
        assert (original.beat == mutant.beat);
      end
      assert (original.axi_ar == mutant.axi_ar);
      assert (original.axi_ar_valid == mutant.axi_ar_valid);
      assert (original.axi_r_ready == mutant.axi_r_ready);
      assert (original.idle == mutant.idle);
      assert (original.err == mutant.err);
      assert (original.burst == mutant.burst);
    end
  end

endmodule
