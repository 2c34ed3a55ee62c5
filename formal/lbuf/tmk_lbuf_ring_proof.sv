// Proof harness of the line-buffer ring, by default at 3x5 pixels on 4 banks
module tmk_lbuf_ring_proof
  import tmk_pkg::*;
#(
    parameter int unsigned Banks       = 4,
    parameter int unsigned Reach       = 1,
    parameter int unsigned RowPad      = 1,
    parameter int unsigned FramePad    = 2,
    parameter int unsigned Width       = 3,
    parameter int unsigned Height      = 5,
    // Each frame takes its pixel period from Period to MaxPeriod
    parameter int unsigned Period      = 2,
    parameter int unsigned MaxPeriod   = Period,
    // A frame at full rate and pixel period Period ends this many cycles
    // after its start, and a ring offered words and ready for steps never
    // goes this long, plus the period above Period, without either
    parameter int unsigned FrameCycles = 43,
    parameter int unsigned StallCycles = 4,
    // Whole frames in a row that the first cover asks for
    parameter int unsigned CoverFrames = 2,
    // Words carry one bit for a single watched location instead of a tag
    parameter bit          Watch       = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic frame_start_i,
    input logic frame_abort_i,
    input logic epoch_i,
    input coord_t watch_row_i,
    input coord_t watch_column_i,
    input logic [3:0] period_i,
    input logic word_valid_i,
    input logic step_ready_i
);

  localparam int unsigned ColumnWidth = (Width > 1) ? $clog2(Width) : 1;
  localparam int unsigned RowBits = $clog2(Height + 1);
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned RowEnd = Width + RowPad - 1;
  localparam int unsigned FrameEnd = Width + RowPad + FramePad - 1;
  localparam int unsigned StepColumnBits = $clog2(FrameEnd + 1);
  localparam int unsigned RunWidth = $clog2(FrameCycles + 1);
  localparam int unsigned StuckWidth = $clog2(StallCycles + MaxPeriod - Period + 1);
  localparam int unsigned TagWidth = Watch ? 1 : 1 + RowBits + ColumnWidth;

  function automatic tmk_cfg_t proof_cfg();
    tmk_cfg_t cfg = TmkDefaultCfg;
    cfg.MaxWidth = 2 ** ColumnWidth;
    return cfg;
  endfunction

  localparam tmk_cfg_t ProofCfg = proof_cfg();

  // The epoch is a free bit taken at each frame start. A word left over from
  // an older frame or an unwritten location can then carry either value, so a
  // read that returns one fails the window check on some input sequence.
  // A tag is the epoch, row and column of its word. With Watch set, a word is
  // the epoch at the watched location, itself free at each frame start, and
  // its complement everywhere else. A read of the watched location that
  // returns any other word then fails on the input sequence that watches it,
  // so the check stays as strong while each bank location keeps one bit.
  typedef logic [TagWidth-1:0] tag_t;

  // Word source in raster order
  logic                   epoch_q;
  logic [            3:0] period_q;
  logic [    RowBits-1:0] watch_row_q;
  logic [ColumnWidth-1:0] watch_column_q;
  logic [    RowBits-1:0] in_row_q;
  logic [ColumnWidth-1:0] in_column_q;
  logic                   word_ready;
  logic                   accept;
  tag_t                   word;

  assign accept = word_valid_i && word_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q        <= 1'b0;
      period_q       <= 4'(Period);
      watch_row_q    <= '0;
      watch_column_q <= '0;
      in_row_q       <= '0;
      in_column_q    <= '0;
    end else if (frame_start_i) begin
      epoch_q        <= epoch_i;
      period_q       <= (MaxPeriod > Period) ? period_i : 4'(Period);
      watch_row_q    <= RowBits'(watch_row_i);
      watch_column_q <= ColumnWidth'(watch_column_i);
      in_row_q       <= '0;
      in_column_q    <= '0;
    end else if (accept) begin
      if (in_column_q == ColumnWidth'(Width - 1)) begin
        in_column_q <= '0;
        in_row_q    <= in_row_q + 1'b1;
      end else begin
        in_column_q <= in_column_q + 1'b1;
      end
    end
  end

  if (Watch) begin : gen_watch_word
    assign word = ((in_row_q == watch_row_q) && (in_column_q == watch_column_q)) ? epoch_q :
        !epoch_q;
  end else begin : gen_tag_word
    assign word = {epoch_q, in_row_q, in_column_q};
  end

  // Ring under proof
  tag_t   [Banks-1:0] rdata;
  coord_t             step_row;
  coord_t             step_col;
  logic               step_pad;
  logic               step_last;
  logic               step_valid;
  logic               step;

  tmk_lbuf_ring #(
      .Cfg     (ProofCfg),
      .Banks   (Banks),
      .Reach   (Reach),
      .RowPad  (RowPad),
      .FramePad(FramePad),
      .word_t  (tag_t)
  ) u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .width_i      (coord_t'(Width)),
      .height_i     (coord_t'(Height)),
      .period_i     (period_q),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .word_i       (word),
      .word_valid_i (word_valid_i),
      .word_ready_o (word_ready),
      .rdata_o      (rdata),
      .step_row_o   (step_row),
      .step_col_o   (step_col),
      .step_pad_o   (step_pad),
      .step_last_o  (step_last),
      .step_valid_o (step_valid),
      .step_ready_i (step_ready_i)
  );

  assign step = step_valid && step_ready_i;

  // Expected step sequence: every column of every row, the row pad after
  // each row and the frame pad after the last one
  logic                      running_q;
  logic                      done_q;
  logic [       RowBits-1:0] expect_row_q;
  logic [StepColumnBits-1:0] expect_column_q;
  logic                      expect_last;

  assign expect_last = (expect_row_q == RowBits'(Height - 1)) &&
      (expect_column_q == StepColumnBits'(FrameEnd));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q       <= 1'b0;
      done_q          <= 1'b0;
      expect_row_q    <= '0;
      expect_column_q <= '0;
    end else if (frame_abort_i) begin
      running_q <= 1'b0;
    end else if (frame_start_i) begin
      running_q       <= 1'b1;
      done_q          <= 1'b0;
      expect_row_q    <= '0;
      expect_column_q <= '0;
    end else if (step) begin
      if (expect_last) begin
        running_q <= 1'b0;
        done_q    <= 1'b1;
      end else if ((expect_row_q != RowBits'(Height - 1)) &&
                   (expect_column_q == StepColumnBits'(RowEnd))) begin
        expect_column_q <= '0;
        expect_row_q    <= expect_row_q + 1'b1;
      end else begin
        expect_column_q <= expect_column_q + 1'b1;
      end
    end
  end

  // Window rows of the current step, clamped into the frame. Every window row
  // that clamps onto the watched row reads the watched row's bank, so with
  // Watch set one comparison covers the whole window.
  logic window_ok;

  if (Watch) begin : gen_watch_check
    logic watch_seen;

    assign watch_seen = (32'(watch_row_q) < Height) &&
        (32'(watch_row_q) + Reach >= 32'(step_row)) &&
        (32'(watch_row_q) <= 32'(step_row) + Reach) && (ColumnWidth'(step_col) == watch_column_q);
    assign window_ok = !watch_seen || (rdata[watch_row_q[BankWidth-1:0]] == epoch_q);
  end else begin : gen_tag_check
    logic [2*Reach:0] row_ok;

    for (genvar j = 0; j <= 2 * Reach; j++) begin : gen_window
      logic [RowBits:0] row;

      always_comb begin
        if (step_row + j < Reach) begin
          row = '0;
        end else if (step_row + j - Reach > Height - 1) begin
          row = (RowBits + 1)'(Height - 1);
        end else begin
          row = (RowBits + 1)'(step_row + j - Reach);
        end
      end

      assign row_ok[j] = (rdata[row[BankWidth-1:0]] ==
                          {epoch_q, RowBits'(row), ColumnWidth'(step_col)});
    end

    assign window_ok = &row_ok;
  end

  // Cycles since the frame start, and whether every cycle since then offered
  // a word and took a step
  logic [RunWidth-1:0] run_q;
  logic                full_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= '0;
      full_rate_q <= 1'b0;
    end else if (frame_start_i && !frame_abort_i) begin
      run_q       <= '0;
      full_rate_q <= word_valid_i && step_ready_i;
    end else begin
      run_q       <= (run_q == '1) ? run_q : run_q + 1'b1;
      full_rate_q <= full_rate_q && word_valid_i && step_ready_i && !frame_abort_i;
    end
  end

  // Cycles of a running frame that offered a word and a ready step but moved
  // neither
  logic [StuckWidth-1:0] stuck_q;
  logic [StuckWidth-1:0] stuck_limit;

  assign stuck_limit = StuckWidth'(StallCycles) + StuckWidth'(period_q - 4'(Period));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_q <= '0;
    end else if (frame_start_i || frame_abort_i || !running_q || accept || step ||
                 !word_valid_i || !step_ready_i) begin
      stuck_q <= '0;
    end else begin
      stuck_q <= stuck_q + 1'b1;
    end
  end

  // Frames for the covers: whole frames, and whether a frame start or an
  // abort dropped words already taken
  logic [1:0] frames_q;
  logic       holds_data;
  logic       started_over_q;
  logic       aborted_q;

  assign holds_data = running_q && ((in_row_q != '0) || (in_column_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q       <= '0;
      started_over_q <= 1'b0;
      aborted_q      <= 1'b0;
    end else begin
      if (running_q && step && expect_last && !frame_abort_i && !frame_start_i) begin
        frames_q <= (frames_q == '1) ? frames_q : frames_q + 1'b1;
      end
      if (frame_start_i && !frame_abort_i && holds_data) begin
        started_over_q <= 1'b1;
      end
      if (frame_abort_i && holds_data) begin
        aborted_q <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle, anything after it
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (MaxPeriod > Period) begin
      assume ((period_i >= 4'(Period)) && (period_i <= 4'(MaxPeriod)));
    end
  end

  always_comb begin
    if (rst_ni) begin
      // No step outside a running frame, and every step in its place
      if (step_valid) begin
        assert (running_q);
        assert (step_row == coord_t'(expect_row_q));
        assert (step_col == coord_t'(expect_column_q));
        assert (step_pad == (expect_column_q >= StepColumnBits'(Width)));
        assert (step_last == expect_last);
      end

      // Every real step reads its whole window from its own rows and column
      if (step_valid && !step_pad) begin
        assert (window_ok);
      end

      // No word is taken outside a running frame or beyond the frame
      if (accept) begin
        assert (running_q);
        assert (in_row_q < RowBits'(Height));
      end

      // Progress bounds
      if (full_rate_q && (period_q == 4'(Period)) && (run_q >= RunWidth'(FrameCycles))) begin
        frame_bound : assert (done_q);
      end
      assert (stuck_q < stuck_limit);
    end
  end

`ifdef COVER_RUN
  // Covers take words and steps at full rate, so the frames fit the depth
  always_comb begin
    if (!first_q) begin
      assume (rst_ni);
    end
    assume (word_valid_i);
    assume (step_ready_i);
  end
`endif

  // Whole frames in a row, and a whole frame after a frame start or an abort
  // that dropped data
  always_comb begin
    if (rst_ni) begin
      cover (frames_q == 2'(CoverFrames));
      cover (started_over_q && done_q);
      cover (aborted_q && done_q);
    end
  end

`else
  // The same checks as concurrent assertions for the Verilator run
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_valid |-> running_q && (step_row == coord_t'(expect_row_q)) &&
                   (step_col == coord_t'(expect_column_q)) &&
                   (step_pad == (expect_column_q >= StepColumnBits'(Width))) &&
                   (step_last == expect_last))
  else $error("tmk_lbuf_ring_proof: step out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid && !step_pad |-> window_ok)
  else $error("tmk_lbuf_ring_proof: window read a wrong word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> running_q && (in_row_q < RowBits'(Height)))
  else $error("tmk_lbuf_ring_proof: word taken outside the frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   full_rate_q && (period_q == 4'(Period)) && (run_q >= RunWidth'(FrameCycles)) |->
                   done_q)
  else $error("tmk_lbuf_ring_proof: frame at full rate too slow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) stuck_q < stuck_limit)
  else $error("tmk_lbuf_ring_proof: no progress");
`endif

endmodule
