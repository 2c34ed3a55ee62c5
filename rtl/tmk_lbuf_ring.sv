// Row-banked line-buffer ring with column-level flow control
//
// Row r of the frame lives in bank r mod Banks at address x. The reader walks
// centre rows in raster order and needs rows up to Reach below its centre row,
// while the writer fills rows in raster order and may run up to Banks - Reach
// rows ahead of the reader's centre row, behind the reader's column. A step
// that reads the ring reads every bank in one cycle. Reads are spaced one
// pixel period apart and writes take the cycles between them, so every bank
// has a read slot and a write slot in each pixel period.
module tmk_lbuf_ring
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t    Cfg      = TmkDefaultCfg,
    parameter int unsigned Banks    = 8,
    parameter int unsigned Reach    = 3,
    parameter int unsigned RowPad   = 0,
    parameter int unsigned FramePad = 0,
    parameter type         word_t   = tmk_rect_px_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  coord_t             width_i,
    input  coord_t             height_i,
    input  logic   [      3:0] period_i,
    input  logic               frame_start_i,
    input  logic               frame_abort_i,
    input  word_t              word_i,
    input  logic               word_valid_i,
    output logic               word_ready_o,
    output word_t  [Banks-1:0] rdata_o,
    output coord_t             step_row_o,
    output coord_t             step_col_o,
    output logic               step_pad_o,
    output logic               step_last_o,
    output logic               step_valid_o,
    input  logic               step_ready_i
);

  localparam int unsigned Lead = Banks - Reach;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned RowWidth = CoordWidth + 1;
  localparam int unsigned RamAddrWidth = (Cfg.MaxWidth > 1) ? $clog2(Cfg.MaxWidth) : 1;
  localparam int unsigned WordWidth = $bits(word_t);
  localparam int unsigned SlotWidth = 4;

  typedef logic [RowWidth-1:0] row_t;

  // Frame geometry
  logic                                     active_q;
  row_t                                     last_row_q;
  coord_t                                   last_col_q;
  coord_t                                   row_end_col_q;
  coord_t                                   frame_end_col_q;

  // Input side
  row_t                                     in_row_q;
  coord_t                                   in_col_q;
  logic                                     in_done;
  logic                                     accept;
  word_t                                    queue_word;
  logic                                     queue_valid;
  logic                                     queue_ready;
  logic                                     queue_full;
  // Queue occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [             1:0]                queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Writer
  row_t                                     wr_row_q;
  coord_t                                   wr_col_q;
  logic                                     may_write;
  logic                                     commit;

  // Reader
  row_t                                     rd_row_q;
  coord_t                                   rd_col_q;
  row_t                                     need_row_q;
  row_t                                     lim_row_q;
  logic   [   SlotWidth-1:0]                slot_q;
  logic                                     real_step;
  logic                                     last_row;
  logic                                     step_end;
  logic                                     can_read;
  logic                                     out_free;
  logic                                     issue;
  logic                                     read;

  // Output step
  logic                                     out_valid_q;
  coord_t                                   out_row_q;
  coord_t                                   out_col_q;
  logic                                     out_pad_q;
  logic                                     out_last_q;

  // Banks
  logic   [       Banks-1:0]                bank_req;
  logic   [RamAddrWidth-1:0]                bank_addr;
  logic   [       Banks-1:0][WordWidth-1:0] bank_rdata;

  // Write queue
  assign in_done      = (in_row_q > last_row_q);
  assign word_ready_o = active_q && !in_done && queue_ready;
  assign accept       = word_valid_i && word_ready_o;

  tmk_fifo #(
      .Depth  (2),
      .entry_t(word_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(frame_start_i || frame_abort_i),
      .push_i (accept),
      .data_i (word_i),
      .full_o (queue_full),
      .pop_i  (commit),
      .valid_o(queue_valid),
      .data_o (queue_word),
      .count_o(queue_count)
  );

  assign queue_ready = !queue_full;

  // Flow control
  assign may_write = (wr_row_q < lim_row_q) || ((wr_row_q == lim_row_q) && (wr_col_q < rd_col_q));
  assign can_read = (wr_row_q > need_row_q) || ((wr_row_q == need_row_q) && (wr_col_q > rd_col_q));

  // Reader step
  assign real_step = (rd_col_q < width_i);
  assign last_row = (rd_row_q == last_row_q);
  assign step_end = (rd_col_q == (last_row ? frame_end_col_q : row_end_col_q));

  // A read waits for an empty output register, so the bank enables never
  // depend on the consumer's ready. Reads are at least two cycles apart
  // anyway, and steps without a read still go back to back.
  assign out_free = !out_valid_q || step_ready_i;
  assign read = active_q && !frame_abort_i && real_step && !out_valid_q && (slot_q == '0) &&
      can_read;
  assign issue = read || (active_q && !frame_abort_i && !real_step && out_free);
  assign commit = active_q && !frame_abort_i && queue_valid && !read && may_write;

  // Frame state and positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      last_row_q      <= '0;
      last_col_q      <= '0;
      row_end_col_q   <= '0;
      frame_end_col_q <= '0;
      in_row_q        <= '0;
      in_col_q        <= '0;
      wr_row_q        <= '0;
      wr_col_q        <= '0;
      rd_row_q        <= '0;
      rd_col_q        <= '0;
      need_row_q      <= '0;
      lim_row_q       <= '0;
      slot_q          <= '0;
      out_valid_q     <= 1'b0;
      out_row_q       <= '0;
      out_col_q       <= '0;
      out_pad_q       <= 1'b0;
      out_last_q      <= 1'b0;
    end else if (frame_abort_i) begin
      active_q    <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (frame_start_i) begin
      active_q <= 1'b1;
      last_row_q <= row_t'(height_i) - 1'b1;
      last_col_q <= width_i - 1'b1;
      row_end_col_q <= width_i + coord_t'(RowPad) - 1'b1;
      frame_end_col_q <= width_i + coord_t'(RowPad + FramePad) - 1'b1;
      in_row_q <= '0;
      in_col_q <= '0;
      wr_row_q <= '0;
      wr_col_q <= '0;
      rd_row_q <= '0;
      rd_col_q <= '0;
      need_row_q <= (row_t'(height_i) > row_t'(Reach)) ? row_t'(Reach) : row_t'(height_i) - 1'b1;
      lim_row_q <= row_t'(Lead);
      slot_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      // Input position
      if (accept) begin
        if (in_col_q == last_col_q) begin
          in_col_q <= '0;
          in_row_q <= in_row_q + 1'b1;
        end else begin
          in_col_q <= in_col_q + 1'b1;
        end
      end

      // Commit position
      if (commit) begin
        if (wr_col_q == last_col_q) begin
          wr_col_q <= '0;
          wr_row_q <= wr_row_q + 1'b1;
        end else begin
          wr_col_q <= wr_col_q + 1'b1;
        end
      end

      // Read slot spacing
      if (read) begin
        slot_q <= SlotWidth'(period_i) - 1'b1;
      end else if (slot_q != '0) begin
        slot_q <= slot_q - 1'b1;
      end

      // Reader position
      if (issue) begin
        if (!step_end) begin
          rd_col_q <= rd_col_q + 1'b1;
        end else if (last_row) begin
          active_q <= 1'b0;
        end else begin
          rd_col_q   <= '0;
          rd_row_q   <= rd_row_q + 1'b1;
          need_row_q <= (need_row_q == last_row_q) ? need_row_q : need_row_q + 1'b1;
          lim_row_q  <= lim_row_q + 1'b1;
        end
      end

      // Output step
      if (issue) begin
        out_valid_q <= 1'b1;
        out_row_q   <= coord_t'(rd_row_q);
        out_col_q   <= rd_col_q;
        out_pad_q   <= !real_step;
        out_last_q  <= step_end && last_row;
      end else if (step_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign step_valid_o = out_valid_q;
  assign step_row_o = out_row_q;
  assign step_col_o = out_col_q;
  assign step_pad_o = out_pad_q;
  assign step_last_o = out_last_q;

  // Row banks
  assign bank_addr = read ? RamAddrWidth'(rd_col_q) : RamAddrWidth'(wr_col_q);

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    assign bank_req[b] = read || (commit && (wr_row_q[BankWidth-1:0] == BankWidth'(b)));

    tmk_ram_sp #(
        .Depth(Cfg.MaxWidth),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (!read),
        .addr_i (bank_addr),
        .wdata_i(queue_word),
        .rdata_o(bank_rdata[b])
    );

    assign rdata_o[b] = word_t'(bank_rdata[b]);
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Banks == 2 ** BankWidth)
    else $fatal(1, "tmk_lbuf_ring: Banks must be a power of two");
    assert (Banks > 2 * Reach)
    else $fatal(1, "tmk_lbuf_ring: Banks must exceed the read window");
  end

  // Writer stays within Banks - Reach rows of the reader, behind its column
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q |-> (lim_row_q == rd_row_q + row_t'(Lead)) &&
                   ((wr_row_q < lim_row_q) ||
                    ((wr_row_q == lim_row_q) && (wr_col_q <= rd_col_q)) ||
                    ((wr_row_q == lim_row_q + 1'b1) && (wr_col_q == '0) && !real_step)))
  else $error("tmk_lbuf_ring: writer beyond its lead");

  // A read never finds its oldest row overwritten
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read |-> (wr_row_q + row_t'(Reach) < rd_row_q + row_t'(Banks)) ||
                   ((wr_row_q + row_t'(Reach) == rd_row_q + row_t'(Banks)) && (wr_col_q <= rd_col_q)))
  else $error("tmk_lbuf_ring: read of an overwritten column");

  // A read finds every row of its window written
  row_t check_row;
  assign check_row = (rd_row_q + row_t'(Reach) > last_row_q) ? last_row_q :
      rd_row_q + row_t'(Reach);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read |-> (wr_row_q > check_row) ||
                   ((wr_row_q == check_row) && (wr_col_q > rd_col_q)))
  else $error("tmk_lbuf_ring: read before its rows are written");

  // Read spacing and bank ports
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |=> !read)
  else $error("tmk_lbuf_ring: reads in consecutive cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read && commit))
  else $error("tmk_lbuf_ring: read and write in one cycle");

  // Position bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q |-> (rd_row_q <= last_row_q) && (in_row_q <= last_row_q + 1'b1) &&
                   (wr_row_q <= in_row_q) && (in_col_q <= last_col_q) && (wr_col_q <= last_col_q))
  else $error("tmk_lbuf_ring: position out of the frame");
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> (wr_row_q <= last_row_q))
  else $error("tmk_lbuf_ring: write beyond the frame");

  // Step handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (step_valid_o && !step_ready_i && !frame_abort_i && !frame_start_i |=> step_valid_o &&
                    $stable(
      step_row_o
  ) && $stable(
      step_col_o
  ) && $stable(
      step_pad_o
  ) && $stable(
      step_last_o
  ) && $stable(
      rdata_o
  )))
  else $error("tmk_lbuf_ring: step changed while stalled");
`endif

  // Formal copies of the ring properties above, as immediate assertions
`ifdef FORMAL
  logic formal_read_q;
  row_t formal_check_row;

  assign formal_check_row = (rd_row_q + row_t'(Reach) > last_row_q) ? last_row_q :
      rd_row_q + row_t'(Reach);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_read_q <= 1'b0;
    end else begin
      formal_read_q <= read;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Writer lead
      if (active_q) begin
        assert (lim_row_q == rd_row_q + row_t'(Lead));
        assert ((wr_row_q < lim_row_q) || ((wr_row_q == lim_row_q) && (wr_col_q <= rd_col_q)) ||
                ((wr_row_q == lim_row_q + 1'b1) && (wr_col_q == '0) && !real_step));
      end

      // Oldest row intact and every window row written
      if (read) begin
        assert ((wr_row_q + row_t'(Reach) < rd_row_q + row_t'(Banks)) ||
                ((wr_row_q + row_t'(Reach) == rd_row_q + row_t'(Banks)) && (wr_col_q <= rd_col_q)));
        assert ((wr_row_q > formal_check_row) ||
                ((wr_row_q == formal_check_row) && (wr_col_q > rd_col_q)));
      end

      // Read spacing and bank ports
      assert (!(formal_read_q && read));
      assert (!(read && commit));

      // Position bounds
      if (active_q) begin
        assert (rd_row_q <= last_row_q);
        assert (in_row_q <= last_row_q + 1'b1);
        assert (wr_row_q <= in_row_q);
        assert (in_col_q <= last_col_q);
        assert (wr_col_q <= last_col_q);
      end
      if (commit) begin
        assert (wr_row_q <= last_row_q);
      end
    end
  end
`endif

endmodule
