// Random run of the ring proof harness in Verilator, so that its checks and
// the ring's own assertions also run as concurrent SVA
module tb_lbuf_ring_proof #(
    parameter int unsigned Banks       = 4,
    parameter int unsigned Reach       = 1,
    parameter int unsigned RowPad      = 1,
    parameter int unsigned FramePad    = 2,
    parameter int unsigned Width       = 3,
    parameter int unsigned Height      = 5,
    parameter int unsigned Period      = 2,
    parameter int unsigned MaxPeriod   = Period,
    parameter int unsigned FrameCycles = 43,
    parameter int unsigned StallCycles = 4,
    parameter bit          Watch       = 1'b0,
    // One frame start in this many cycles, one abort in three times as many
    parameter int unsigned StartOdds   = 100,
    parameter int unsigned Cycles      = 200000
);

  localparam int unsigned FullRateCycles = (FrameCycles * 4 > 200) ? FrameCycles * 4 : 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frame_start;
  logic frame_abort;
  logic epoch;
  logic [3:0] period;
  tmk_pkg::coord_t watch_row;
  tmk_pkg::coord_t watch_column;
  logic word_valid;
  logic step_ready;

  tmk_lbuf_ring_proof #(
      .Banks      (Banks),
      .Reach      (Reach),
      .RowPad     (RowPad),
      .FramePad   (FramePad),
      .Width      (Width),
      .Height     (Height),
      .Period     (Period),
      .MaxPeriod  (MaxPeriod),
      .FrameCycles(FrameCycles),
      .StallCycles(StallCycles),
      .Watch      (Watch)
  ) u_proof (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .frame_start_i (frame_start),
      .frame_abort_i (frame_abort),
      .epoch_i       (epoch),
      .watch_row_i   (watch_row),
      .watch_column_i(watch_column),
      .period_i      (period),
      .word_valid_i  (word_valid),
      .step_ready_i  (step_ready)
  );

  always #5 clk = !clk;

  // Stimulus: rare resets, starts and aborts, and stretches at full rate
  int unsigned full_rate_left;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("tb_seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    frame_start = 1'b0;
    frame_abort = 1'b0;
    epoch = 1'b0;
    period = 4'(Period);
    watch_row = '0;
    watch_column = '0;
    word_valid = 1'b0;
    step_ready = 1'b0;
    full_rate_left = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      frame_start <= ($urandom_range(
          0, StartOdds - 1
      ) == 0) || (!u_proof.running_q && $urandom_range(
          0, 7
      ) == 0);
      frame_abort <= ($urandom_range(0, 3 * StartOdds - 1) == 0);
      epoch <= 1'($urandom);
      if (MaxPeriod > Period) begin
        period <= 4'($urandom_range(Period, MaxPeriod));
      end
      if (Watch) begin
        watch_row <= tmk_pkg::coord_t'($urandom_range(0, Height - 1));
        watch_column <= tmk_pkg::coord_t'($urandom_range(0, Width - 1));
      end
      if (full_rate_left != 0) begin
        full_rate_left <= full_rate_left - 1;
        word_valid <= 1'b1;
        step_ready <= 1'b1;
      end else begin
        full_rate_left <= ($urandom_range(0, 199) == 0) ? FullRateCycles : 0;
        word_valid <= ($urandom_range(0, 3) != 0);
        step_ready <= ($urandom_range(0, 3) != 0);
      end
      if ($urandom_range(0, 19999) == 0) begin
        rst_n <= 1'b0;
      end
    end else if ($time > 30) begin
      rst_n <= 1'b1;
    end
  end

  // Frames seen, so that a run that never finishes one cannot pass
  int unsigned frames;
  int unsigned full_rate_frames;
  int unsigned restarts;
  logic        done_seen_q;

  always @(posedge clk) begin
    if (u_proof.done_q && !done_seen_q) begin
      frames <= frames + 1;
      if (u_proof.full_rate_q) full_rate_frames <= full_rate_frames + 1;
    end
    done_seen_q <= u_proof.done_q;
    if (rst_n && (frame_start || frame_abort) && u_proof.running_q &&
        ((u_proof.in_row_q != '0) || (u_proof.in_column_q != '0))) begin
      restarts <= restarts + 1;
    end
  end

  initial begin
    frames = 0;
    full_rate_frames = 0;
    restarts = 0;
    done_seen_q = 1'b0;
    repeat (Cycles) @(posedge clk);
    $display("tb_lbuf_ring_proof: %0d frames ended, %0d at full rate, %0d restarts with data",
             frames, full_rate_frames, restarts);
    if (frames < 100 || full_rate_frames < 10 || restarts < 100) begin
      $display("MISMATCH tb_lbuf_ring_proof: too few frames or restarts to count as a run");
      $fatal(1);
    end
    $display("tb_lbuf_ring_proof: PASS");
    $finish;
  end

endmodule
