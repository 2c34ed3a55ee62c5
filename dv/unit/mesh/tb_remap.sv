// tmk_remap unit testbench: random quad streams against the four-tap formula
module tb_remap;
  import tmk_pkg::*;

  localparam int PixelCycleLimit = 200;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  tmk_frame_cfg_t cfg;
  logic           frame_start;
  logic           frame_abort;
  tmk_quad_t      quad_left;
  logic           quad_left_valid;
  logic           quad_left_ready;
  tmk_quad_t      quad_right;
  logic           quad_right_valid;
  logic           quad_right_ready;
  tmk_rect_px_t   px;
  logic           px_valid;
  logic           px_ready;

  tmk_remap #(
      .Cfg(TmkDefaultCfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .frame_start_i     (frame_start),
      .frame_abort_i     (frame_abort),
      .quad_left_i       (quad_left),
      .quad_left_valid_i (quad_left_valid),
      .quad_left_ready_o (quad_left_ready),
      .quad_right_i      (quad_right),
      .quad_right_valid_i(quad_right_valid),
      .quad_right_ready_o(quad_right_ready),
      .px_o              (px),
      .px_valid_o        (px_valid),
      .px_ready_i        (px_ready)
  );

  // Errors
  int errors = 0;

  function automatic void mismatch(input string text);
    errors++;
    $display("MISMATCH at cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many mismatches");
  endfunction

  // Reference: the four-tap sum with its rounding
  function automatic logic [7:0] bilinear(input logic [3:0][7:0] t, input int ax, input int ay);
    int sum;
    sum = (64 - ax) * (64 - ay) * int'(t[0]) + ax * (64 - ay) * int'(t[1]) +
        (64 - ax) * ay * int'(t[2]) + ax * ay * int'(t[3]);
    return 8'((sum + 2048) >> 12);
  endfunction

  function automatic tmk_quad_t random_quad(input bit chroma, input bit outside);
    tmk_quad_t q;
    q.chroma = chroma;
    for (int k = 0; k < 4; k++) q.texel[k] = 16'($urandom());
    // Corner cases of the weights and texels
    case ($urandom_range(
        0, 7
    ))
      0: q.frac_x = 6'd0;
      1: q.frac_x = 6'd63;
      default: q.frac_x = 6'($urandom());
    endcase
    case ($urandom_range(
        0, 7
    ))
      0: q.frac_y = 6'd0;
      1: q.frac_y = 6'd63;
      default: q.frac_y = 6'($urandom());
    endcase
    if ($urandom_range(0, 9) == 0) for (int k = 0; k < 4; k++) q.texel[k] = 16'hffff;
    q.outside = outside;
    return q;
  endfunction

  function automatic logic [3:0][7:0] low_bytes(input tmk_quad_t q);
    logic [3:0][7:0] t;
    for (int k = 0; k < 4; k++) t[k] = q.texel[k][7:0];
    return t;
  endfunction

  function automatic logic [3:0][7:0] high_bytes(input tmk_quad_t q);
    logic [3:0][7:0] t;
    for (int k = 0; k < 4; k++) t[k] = q.texel[k][15:8];
    return t;
  endfunction

  // Stimulus queues and expected pixels
  tmk_quad_t    left_queue[$];
  tmk_quad_t    right_queue[$];
  tmk_rect_px_t expected[$];

  function automatic void add_pixels(input int count);
    for (int i = 0; i < count; i++) begin
      bit left_outside = ($urandom_range(0, 3) == 0);
      bit right_outside = ($urandom_range(0, 3) == 0);
      tmk_quad_t luma = random_quad(1'b0, left_outside);
      tmk_quad_t chroma = random_quad(1'b1, left_outside);
      tmk_quad_t right = random_quad(1'b0, right_outside);
      tmk_rect_px_t p;
      left_queue.push_back(luma);
      left_queue.push_back(chroma);
      right_queue.push_back(right);
      p.y_left = bilinear(low_bytes(luma), int'(luma.frac_x), int'(luma.frac_y));
      p.u_left = bilinear(low_bytes(chroma), int'(chroma.frac_x), int'(chroma.frac_y));
      p.v_left = bilinear(high_bytes(chroma), int'(chroma.frac_x), int'(chroma.frac_y));
      p.y_right = bilinear(low_bytes(right), int'(right.frac_x), int'(right.frac_y));
      p.inv_left = cfg.outside_invalid && left_outside;
      p.inv_right = cfg.outside_invalid && right_outside;
      expected.push_back(p);
    end
  endfunction

  // Sources and sink with random gaps, valid and payload held until ready
  int valid_percent = 100;
  int ready_percent = 100;
  int received;
  longint first_cycle;
  longint last_cycle;

  always @(posedge clk) begin
    if (!rst_n || frame_abort) begin
      quad_left_valid  <= 1'b0;
      quad_right_valid <= 1'b0;
    end else begin
      if (quad_left_valid && quad_left_ready) void'(left_queue.pop_front());
      if (quad_right_valid && quad_right_ready) void'(right_queue.pop_front());
      if (!quad_left_valid || quad_left_ready) begin
        quad_left_valid <= 1'b0;
        if (left_queue.size() > 0 && $urandom_range(0, 99) < valid_percent) begin
          quad_left_valid <= 1'b1;
          quad_left <= left_queue[0];
        end
      end
      if (!quad_right_valid || quad_right_ready) begin
        quad_right_valid <= 1'b0;
        if (right_queue.size() > 0 && $urandom_range(0, 99) < valid_percent) begin
          quad_right_valid <= 1'b1;
          quad_right <= right_queue[0];
        end
      end
    end

    if (rst_n && px_valid && px_ready) begin
      tmk_rect_px_t e;
      if (received == 0) first_cycle = cycle;
      last_cycle = cycle;
      if (expected.size() == 0) begin
        mismatch("unexpected pixel");
      end else begin
        e = expected.pop_front();
        if (px !== e) begin
          mismatch($sformatf(
                   "pixel %0d: got Y %0d U %0d V %0d Yr %0d inv %b%b, expected Y %0d U %0d V %0d Yr %0d inv %b%b",
                   received,
                   px.y_left,
                   px.u_left,
                   px.v_left,
                   px.y_right,
                   px.inv_left,
                   px.inv_right,
                   e.y_left,
                   e.u_left,
                   e.v_left,
                   e.y_right,
                   e.inv_left,
                   e.inv_right
                   ));
        end
      end
      received++;
    end
    px_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // Frames
  task automatic start_frame(input bit outside_invalid);
    tmk_frame_cfg_t c = cfg;
    c.outside_invalid = outside_invalid;
    @(posedge clk);
    cfg         <= c;
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    received = 0;
  endtask

  task automatic run_frame(input string name, input bit outside_invalid, input int pixels,
                           input real min_rate);
    longint start;
    real rate;
    start_frame(outside_invalid);
    add_pixels(pixels);
    start = cycle;
    while (expected.size() != 0) begin
      @(posedge clk);
      if (cycle - start > longint'(pixels) * PixelCycleLimit) begin
        $display("WATCHDOG %s: %0d pixels missing", name, expected.size());
        $fatal(1, "watchdog");
      end
    end
    repeat (20) @(posedge clk);
    rate = real'(received) / real'(last_cycle - first_cycle + 1);
    $display("frame %-12s %5d pixels, policy %0d, %.2f pixels per cycle", name, received,
             outside_invalid, rate);
    if (rate < min_rate)
      mismatch($sformatf("%s: %.3f pixels per cycle below %.3f", name, rate, min_rate));
  endtask

  task automatic abort_frame(input string name, input int pixels, input int cycles);
    start_frame(1'b1);
    add_pixels(pixels);
    repeat (cycles) @(posedge clk);
    frame_abort <= 1'b1;
    repeat (10) @(posedge clk);
    if (px_valid || quad_left_ready || quad_right_ready)
      mismatch({name, ": active while aborting"});
    frame_abort <= 1'b0;
    left_queue.delete();
    right_queue.delete();
    expected.delete();
    $display("frame %-12s aborted after %0d pixels", name, received);
    repeat (5) @(posedge clk);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    frame_start = 1'b0;
    frame_abort = 1'b0;
    quad_left = '0;
    quad_right = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Full rate: two left quads per pixel limit the rate to one pixel every two cycles
    run_frame("full-rate", 1'b1, 2000, 0.49);
    run_frame("replicate", 1'b0, 500, 0.49);
    valid_percent = 60;
    ready_percent = 50;
    run_frame("random", 1'b1, 3000, 0.0);
    valid_percent = 90;
    ready_percent = 10;
    run_frame("slow-sink", 1'b1, 500, 0.0);
    valid_percent = 80;
    ready_percent = 80;
    abort_frame("abort", 400, 90);
    run_frame("after-abort", 1'b1, 1000, 0.0);

    if (errors != 0) $fatal(1, "tb_remap: %0d mismatches", errors);
    $display("tb_remap: PASS, seed %0d", seed);
    $finish;
  end

endmodule
