// Random run of the path-memory proof harness in Verilator, so that its checks
// and the assertions of tmk_sgm_path also run as concurrent SVA
module tb_sgm_path_proof #(
    parameter int unsigned Path      = 2,
    parameter int unsigned Columns   = 4,
    parameter int unsigned MinWidth  = 2,
    parameter int unsigned Rows      = 3,
    parameter int unsigned MaxDisp   = 128,
    // One frame start in this many cycles while a frame runs, one abort in
    // three times as many
    parameter int unsigned StartOdds = 400,
    parameter int unsigned Cycles    = 300000
);

  import tmk_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frame_start;
  logic frame_abort;
  logic sgm;
  coord_t width;
  coord_t height;
  logic [DispWidth:0] ndisp;
  logic take;
  sgm_cost_t [LaneCount-1:0] cost;
  logic [SgmPenaltyWidth-1:0] p1;
  logic [SgmPenaltyWidth-1:0] p2;

  tmk_sgm_path_proof #(
      .Path    (Path),
      .Columns (Columns),
      .MinWidth(MinWidth),
      .Rows    (Rows),
      .MaxDisp (MaxDisp)
  ) u_proof (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .sgm_i        (sgm),
      .width_i      (width),
      .height_i     (height),
      .ndisp_i      (ndisp),
      .take_i       (take),
      .cost_i       (cost),
      .p1_i         (p1),
      .p2_i         (p2)
  );

  always #5 clk = !clk;

  // Stimulus: a new frame soon after the last one ends, rare restarts, aborts
  // and resets, and takes on about three ready cycles in four, with stretches
  // at full rate
  int unsigned full_rate_left;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("tb_seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    frame_start = 1'b0;
    frame_abort = 1'b0;
    sgm = 1'b1;
    width = coord_t'(Columns);
    height = coord_t'(Rows);
    ndisp = (DispWidth + 1)'(MaxDisp);
    cost = '0;
    p1 = '0;
    p2 = '0;
    take = 1'b0;
    full_rate_left = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  logic start_next;
  logic abort_next;
  logic take_next;

  always @(negedge clk) begin
    if (rst_n) begin
      start_next = ($urandom_range(0, StartOdds - 1) == 0) ||
          (!u_proof.running_q && $urandom_range(0, 15) == 0);
      abort_next = !start_next && ($urandom_range(0, 3 * StartOdds - 1) == 0);
      frame_start <= start_next;
      frame_abort <= abort_next;
      if (start_next) begin
        sgm <= ($urandom_range(0, 7) != 0);
        width <= coord_t'($urandom_range(MinWidth, Columns));
        height <= coord_t'($urandom_range(1, Rows));
        ndisp <= (DispWidth + 1)'(LaneCount * $urandom_range(1, MaxDisp / LaneCount));
        p1 <= SgmPenaltyWidth'($urandom);
        p2 <= SgmPenaltyWidth'($urandom);
      end
      for (int l = 0; l < LaneCount; l++) begin
        cost[l] <= sgm_cost_t'($urandom_range(0, CensusPointCount));
      end
      if (full_rate_left != 0) begin
        full_rate_left <= full_rate_left - 1;
        take_next = 1'b1;
      end else begin
        full_rate_left <= ($urandom_range(0, 299) == 0) ? 200 : 0;
        take_next = ($urandom_range(0, 3) != 0);
      end
      // Ready depends on state only, so it holds from the edge before
      take <= take_next && u_proof.running_q && sgm && u_proof.ready && !start_next && !abort_next;
      if ($urandom_range(0, 49999) == 0) begin
        rst_n <= 1'b0;
      end
    end else begin
      take <= 1'b0;
      if ($time > 30) begin
        rst_n <= 1'b1;
      end
    end
  end

  // Frames seen, so that a run that never finishes one cannot pass
  int unsigned frames;
  int unsigned tall_frames;
  int unsigned restarts;
  int unsigned reads;
  int unsigned writes;
  logic done_seen_q;

  always @(posedge clk) begin
    if (u_proof.done_q && !done_seen_q) begin
      frames <= frames + 1;
      if (height > 2) tall_frames <= tall_frames + 1;
    end
    done_seen_q <= u_proof.done_q;
    if (rst_n && (frame_start || frame_abort) && u_proof.holds_data) begin
      restarts <= restarts + 1;
    end
    if (u_proof.vector_read) reads <= reads + 1;
    if (u_proof.vector_write) writes <= writes + 1;
  end

  initial begin
    frames = 0;
    tall_frames = 0;
    restarts = 0;
    reads = 0;
    writes = 0;
    done_seen_q = 1'b0;
    repeat (Cycles) @(posedge clk);
    $display(
        "tb_sgm_path_proof: path %0d, %0d frames ended, %0d with 3 rows, %0d restarts with data, %0d reads, %0d writes",
        Path, frames, tall_frames, restarts, reads, writes);
    if (frames < 100 || tall_frames < 20 || restarts < 20 || reads < 1000) begin
      $display("MISMATCH tb_sgm_path_proof: too few frames, restarts or reads to count as a run");
      $fatal(1);
    end
    $display("tb_sgm_path_proof: PASS");
    $finish;
  end

endmodule
