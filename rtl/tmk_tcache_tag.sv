// Tile cache tag stage
//
// A sample is decoded into the up to four lines of its footprint, one per
// bank, and all four banks are looked up in one cycle. Misses take a way with
// no references and no fill pending, go to the miss queue of their bank, and
// every line the sample uses gains one reference. The sample then enters the
// in-order FIFO. The stage stalls when a bank has no free way or no queue space.
module tmk_tcache_tag
  import tmk_pkg::*;
#(
    parameter  tmk_cfg_t    Cfg         = TmkDefaultCfg,
    parameter  logic        Right       = 1'b0,
    parameter  int unsigned FifoDepth   = Cfg.LeftFifoDepth,
    parameter  type         entry_t     = tmk_tcache_entry_t,
    parameter  type         miss_t      = tmk_tcache_miss_t,
    localparam int unsigned Banks       = CacheBanks,
    localparam int unsigned Lines       = Cfg.CacheBytes / Cfg.LineBytes,
    localparam int unsigned Ways        = Cfg.CacheWays,
    localparam int unsigned SetsPerBank = Lines / (Banks * Ways),
    localparam int unsigned SetWidth    = $clog2(SetsPerBank),
    localparam int unsigned WayWidth    = $clog2(Ways)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          flush_i,
    input  tmk_sample_t                                   sample_i,
    input  logic                                          sample_valid_i,
    output logic                                          sample_pop_o,
    output entry_t                                        entry_o,
    output logic                                          entry_push_o,
    input  logic                                          entry_full_i,
    output miss_t       [        Banks-1:0]               miss_o,
    output logic        [        Banks-1:0]               miss_push_o,
    input  logic        [        Banks-1:0]               miss_full_i,
    input  logic        [        Banks-1:0]               release_valid_i,
    input  logic        [        Banks-1:0][SetWidth-1:0] release_set_i,
    input  logic        [        Banks-1:0][WayWidth-1:0] release_way_i,
    input  logic                                          fill_done_i,
    input  logic        [$clog2(Lines)-1:0]               fill_line_i,
    output logic        [        Lines-1:0]               filled_o
);

  localparam int unsigned OffsetWidth = $clog2(Cfg.LineBytes);
  localparam int unsigned RowByteWidth = CoordWidth + 1;
  localparam int unsigned ColWidth = RowByteWidth - OffsetWidth;
  localparam int unsigned KeyWidth = 1 + CoordWidth + ColWidth;
  localparam int unsigned TagColWidth = (ColWidth - 1 > SetWidth) ? ColWidth - 1 - SetWidth : 1;
  localparam int unsigned TagWidth = 1 + (CoordWidth - 1) + TagColWidth;
  localparam int unsigned LineWidth = $clog2(Lines);
  localparam int unsigned RefMax = FifoDepth + 1;
  localparam int unsigned RefWidth = $clog2(RefMax + 1);

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [RefWidth-1:0] ref_t;
  typedef logic [RowByteWidth-1:0] row_byte_t;
  typedef logic [ColWidth-1:0] col_t;
  typedef logic [Banks-1:0][SetsPerBank-1:0][Ways-1:0] line_bits_t;

  // Line state by bank, set and way, packed so that synthesis builds flops and no memory
  tag_t       [Banks-1:0][SetsPerBank-1:0][Ways-1:0] tag_q;
  line_bits_t                                        valid_q;
  line_bits_t                                        pending_q;
  ref_t       [Banks-1:0][SetsPerBank-1:0][Ways-1:0] ref_q;
  logic       [Banks-1:0][   WayWidth-1:0]           rotate_q;

  // Decoded sample register
  logic                                              lookup_valid_q;
  key_t       [Banks-1:0]                            lookup_key_q;
  tag_t       [Banks-1:0]                            lookup_tag;
  set_t       [Banks-1:0]                            lookup_set_q;
  logic       [Banks-1:0]                            lookup_used_q;
  entry_t                                            lookup_entry_q;

  // Decode
  logic                                              plane;
  row_byte_t                                         byte0;
  row_byte_t                                         byte1;
  col_t                                              col0;
  col_t                                              col1;
  key_t       [Banks-1:0]                            decode_key;
  set_t       [Banks-1:0]                            decode_set;
  logic       [Banks-1:0]                            decode_used;
  entry_t                                            decode_entry;
  logic                                              load;

  // Lookup
  logic       [Banks-1:0][       Ways-1:0]           match;
  logic       [Banks-1:0][       Ways-1:0]           free_way;
  logic       [Banks-1:0][       Ways-1:0]           invalid_way;
  logic       [Banks-1:0]                            hit;
  way_t       [Banks-1:0]                            hit_way;
  way_t       [Banks-1:0]                            victim_way;
  logic       [Banks-1:0]                            has_victim;
  logic       [Banks-1:0]                            allocate;
  logic       [Banks-1:0]                            bank_ready;
  way_t       [Banks-1:0]                            use_way;
  logic                                              advance;
  line_bits_t                                        increment;
  line_bits_t                                        decrement;
  line_bits_t                                        allocate_line;
  line_bits_t                                        fill_line;

  // The parity bits already pick the bank, so the set mixes the next column and row
  // bits and the plane. Lines of one column in nearby rows then spread over the sets.
  // The bank holds the parity bits and the set the low column bits, so a tag keeps
  // only the plane, the upper row bits and the column bits above the set
  function automatic tag_t tag_of(key_t key);
    return {key[KeyWidth-1], key[ColWidth+1+:CoordWidth-1], key[ColWidth-1-:TagColWidth]};
  endfunction

  function automatic set_t set_hash(logic plane_bit, coord_t row, col_t col);
    set_t value;
    value = set_t'(col >> 1) ^ set_t'(row >> 1);
    value[SetWidth-1] = value[SetWidth-1] ^ plane_bit;
    return value;
  endfunction

  // Sample decode
  assign plane = Right ? 1'b0 : sample_i.chroma;
  assign byte0 = plane ? {sample_i.x0, 1'b0} : row_byte_t'(sample_i.x0);
  assign byte1 = plane ? {sample_i.x1, 1'b0} : row_byte_t'(sample_i.x1);
  assign col0  = byte0[RowByteWidth-1:OffsetWidth];
  assign col1  = byte1[RowByteWidth-1:OffsetWidth];

  // Bank {row parity, column parity} holds the footprint line of that parity
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic   row_odd;
      logic   col_odd;
      coord_t row;
      col_t   col;
      row_odd = b[1];
      col_odd = b[0];
      row = (sample_i.y0[0] == row_odd) ? sample_i.y0 : sample_i.y1;
      col = (col0[0] == col_odd) ? col0 : col1;
      decode_used[b] = ((sample_i.y0[0] == row_odd) || (sample_i.y1[0] == row_odd)) &&
                       ((col0[0] == col_odd) || (col1[0] == col_odd));
      decode_key[b] = {plane, row, col};
      decode_set[b] = set_hash(plane, row, col);
    end
  end

  always_comb begin
    decode_entry          = '0;
    decode_entry.row0_odd = sample_i.y0[0];
    decode_entry.row1_odd = sample_i.y1[0];
    decode_entry.col0_odd = col0[0];
    decode_entry.col1_odd = col1[0];
    decode_entry.offset0  = byte0[OffsetWidth-1:0];
    decode_entry.offset1  = byte1[OffsetWidth-1:0];
    decode_entry.chroma   = plane;
    decode_entry.frac_x   = sample_i.frac_x;
    decode_entry.frac_y   = sample_i.frac_y;
    decode_entry.outside  = sample_i.outside;
  end

  assign load = sample_valid_i && (!lookup_valid_q || advance);
  assign sample_pop_o = load && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else if (flush_i) begin
      lookup_valid_q <= 1'b0;
    end else if (load) begin
      lookup_valid_q <= 1'b1;
    end else if (advance) begin
      lookup_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      lookup_key_q   <= decode_key;
      lookup_set_q   <= decode_set;
      lookup_used_q  <= decode_used;
      lookup_entry_q <= decode_entry;
    end
  end

  // Lookup of all four banks
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      lookup_tag[b] = tag_of(lookup_key_q[b]);
      for (int unsigned w = 0; w < Ways; w++) begin
        logic valid;
        valid = valid_q[b][lookup_set_q[b]][w];
        match[b][w] = valid && (tag_q[b][lookup_set_q[b]][w] == lookup_tag[b]);
        invalid_way[b][w] = !valid;
        free_way[b][w] = !valid ||
            ((ref_q[b][lookup_set_q[b]][w] == '0) && !pending_q[b][lookup_set_q[b]][w]);
      end
    end
  end

  // Victim: an invalid way first, else the first free way from the bank's rotation
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      hit[b] = (match[b] != '0);
      hit_way[b] = '0;
      for (int unsigned w = 0; w < Ways; w++) begin
        if (match[b][w]) begin
          hit_way[b] = way_t'(w);
        end
      end

      has_victim[b] = (free_way[b] != '0);
      victim_way[b] = '0;
      for (int w = Ways - 1; w >= 0; w--) begin
        way_t candidate;
        candidate = rotate_q[b] + way_t'(w);
        if (free_way[b][candidate]) begin
          victim_way[b] = candidate;
        end
      end
      for (int w = Ways - 1; w >= 0; w--) begin
        if (invalid_way[b][w]) begin
          victim_way[b] = way_t'(w);
        end
      end

      allocate[b] = lookup_used_q[b] && !hit[b];
      bank_ready[b] = !allocate[b] || (has_victim[b] && !miss_full_i[b]);
      use_way[b] = hit[b] ? hit_way[b] : victim_way[b];
    end
  end

  assign advance = lookup_valid_q && (bank_ready == '1) && !entry_full_i && !flush_i;

  // Entry and misses
  always_comb begin
    entry_o = lookup_entry_q;
    for (int unsigned b = 0; b < Banks; b++) begin
      entry_o.line[b].used = lookup_used_q[b];
      entry_o.line[b].set = lookup_set_q[b];
      entry_o.line[b].way = use_way[b];
      miss_o[b].line = {2'(b), lookup_set_q[b], victim_way[b]};
      miss_o[b].plane = lookup_key_q[b][KeyWidth-1];
      miss_o[b].row = lookup_key_q[b][ColWidth+:CoordWidth];
      miss_o[b].col = lookup_key_q[b][ColWidth-1:0];
    end
  end

  assign entry_push_o = advance;
  assign miss_push_o  = advance ? allocate : '0;

  // Per-line events
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned s = 0; s < SetsPerBank; s++) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          increment[b][s][w] = advance && lookup_used_q[b] && (lookup_set_q[b] == set_t'(s)) &&
              (use_way[b] == way_t'(w));
          decrement[b][s][w] = release_valid_i[b] && (release_set_i[b] == set_t'(s)) &&
              (release_way_i[b] == way_t'(w));
          allocate_line[b][s][w] = miss_push_o[b] && (lookup_set_q[b] == set_t'(s)) &&
              (victim_way[b] == way_t'(w));
          fill_line[b][s][w] = fill_done_i && (fill_line_i == {2'(b), set_t'(s), way_t'(w)});
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      pending_q <= '0;
      ref_q     <= '0;
      rotate_q  <= '0;
    end else if (flush_i) begin
      valid_q   <= '0;
      pending_q <= '0;
      ref_q     <= '0;
    end else begin
      valid_q   <= valid_q | allocate_line;
      pending_q <= (pending_q & ~fill_line) | allocate_line;
      for (int unsigned b = 0; b < Banks; b++) begin
        for (int unsigned s = 0; s < SetsPerBank; s++) begin
          for (int unsigned w = 0; w < Ways; w++) begin
            ref_q[b][s][w] <= ref_q[b][s][w] + ref_t'(increment[b][s][w]) -
                ref_t'(decrement[b][s][w]);
          end
        end
        if (miss_push_o[b]) begin
          rotate_q[b] <= rotate_q[b] + 1'b1;
        end
      end
    end
  end

  // Tags carry no control, so they stay out of reset
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned s = 0; s < SetsPerBank; s++) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          if (allocate_line[b][s][w]) begin
            tag_q[b][s][w] <= lookup_tag[b];
          end
        end
      end
    end
  end

  assign filled_o = valid_q & ~pending_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.LineBytes == 64 && Lines == Banks * Ways * SetsPerBank && SetsPerBank >= 2)
    else $fatal(1, "tmk_tcache_tag: unsupported cache geometry");
    assert (LineWidth <= RdTagWidth)
    else $fatal(1, "tmk_tcache_tag: line index does not fit the read tag");
  end

  // Footprint taps are adjacent or equal
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_i && !flush_i |->
      (sample_i.x1 == sample_i.x0 || sample_i.x1 == sample_i.x0 + 1'b1) &&
      (sample_i.y1 == sample_i.y0 || sample_i.y1 == sample_i.y0 + 1'b1));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_i && !flush_i |-> !(Right && sample_i.chroma));

  // Full keys kept for simulation only, to show that the short tags never alias
  key_t [Banks-1:0][SetsPerBank-1:0][Ways-1:0] full_key_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned s = 0; s < SetsPerBank; s++) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          if (allocate_line[b][s][w]) begin
            full_key_q[b][s][w] <= lookup_key_q[b];
          end
        end
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_bank_checks
    for (genvar w = 0; w < Ways; w++) begin : gen_way_checks
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_valid_q && lookup_used_q[b] && match[b][w] |->
          full_key_q[b][lookup_set_q[b]][w] == lookup_key_q[b]);
    end
    // A key sits in at most one way
    assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_q |-> $onehot0(match[b]));
    // A victim has no references and no fill pending
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_push_o[b] |->
        (ref_q[b][lookup_set_q[b]][victim_way[b]] == '0) &&
        !pending_q[b][lookup_set_q[b]][victim_way[b]]);
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_line_checks
    for (genvar s = 0; s < SetsPerBank; s++) begin : gen_set
      for (genvar w = 0; w < Ways; w++) begin : gen_way
        // Reference counts never wrap and never go below zero
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !flush_i && increment[b][s][w] && !decrement[b][s][w] |->
            ref_q[b][s][w] < ref_t'(RefMax));
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !flush_i && decrement[b][s][w] && !increment[b][s][w] |-> ref_q[b][s][w] != '0);
        assert property (@(posedge clk_i) disable iff (!rst_ni) ref_q[b][s][w] <= ref_t'(RefMax));
        // A released line was filled, and a referenced line stays valid
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !flush_i && decrement[b][s][w] |-> valid_q[b][s][w] && !pending_q[b][s][w]);
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          ref_q[b][s][w] != '0 |-> valid_q[b][s][w]);
        // A line waiting for its fill is referenced by the sample that allocated it
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          pending_q[b][s][w] |-> ref_q[b][s][w] != '0);
        // Fills complete only lines that wait for them
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          fill_line[b][s][w] && !flush_i |-> pending_q[b][s][w]);
      end
    end
  end

`endif

endmodule
