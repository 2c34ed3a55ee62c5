// Miter of tmk_mesh_fetch against its m050 mutant at the shipping configuration
module tmk_mesh_fetch_equiv
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg,
    localparam int unsigned NodeBeats = (Cfg.MaxWidth / 2 + 8 + 15) / 16,
    localparam int unsigned RamAddrWidth = $clog2(Cfg.MeshRowBuffers * NodeBeats),
    localparam int unsigned NodeRowWidth = $clog2(Cfg.MaxHeight / 16 + 2),
    localparam int unsigned Buffers = Cfg.MeshRowBuffers
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            frame_start_i,
    input logic                            frame_abort_i,
    input coord_t                          width_i,
    input coord_t                          height_i,
    input addr_t                           base_i,
    input addr_t                           stride_i,
    input logic         [NodeRowWidth-1:0] node_row_i,
    input logic                            req_ready_i,
    input tmk_rd_beat_t                    beat_i,
    input logic                            beat_valid_i
);

  typedef struct packed {
    logic [NodeRowWidth-1:0] rows_started;
    logic [Buffers-1:0]      buffer_full;
    tmk_rd_req_t             req;
    logic                    req_valid;
    logic                    write;
    logic [RamAddrWidth-1:0] write_addr;
    logic [DataWidth-1:0]    write_data;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  tmk_mesh_fetch #(
      .Cfg   (Cfg),
      .Camera(1'b0)
  ) u_original (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_start_i (frame_start_i),
      .frame_abort_i (frame_abort_i),
      .width_i       (width_i),
      .height_i      (height_i),
      .base_i        (base_i),
      .stride_i      (stride_i),
      .node_row_i    (node_row_i),
      .rows_started_o(original.rows_started),
      .buffer_full_o (original.buffer_full),
      .req_o         (original.req),
      .req_valid_o   (original.req_valid),
      .req_ready_i   (req_ready_i),
      .beat_i        (beat_i),
      .beat_valid_i  (beat_valid_i),
      .write_o       (original.write),
      .write_addr_o  (original.write_addr),
      .write_data_o  (original.write_data)
  );

  tmk_mesh_fetch_mutant #(
      .Cfg   (Cfg),
      .Camera(1'b0)
  ) u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_start_i (frame_start_i),
      .frame_abort_i (frame_abort_i),
      .width_i       (width_i),
      .height_i      (height_i),
      .base_i        (base_i),
      .stride_i      (stride_i),
      .node_row_i    (node_row_i),
      .rows_started_o(mutant.rows_started),
      .buffer_full_o (mutant.buffer_full),
      .req_o         (mutant.req),
      .req_valid_o   (mutant.req_valid),
      .req_ready_i   (req_ready_i),
      .beat_i        (beat_i),
      .beat_valid_i  (beat_valid_i),
      .write_o       (mutant.write),
      .write_addr_o  (mutant.write_addr),
      .write_data_o  (mutant.write_data)
  );

  // Reset in the first cycle, any input after it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Frame start or abort seen since reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= started_q || frame_start_i || frame_abort_i;
    end
  end

  // Before the first frame start the counts keep their reset values, and the
  // 6-bit row length of a width from 1970 to 2033 wraps to 63 or 0, so the
  // mutant would show another buffer_full_o. The width register accepts such
  // values, but the specification limits the width to 1280 and the column
  // stage reads buffer_full_o only in a frame, so the width is held to the
  // specified range until then.
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!started_q) begin
      assume (width_i <= coord_t'(Cfg.MaxWidth));
    end
  end

  // Induction invariant: every register of the two copies agrees, except the
  // beat counts, which keep their reset values until the first frame start
  // or abort because the fetcher is idle until then
  always_comb begin
    if (rst_ni) begin
      assert (u_original.active_q == u_mutant.active_q);
      assert (u_original.row_q == u_mutant.row_q);
      assert (u_original.row_addr_q == u_mutant.row_addr_q);
      assert (u_original.fetch_buffer_q == u_mutant.fetch_buffer_q);
      assert (u_original.in_row_q == u_mutant.in_row_q);
      assert (u_original.burst_buffer_q == u_mutant.burst_buffer_q);
      assert (u_original.burst_addr_q == u_mutant.burst_addr_q);
      assert (u_original.beats_left_q == u_mutant.beats_left_q);
      assert (u_original.offset_q == u_mutant.offset_q);
      assert (u_original.req_q == u_mutant.req_q);
      assert (u_original.req_valid_q == u_mutant.req_valid_q);
      if (started_q) begin
        assert (u_original.count_q == u_mutant.count_q);
      end else begin
        assert (!u_original.active_q);
        assert (u_original.count_q == '0);
        assert (u_mutant.count_q == '1);
      end
    end
  end

  // Request and write payloads are defined only in a cycle with their valid
  always_comb begin
    if (rst_ni) begin
      assert (original.rows_started == mutant.rows_started);
      assert (original.buffer_full == mutant.buffer_full);
      assert (original.req_valid == mutant.req_valid);
      if (original.req_valid) begin
        assert (original.req == mutant.req);
      end
      assert (original.write == mutant.write);
      if (original.write) begin
        assert (original.write_addr == mutant.write_addr);
        assert (original.write_data == mutant.write_data);
      end
    end
  end

endmodule
