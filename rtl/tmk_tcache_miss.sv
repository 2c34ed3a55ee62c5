// Tile cache miss queues and line address pipeline
//
// Each bank queues its own misses, and a round-robin pick feeds one line a
// cycle into a three-stage address pipeline. The row offset row * stride is
// split into two short products so that no stage holds more than one 32-bit
// add. The whole pipeline holds while the read request waits for ready.
module tmk_tcache_miss
  import tmk_pkg::*;
#(
    parameter  tmk_cfg_t    Cfg        = TmkDefaultCfg,
    parameter  logic        Right      = 1'b0,
    parameter  int unsigned QueueDepth = 4,
    parameter  type         miss_t     = tmk_tcache_miss_t,
    localparam int unsigned Banks      = CacheBanks
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Only the source plane bases and strides are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       flush_i,
    input  miss_t          [Banks-1:0] miss_i,
    input  logic           [Banks-1:0] miss_push_i,
    output logic           [Banks-1:0] miss_full_o,
    output tmk_rd_req_t                rd_req_o,
    output logic                       rd_req_valid_o,
    input  logic                       rd_req_ready_i
);

  localparam int unsigned OffsetWidth = $clog2(Cfg.LineBytes);
  localparam int unsigned LowRowWidth = 6;
  localparam int unsigned HighRowWidth = CoordWidth - LowRowWidth;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  miss_t [     Banks-1:0]                      queue_head;
  logic  [     Banks-1:0]                      queue_valid;
  logic  [     Banks-1:0]                      queue_pop;
  // The queues report space through full
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [     Banks-1:0][QueueCountWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                        advance;
  logic                                        pick_valid;
  logic  [ BankWidth-1:0]                      pick;
  logic  [ BankWidth-1:0]                      last_pick_q;
  miss_t                                       picked;
  addr_t                                       base;
  addr_t                                       stride;

  // Stage 1: partial products and line base
  logic                                        product_valid_q;
  addr_t                                       product_low_q;
  addr_t                                       product_high_q;
  addr_t                                       line_base_q;
  logic  [RdTagWidth-1:0]                      product_tag_q;

  // Stage 2: row offset
  logic                                        offset_valid_q;
  addr_t                                       row_offset_q;
  addr_t                                       offset_base_q;
  logic  [RdTagWidth-1:0]                      offset_tag_q;

  // Stage 3: request
  logic                                        req_valid_q;
  addr_t                                       req_addr_q;
  logic  [RdTagWidth-1:0]                      req_tag_q;

  for (genvar b = 0; b < Banks; b++) begin : gen_queue
    tmk_fifo #(
        .Depth  (QueueDepth),
        .entry_t(miss_t)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .push_i (miss_push_i[b]),
        .data_i (miss_i[b]),
        .full_o (miss_full_o[b]),
        .pop_i  (queue_pop[b]),
        .valid_o(queue_valid[b]),
        .data_o (queue_head[b]),
        .count_o(queue_count[b])
    );
  end

  assign advance = !req_valid_q || rd_req_ready_i;

  // Round-robin pick, starting after the last bank served
  always_comb begin
    pick_valid = (queue_valid != '0);
    pick = last_pick_q;
    for (int i = Banks; i >= 1; i--) begin
      logic [BankWidth-1:0] candidate;
      candidate = last_pick_q + BankWidth'(i);
      if (queue_valid[candidate]) begin
        pick = candidate;
      end
    end
  end

  always_comb begin
    queue_pop = '0;
    if (advance && pick_valid && !flush_i) begin
      queue_pop[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pick_q <= '0;
    end else if (queue_pop != '0) begin
      last_pick_q <= pick;
    end
  end

  // Plane base and stride
  assign picked = queue_head[pick];

  always_comb begin
    if (Right) begin
      base   = cfg_i.ry_base;
      stride = cfg_i.ry_stride;
    end else if (picked.plane) begin
      base   = cfg_i.luv_base;
      stride = cfg_i.luv_stride;
    end else begin
      base   = cfg_i.ly_base;
      stride = cfg_i.ly_stride;
    end
  end

  // Address pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      offset_valid_q  <= 1'b0;
      req_valid_q     <= 1'b0;
    end else begin
      if (flush_i) begin
        product_valid_q <= 1'b0;
        offset_valid_q  <= 1'b0;
        req_valid_q     <= 1'b0;
      end else if (advance) begin
        product_valid_q <= pick_valid;
        offset_valid_q  <= product_valid_q;
        req_valid_q     <= offset_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      product_low_q  <= addr_t'(picked.row[LowRowWidth-1:0] * stride);
      product_high_q <= addr_t'(picked.row[CoordWidth-1:LowRowWidth] * stride);
      line_base_q    <= base + addr_t'({picked.col, OffsetWidth'(0)});
      product_tag_q  <= RdTagWidth'(picked.line);

      row_offset_q   <= product_low_q + (product_high_q << LowRowWidth);
      offset_base_q  <= line_base_q;
      offset_tag_q   <= product_tag_q;

      req_addr_q     <= row_offset_q + offset_base_q;
      req_tag_q      <= offset_tag_q;
    end
  end

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.addr = req_addr_q;
    rd_req_o.len  = BeatWidth'(Cfg.LineBytes / (DataWidth / 8) - 1);
    rd_req_o.tag  = req_tag_q;
  end

  assign rd_req_valid_o = req_valid_q && !flush_i;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (HighRowWidth > 0 && Cfg.LineBytes / (DataWidth / 8) <= 16)
    else $fatal(1, "tmk_tcache_miss: unsupported geometry");
  end

  // Request valid and payload hold until ready, unless flushed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i && !flush_i |=>
      flush_i || (rd_req_valid_o && $stable(
      rd_req_o
  )));

  // Line addresses are aligned to the line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> rd_req_o.addr[OffsetWidth-1:0] == '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(queue_pop));
`endif

endmodule
