// Tile cache data stage
//
// Line data sits in eight single-port RAMs, one per bank and beat parity, so
// the four texels of a footprint never need two words of one RAM. Fill beats
// are written one cycle after they arrive and always win the RAM. The head
// sample is read once every line it names is filled, no RAM it needs is being
// written and the quad buffer has room; its references are released then.
module tmk_tcache_data
  import tmk_pkg::*;
#(
    parameter  tmk_cfg_t    Cfg         = TmkDefaultCfg,
    parameter  type         entry_t     = tmk_tcache_entry_t,
    localparam int unsigned Banks       = CacheBanks,
    localparam int unsigned Lines       = Cfg.CacheBytes / Cfg.LineBytes,
    localparam int unsigned Ways        = Cfg.CacheWays,
    localparam int unsigned SetsPerBank = Lines / (Banks * Ways),
    localparam int unsigned SetWidth    = $clog2(SetsPerBank),
    localparam int unsigned WayWidth    = $clog2(Ways)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           flush_i,
    input  entry_t                                         entry_i,
    input  logic                                           entry_valid_i,
    output logic                                           entry_pop_o,
    input  logic         [        Lines-1:0]               filled_i,
    output logic         [        Banks-1:0]               release_valid_o,
    output logic         [        Banks-1:0][SetWidth-1:0] release_set_o,
    output logic         [        Banks-1:0][WayWidth-1:0] release_way_o,
    // A beat with an error still completes its line, and the frame aborts
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_rd_beat_t                                   rd_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           rd_beat_valid_i,
    output logic                                           fill_done_o,
    output logic         [$clog2(Lines)-1:0]               fill_line_o,
    output tmk_quad_t                                      quad_o,
    output logic                                           quad_valid_o,
    input  logic                                           quad_ready_i
);

  localparam int unsigned LineWidth = $clog2(Lines);
  localparam int unsigned BeatsPerLine = Cfg.LineBytes / (DataWidth / 8);
  localparam int unsigned BeatIndexWidth = $clog2(BeatsPerLine);
  localparam int unsigned RamDepth = Lines / Banks * BeatsPerLine / 2;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned Rams = Banks * 2;
  localparam int unsigned ByteIndexWidth = $clog2(DataWidth / 8);
  localparam int unsigned QuadDepth = 4;
  localparam int unsigned QuadCountWidth = $clog2(QuadDepth + 1);

  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [LineWidth-1:0] line_t;

  // Fill register
  logic                                          fill_valid_q;
  line_t                                         fill_line_q;
  logic      [BeatIndexWidth-1:0]                fill_beat_q;
  logic                                          fill_last_q;
  logic      [     DataWidth-1:0]                fill_data_q;
  logic      [  $clog2(Rams)-1:0]                fill_ram;

  // Head sample
  logic                                          head_valid_q;
  entry_t                                        head_q;
  logic                                          head_load;
  logic                                          pop;
  logic                                          lines_filled;
  logic      [               3:0][          1:0] corner_bank;
  logic      [               3:0]                corner_parity;
  logic      [               3:0][          5:0] corner_offset;
  logic      [          Rams-1:0]                ram_read;
  ram_addr_t [          Rams-1:0]                ram_read_addr;
  logic                                          ram_conflict;

  // RAMs
  logic      [          Rams-1:0]                ram_req;
  logic      [          Rams-1:0]                ram_we;
  ram_addr_t [          Rams-1:0]                ram_addr;
  logic      [          Rams-1:0][DataWidth-1:0] ram_rdata;

  // Read stage
  logic                                          read_valid_q;
  // The line references are done with after the pop, synthesis drops them
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                                        read_q;
  /* verilator lint_on UNUSEDSIGNAL */
  tmk_quad_t                                     read_quad;

  // Quad buffer
  logic                                          quad_fifo_valid;
  logic                                          quad_full;
  logic      [QuadCountWidth-1:0]                quad_count;
  logic                                          quad_room;

  // Fill beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_line_q  <= '0;
      fill_beat_q  <= '0;
      fill_last_q  <= 1'b0;
    end else begin
      fill_valid_q <= rd_beat_valid_i && !flush_i;
      if (rd_beat_valid_i) begin
        fill_line_q <= line_t'(rd_beat_i.tag);
        fill_beat_q <= BeatIndexWidth'(rd_beat_i.beat);
        fill_last_q <= rd_beat_i.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_beat_valid_i) begin
      fill_data_q <= rd_beat_i.data;
    end
  end

  // RAM index is {bank, beat parity}, and the line index is {bank, set, way}
  assign fill_ram = {fill_line_q[LineWidth-1-:2], fill_beat_q[0]};
  assign fill_done_o = fill_valid_q && fill_last_q && !flush_i;
  assign fill_line_o = fill_line_q;

  // Corners of the head footprint
  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      logic row_odd;
      logic col_odd;
      row_odd = (k < 2) ? head_q.row0_odd : head_q.row1_odd;
      col_odd = (k % 2 == 0) ? head_q.col0_odd : head_q.col1_odd;
      corner_bank[k] = {row_odd, col_odd};
      corner_offset[k] = (k % 2 == 0) ? head_q.offset0 : head_q.offset1;
      corner_parity[k] = corner_offset[k][ByteIndexWidth];
    end
  end

  always_comb begin
    lines_filled = 1'b1;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (head_q.line[b].used && !filled_i[{2'(b), head_q.line[b].set, head_q.line[b].way}]) begin
        lines_filled = 1'b0;
      end
    end
  end

  // Corners that share a RAM always share its word
  always_comb begin
    ram_read = '0;
    ram_read_addr = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      ram_read[{corner_bank[k], corner_parity[k]}] = 1'b1;
      ram_read_addr[{
        corner_bank[k], corner_parity[k]
      }] = {
        head_q.line[corner_bank[k]].set,
        head_q.line[corner_bank[k]].way,
        corner_offset[k][5:ByteIndexWidth+1]
      };
    end
  end

  assign ram_conflict = fill_valid_q && ram_read[fill_ram];
  assign quad_room = (32'(quad_count) + 32'(read_valid_q)) < QuadDepth;
  assign pop = head_valid_q && lines_filled && !ram_conflict && quad_room && !flush_i;
  assign head_load = entry_valid_i && (!head_valid_q || pop);
  assign entry_pop_o = head_load && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (flush_i) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= 1'b1;
    end else if (pop) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= entry_i;
    end
  end

  // Reference release
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      release_valid_o[b] = pop && head_q.line[b].used;
      release_set_o[b]   = head_q.line[b].set;
      release_way_o[b]   = head_q.line[b].way;
    end
  end

  // Data RAMs
  for (genvar r = 0; r < Rams; r++) begin : gen_ram
    logic fill_here;

    assign fill_here = fill_valid_q && !flush_i && (fill_ram == r);
    assign ram_req[r] = fill_here || (pop && ram_read[r]);
    assign ram_we[r] = fill_here;
    assign ram_addr[r] = fill_here ?
        {fill_line_q[LineWidth-3:0], fill_beat_q[BeatIndexWidth-1:1]} : ram_read_addr[r];

    tmk_ram_sp #(
        .Depth(RamDepth),
        .Width(DataWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[r]),
        .we_i   (ram_we[r]),
        .addr_i (ram_addr[r]),
        .wdata_i(fill_data_q),
        .rdata_o(ram_rdata[r])
    );
  end

  // Read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      read_q <= head_q;
    end
  end

  // Texel extraction
  always_comb begin
    read_quad         = '0;
    read_quad.chroma  = read_q.chroma;
    read_quad.frac_x  = read_q.frac_x;
    read_quad.frac_y  = read_q.frac_y;
    read_quad.outside = read_q.outside;
    for (int unsigned k = 0; k < 4; k++) begin
      logic [1:0] bank;
      logic [5:0] offset;
      logic [DataWidth-1:0] word;
      logic [ByteIndexWidth-1:0] byte_index;
      bank = {
        (k < 2) ? read_q.row0_odd : read_q.row1_odd,
        (k % 2 == 0) ? read_q.col0_odd : read_q.col1_odd
      };
      offset = (k % 2 == 0) ? read_q.offset0 : read_q.offset1;
      word = ram_rdata[{bank, offset[ByteIndexWidth]}];
      byte_index = offset[ByteIndexWidth-1:0];
      read_quad.texel[k][7:0] = word[8*byte_index+:8];
      if (read_q.chroma) begin
        read_quad.texel[k][15:8] = word[8*(byte_index|ByteIndexWidth'(1))+:8];
      end
    end
  end

  tmk_fifo #(
      .Depth  (QuadDepth),
      .entry_t(tmk_quad_t)
  ) u_quad_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (read_valid_q),
      .data_i (read_quad),
      .full_o (quad_full),
      .pop_i  (quad_valid_o && quad_ready_i),
      .valid_o(quad_fifo_valid),
      .data_o (quad_o),
      .count_o(quad_count)
  );

  assign quad_valid_o = quad_fifo_valid && !flush_i;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (BeatsPerLine >= 2 && Cfg.LineBytes == 64)
    else $fatal(1, "tmk_tcache_data: unsupported line size");
  end

  // No line is served before its fill
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> lines_filled);
  for (genvar b = 0; b < Banks; b++) begin : gen_bank_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && head_q.line[b].used |->
        filled_i[{
      2'(b), head_q.line[b].set, head_q.line[b].way
    }]);
  end

  // A read never meets a fill in one RAM
  for (genvar r = 0; r < Rams; r++) begin : gen_ram_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop && ram_read[r] |-> !ram_we[r]);
  end

  // Every texel corner names a line of the sample
  for (genvar k = 0; k < 4; k++) begin : gen_corner_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q |-> head_q.line[corner_bank[k]].used);
  end

  // Quad buffer never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_q |-> !quad_full);

  // Quad valid and payload hold until ready, unless flushed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_valid_o && !quad_ready_i && !flush_i |=>
      flush_i || (quad_valid_o && $stable(
      quad_o
  )));
`endif

endmodule
