// Line-buffer and census unit testbench
module tb_lbuf;
  import tmk_pkg::*;

  localparam tmk_cfg_t Cfg = TmkDefaultCfg;
  localparam int MaxWidth = Cfg.MaxWidth;
  localparam int MaxHeight = 64;
  localparam int Half = HalfWindowSize;
  localparam int MaxErrors = 10;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Frame control
  tmk_frame_cfg_t  cfg;
  logic            frame_start;
  logic            frame_abort;

  // Streams
  tmk_rect_px_t    px;
  logic            px_valid;
  logic            px_ready;
  tmk_census_col_t census_col;
  logic            census_col_valid;
  logic            census_col_ready;
  tmk_agg_word_t   agg_word;
  logic            agg_word_valid;
  logic            agg_word_ready;
  tmk_agg_col_t    agg_col;
  logic            agg_col_valid;
  logic            agg_col_ready;
  tmk_col_pkt_t    pkt;
  logic            pkt_valid;
  logic            pkt_ready;

  tmk_lbuf #(
      .Cfg(Cfg)
  ) u_lbuf (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .frame_start_i     (frame_start),
      .frame_abort_i     (frame_abort),
      .px_i              (px),
      .px_valid_i        (px_valid),
      .px_ready_o        (px_ready),
      .census_col_o      (census_col),
      .census_col_valid_o(census_col_valid),
      .census_col_ready_i(census_col_ready),
      .agg_word_i        (agg_word),
      .agg_word_valid_i  (agg_word_valid),
      .agg_word_ready_o  (agg_word_ready),
      .agg_col_o         (agg_col),
      .agg_col_valid_o   (agg_col_valid),
      .agg_col_ready_i   (agg_col_ready)
  );

  tmk_cwgt #(
      .Cfg(Cfg)
  ) u_cwgt (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .frame_start_i     (frame_start),
      .frame_abort_i     (frame_abort),
      .census_col_i      (census_col),
      .census_col_valid_i(census_col_valid),
      .census_col_ready_o(census_col_ready),
      .agg_word_o        (agg_word),
      .agg_word_valid_o  (agg_word_valid),
      .agg_word_ready_i  (agg_word_ready),
      .agg_col_i         (agg_col),
      .agg_col_valid_i   (agg_col_valid),
      .agg_col_ready_o   (agg_col_ready),
      .pkt_o             (pkt),
      .pkt_valid_o       (pkt_valid),
      .pkt_ready_i       (pkt_ready)
  );

  // Random numbers, one generator per process
  int unsigned rng_scene = 32'h1234_5678;
  int unsigned rng_driver = 32'h0bad_cafe;
  int unsigned rng_reader = 32'h5eed_f00d;

  function automatic int unsigned xorshift(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int pick(inout int unsigned state, input int low, input int high);
    return low + int'(xorshift(state) % $unsigned(high - low + 1));
  endfunction

  // Frame under test and its model
  int width;
  int height;
  int census_count;
  int point_dx[CensusPointCount];
  int point_dy[CensusPointCount];
  int weight_shift;
  int weight_table[WeightTableSize];
  tmk_rect_px_t image[MaxHeight][MaxWidth];
  code_t census_left[MaxHeight][MaxWidth];
  code_t census_right[MaxHeight][MaxWidth];
  tmk_col_pkt_t expected[$];

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic int luma(bit right, int x, int y);
    return right ? int'(image[y][x].y_right) : int'(image[y][x].y_left);
  endfunction

  function automatic code_t census_code(bit right, int x, int y);
    code_t code = '0;
    for (int k = 0; k < census_count; k++) begin
      int nx = clamp(x + point_dx[k], 0, width - 1);
      int ny = clamp(y + point_dy[k], 0, height - 1);
      code[k] = luma(right, nx, ny) < luma(right, x, y);
    end
    return code;
  endfunction

  function automatic int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic wcode_t weight(int x0, int y0, int x1, int y1);
    int distance;
    distance = magnitude(int'(image[y0][x0].y_left) - int'(image[y1][x1].y_left)) +
        magnitude(int'(image[y0][x0].u_left) - int'(image[y1][x1].u_left)) +
        magnitude(int'(image[y0][x0].v_left) - int'(image[y1][x1].v_left));
    distance = distance >> weight_shift;
    return (distance < WeightTableSize) ? wcode_t'(weight_table[distance]) : '0;
  endfunction

  // Column steps in order, then the 15 phantoms
  task automatic build_expected();
    int pixels = width * height;
    expected.delete();
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        census_left[y][x]  = census_code(1'b0, x, y);
        census_right[y][x] = census_code(1'b1, x, y);
      end
    end
    for (int k = 0; k < pixels + Half; k++) begin
      tmk_col_pkt_t packet = '0;
      int y = (k < pixels) ? k / width : height - 1;
      int xc = (k < pixels) ? k % width : width + k - pixels;
      int output_index = k - Half;
      packet.xc = coord_t'(xc);
      packet.y = coord_t'(y);
      packet.phantom = (k >= pixels);
      for (int j = 0; j < WindowSize; j++) begin
        int row = y - Half + j;
        if (k < pixels && row >= 0 && row < height) begin
          packet.code_left[j] = census_left[row][xc];
          packet.code_right[j] = census_right[row][xc];
          packet.wv[j] = weight(xc, y, xc, row);
        end
      end
      if (output_index >= 0) begin
        int out_x = output_index % width;
        int out_y = output_index / width;
        packet.side.out_valid = 1'b1;
        packet.side.out_x = coord_t'(out_x);
        packet.side.out_y = coord_t'(out_y);
        packet.side.inv_left = image[out_y][out_x].inv_left;
        packet.side.inv_right = image[out_y][out_x].inv_right;
        for (int i = 0; i < WindowSize; i++) begin
          int column = out_x - Half + i;
          if (column >= 0 && column < width) begin
            packet.side.wh[i] = weight(out_x, out_y, column, out_y);
          end
        end
      end
      packet.side.frame_last = (k == pixels + Half - 1);
      expected.push_back(packet);
    end
  endtask

  // Scene: a ramp with noise of a chosen amplitude, so weights and census
  // bits cover ties, near colours and far colours
  task automatic build_image(int noise);
    int slope_x = pick(rng_scene, -3, 3);
    int slope_y = pick(rng_scene, -3, 3);
    int offset = pick(rng_scene, 40, 200);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int base = offset + (slope_x * x + slope_y * y) / 4;
        image[y][x].y_left = 8'(clamp(base + pick(rng_scene, 0, noise), 0, 255));
        image[y][x].u_left = 8'(clamp(128 + pick(rng_scene, 0, noise) - noise / 2, 0, 255));
        image[y][x].v_left = 8'(clamp(128 + (slope_x * x) / 8 + pick(rng_scene, 0, noise), 0, 255));
        image[y][x].y_right = 8'(clamp(base + pick(rng_scene, 0, noise), 0, 255));
        image[y][x].inv_left = (pick(rng_scene, 0, 9) == 0);
        image[y][x].inv_right = (pick(rng_scene, 0, 9) == 0);
      end
    end
  endtask

  task automatic choose_census(bit use_default);
    if (use_default) begin
      census_count = 6;
      for (int k = 0; k < CensusPointCount; k++) begin
        point_dx[k] = 0;
        point_dy[k] = 0;
      end
      point_dx[0:5] = '{-2, 2, -3, 3, -2, 2};
      point_dy[0:5] = '{-3, -3, 0, 0, 3, 3};
      weight_shift = 1;
      weight_table = '{
          7,
          6,
          6,
          6,
          6,
          5,
          5,
          5,
          5,
          5,
          4,
          4,
          4,
          4,
          4,
          3,
          3,
          3,
          3,
          3,
          2,
          2,
          2,
          2,
          2,
          1,
          1,
          1,
          1,
          1
      };
    end else begin
      census_count = pick(rng_scene, 1, CensusPointCount);
      for (int k = 0; k < CensusPointCount; k++) begin
        point_dx[k] = pick(rng_scene, -3, 3);
        point_dy[k] = pick(rng_scene, -3, 3);
      end
      weight_shift = pick(rng_scene, 0, 3);
      for (int k = 0; k < WeightTableSize; k++) begin
        weight_table[k] = pick(rng_scene, 0, 7);
      end
    end
  endtask

  function automatic tmk_frame_cfg_t frame_config(int ndisp);
    tmk_frame_cfg_t config_value = '0;
    config_value.width = coord_t'(width);
    config_value.height = coord_t'(height);
    config_value.ndisp = ($bits(config_value.ndisp))'(ndisp);
    config_value.census_count = ($bits(config_value.census_count))'(census_count);
    for (int k = 0; k < CensusPointCount; k++) begin
      config_value.census_point[k].dx = 3'(point_dx[k]);
      config_value.census_point[k].dy = 3'(point_dy[k]);
    end
    config_value.weight_shift = 3'(weight_shift);
    for (int k = 0; k < WeightTableSize; k++) begin
      config_value.weight_table[k] = wcode_t'(weight_table[k]);
    end
    return config_value;
  endfunction

  // Pixel driver
  logic driving;
  int   px_rate;
  int   px_count;

  always @(posedge clk) begin
    int index;
    index = frame_start ? 0 : px_count;
    if (px_valid && px_ready) begin
      index++;
    end
    px_count <= index;
    if (!driving || frame_abort) begin
      px_valid <= 1'b0;
    end else if (px_valid && !px_ready) begin
      px_valid <= 1'b1;
    end else if (index < width * height && pick(rng_driver, 0, 99) < px_rate) begin
      px_valid <= 1'b1;
      px <= image[index/width][index%width];
    end else begin
      px_valid <= 1'b0;
    end
  end

  // Packet checker
  logic   checking;
  int     pkt_rate;
  int     received;
  int     errors;
  longint cycle;
  longint first_packet_cycle;
  longint last_packet_cycle;

  task automatic report_mismatch(string field, int index, longint got, longint want);
    errors++;
    $display("tb_lbuf: MISMATCH packet %0d (y %0d, xc %0d) %s[%0d]: got %0h expected %0h",
             received, expected[0].y, expected[0].xc, field, index, got, want);
    if (errors >= MaxErrors) begin
      $fatal(1, "tb_lbuf: too many mismatches");
    end
  endtask

  task automatic check_packet(tmk_col_pkt_t got);
    tmk_col_pkt_t want = expected[0];
    if (got == want) begin
      return;
    end
    for (int j = 0; j < WindowSize; j++) begin
      if (got.code_left[j] != want.code_left[j]) begin
        report_mismatch("code_left", j, longint'(got.code_left[j]), longint'(want.code_left[j]));
      end
      if (got.code_right[j] != want.code_right[j]) begin
        report_mismatch("code_right", j, longint'(got.code_right[j]), longint'(want.code_right[j]));
      end
      if (got.wv[j] != want.wv[j]) begin
        report_mismatch("wv", j, longint'(got.wv[j]), longint'(want.wv[j]));
      end
      if (got.side.wh[j] != want.side.wh[j]) begin
        report_mismatch("wh", j, longint'(got.side.wh[j]), longint'(want.side.wh[j]));
      end
    end
    if (got.xc != want.xc) report_mismatch("xc", 0, longint'(got.xc), longint'(want.xc));
    if (got.y != want.y) report_mismatch("y", 0, longint'(got.y), longint'(want.y));
    if (got.phantom != want.phantom) begin
      report_mismatch("phantom", 0, longint'(got.phantom), longint'(want.phantom));
    end
    if (got.side.out_valid != want.side.out_valid) begin
      report_mismatch("out_valid", 0, longint'(got.side.out_valid), longint'(want.side.out_valid));
    end
    if (got.side.out_x != want.side.out_x) begin
      report_mismatch("out_x", 0, longint'(got.side.out_x), longint'(want.side.out_x));
    end
    if (got.side.out_y != want.side.out_y) begin
      report_mismatch("out_y", 0, longint'(got.side.out_y), longint'(want.side.out_y));
    end
    if (got.side.inv_left != want.side.inv_left) begin
      report_mismatch("inv_left", 0, longint'(got.side.inv_left), longint'(want.side.inv_left));
    end
    if (got.side.inv_right != want.side.inv_right) begin
      report_mismatch("inv_right", 0, longint'(got.side.inv_right), longint'(want.side.inv_right));
    end
    if (got.side.frame_last != want.side.frame_last) begin
      report_mismatch("frame_last", 0, longint'(got.side.frame_last),
                      longint'(want.side.frame_last));
    end
    if (errors == 0) begin
      $fatal(1, "tb_lbuf: packet differs outside the compared fields");
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    pkt_ready <= (pick(rng_reader, 0, 99) < pkt_rate);
    if (frame_start) begin
      received <= 0;
    end
    if (rst_n && pkt_valid && pkt_ready && !frame_abort) begin
      if (!checking) begin
        $fatal(1, "tb_lbuf: packet outside a checked frame");
      end else if (expected.size() == 0) begin
        $fatal(1, "tb_lbuf: packet beyond the frame end");
      end else begin
        check_packet(pkt);
        void'(expected.pop_front());
        if (received == 0) begin
          first_packet_cycle <= cycle;
        end
        last_packet_cycle <= cycle;
        received <= received + 1;
      end
    end
  end

  // Watchdog over the whole run
  localparam longint WatchdogCycles = 64'd20_000_000;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_lbuf: WATCHDOG, run exceeded %0d cycles", WatchdogCycles);
    end
  end

  // One frame: configure, start, feed and check every packet
  task automatic run_frame(string name, int frame_width, int frame_height, int ndisp,
                           int input_rate, int output_rate, int noise, bit default_census,
                           int abort_after);
    tmk_frame_cfg_t config_value;
    longint start_cycle;
    longint limit;
    int total;
    width  = frame_width;
    height = frame_height;
    choose_census(default_census);
    build_image(noise);
    build_expected();
    total = expected.size();
    config_value = frame_config(ndisp);
    px_rate = input_rate;
    pkt_rate = output_rate;

    @(posedge clk);
    cfg <= config_value;
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    driving <= 1'b1;
    checking <= 1'b1;
    // Let the counters clear before they are polled
    @(negedge clk);
    start_cycle = cycle;
    limit = longint'(width + 64) * longint'(height + 40) * 8 * 100 / longint'(input_rate) *
        100 / longint'(output_rate) + 5000;

    // A positive count aborts the frame after that many packets, a negative
    // one resets the units instead
    if (abort_after != 0) begin
      int stop_after = (abort_after > 0) ? abort_after : -abort_after;
      while (received < stop_after) begin
        @(posedge clk);
        if (cycle - start_cycle > limit) begin
          $fatal(1, "tb_lbuf: WATCHDOG %s before the abort, %0d packets", name, received);
        end
      end
      driving  <= 1'b0;
      checking <= 1'b0;
      if (abort_after > 0) begin
        frame_abort <= 1'b1;
        repeat (4) @(posedge clk);
        frame_abort <= 1'b0;
      end else begin
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
      end
      expected.delete();
      repeat (20) @(posedge clk);
      $display("tb_lbuf: %-16s %0dx%0d ndisp %0d %s after %0d packets", name, width, height, ndisp,
               (abort_after > 0) ? "aborted" : "reset", stop_after);
      return;
    end

    while (received < total) begin
      @(posedge clk);
      if (cycle - start_cycle > limit) begin
        $fatal(1, "tb_lbuf: WATCHDOG %s, %0d of %0d packets after %0d cycles", name, received,
               total, cycle - start_cycle);
      end
    end
    if (px_count != width * height) begin
      $fatal(1, "tb_lbuf: %s took %0d pixels, expected %0d", name, px_count, width * height);
    end
    $display(
        "tb_lbuf: %-16s %0dx%0d ndisp %3d N %2d shift %0d: %0d packets, %0d cycles, %0.2f cycles per packet",
        name, width, height, ndisp, census_count, weight_shift, received, cycle - start_cycle,
        real'(last_packet_cycle - first_packet_cycle) / real'(total - 1));

    // Without stalls on either side a step takes at most one pixel period
    if (input_rate == 100 && output_rate == 100) begin
      int period = (ndisp / LaneCount < 2) ? 2 : ndisp / LaneCount;
      if (last_packet_cycle - first_packet_cycle > longint'(period) * longint'(total - 1)) begin
        $fatal(1, "tb_lbuf: %s slower than one step per %0d cycles", name, period);
      end
    end
    driving <= 1'b0;
  endtask

  // Idle cycles after a frame; any packet here fails the checker
  task automatic idle(int cycles);
    checking <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int unsigned seed = 1;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_scene ^= seed * 32'h9e37_79b9;
      rng_driver ^= seed * 32'h85eb_ca6b;
      rng_reader ^= seed * 32'hc2b2_ae35;
    end
    $display("tb_lbuf: seed %0d", seed);
    rst_n = 1'b0;
    frame_start = 1'b0;
    frame_abort = 1'b0;
    driving = 1'b0;
    checking = 1'b0;
    px_valid = 1'b0;
    px = '0;
    px_count = 0;
    received = 0;
    errors = 0;
    cycle = 0;
    cfg = '0;
    width = 16;
    height = 16;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    //        name               W    H  ndisp in% out% noise default abort
    run_frame("default_32x32", 32, 32, 128, 70, 70, 24, 1'b1, 0);
    idle(50);
    run_frame("small_ndisp16", 32, 32, 16, 60, 60, 12, 1'b0, 0);
    idle(50);
    run_frame("wide_48x16", 48, 16, 128, 50, 80, 40, 1'b0, 0);
    idle(10);
    run_frame("tall_16x48", 16, 48, 16, 30, 90, 6, 1'b0, 0);
    run_frame("back_to_back", 32, 16, 32, 90, 40, 255, 1'b0, 0);
    idle(50);
    run_frame("wide_160x32", 160, 32, 128, 80, 80, 20, 1'b0, 0);
    idle(50);
    run_frame("abort_48x32", 48, 32, 48, 70, 70, 16, 1'b0, 300);
    run_frame("after_abort", 32, 32, 64, 70, 70, 16, 1'b0, 0);
    idle(50);
    // An abort within row 0 leaves steps of row 0 in the centre-row window
    run_frame("abort_row_0", 48, 16, 16, 90, 90, 16, 1'b0, 20);
    run_frame("after_abort_0", 48, 16, 128, 80, 80, 16, 1'b0, 0);
    idle(50);
    run_frame("reset_midway", 32, 32, 32, 80, 80, 16, 1'b0, -400);
    run_frame("after_reset", 32, 32, 128, 80, 80, 16, 1'b0, 0);
    idle(50);
    run_frame("full_rate_16", 32, 16, 16, 100, 100, 10, 1'b0, 0);
    idle(50);
    run_frame("full_rate_128", 64, 16, 128, 100, 100, 10, 1'b0, 0);
    idle(50);
    run_frame("slow_reader", 16, 16, 128, 100, 10, 3, 1'b0, 0);
    idle(50);
    run_frame("max_width", 1280, 20, 16, 90, 90, 8, 1'b0, 0);
    idle(200);

    if (errors != 0) begin
      $fatal(1, "tb_lbuf: FAILED with %0d mismatches", errors);
    end
    $display("tb_lbuf: PASSED");
    $finish;
  end

endmodule
