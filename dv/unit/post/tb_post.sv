// Unit testbench of tmk_post with an AXI write memory and a behavioural model
module tb_post;
  import tmk_pkg::*;

  localparam int unsigned WatchdogCycles = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  tmk_frame_cfg_t cfg;
  logic frame_start;
  logic frame_abort;
  tmk_left_res_t left;
  logic left_valid;
  logic left_ready;
  tmk_right_res_t right;
  logic right_valid;
  logic right_ready;
  tmk_axi_aw_t aw;
  logic aw_valid;
  logic aw_ready;
  tmk_axi_w_t w;
  logic w_valid;
  logic w_ready;
  tmk_axi_b_t b;
  logic b_valid;
  logic b_ready;
  logic frame_done;
  logic idle;
  tmk_err_t err;
  logic burst;
  logic invalid_pixel;

  tmk_post #(
      .Cfg(TmkDefaultCfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .frame_start_i  (frame_start),
      .frame_abort_i  (frame_abort),
      .left_i         (left),
      .left_valid_i   (left_valid),
      .left_ready_o   (left_ready),
      .right_i        (right),
      .right_valid_i  (right_valid),
      .right_ready_o  (right_ready),
      .axi_aw_o       (aw),
      .axi_aw_valid_o (aw_valid),
      .axi_aw_ready_i (aw_ready),
      .axi_w_o        (w),
      .axi_w_valid_o  (w_valid),
      .axi_w_ready_i  (w_ready),
      .axi_b_i        (b),
      .axi_b_valid_i  (b_valid),
      .axi_b_ready_o  (b_ready),
      .frame_done_o   (frame_done),
      .idle_o         (idle),
      .err_o          (err),
      .burst_o        (burst),
      .invalid_pixel_o(invalid_pixel)
  );

  // Frame under test
  int width;
  int height;
  int ndisp;
  int offset;
  bit lr_enable;
  int threshold;
  bit median_enable;
  int unsigned disp_base;
  int unsigned disp_stride;
  int unsigned conf_base;
  int unsigned conf_stride;
  tmk_left_res_t lefts[$];
  tmk_right_res_t rights[$];
  int pre[];
  int expect_disp[];
  int expect_conf[];
  int expect_invalid;

  // Memory model
  byte unsigned memory[int unsigned];
  int unsigned writes[int unsigned];
  tmk_axi_aw_t aw_queue[$];
  tmk_axi_w_t w_queue[$];
  int b_delay[$];
  int beat_in_burst;
  int aw_count;
  int b_count;
  int done_count;
  int invalid_count;
  int burst_count;
  int error_events;
  int unsigned last_addr[2];
  int errors;
  longint cycle = 0;
  int ready_percent;
  int aw_force = 0;
  int b_error_at;

  // AWREADY rule: 0 independent of W, 1 once the burst's WVALID was seen,
  // 2 once the burst's last W beat was taken. The counts change only on
  // nonblocking updates, so AWREADY never moves inside a clock edge.
  int aw_wait = 0;
  logic aw_ready_random;
  int aw_taken;
  int w_bursts_ended;
  bit w_burst_open;

  int left_sent;
  int right_sent;

  // Left results without a candidate that leave the check, read from the check itself
  int released_at_once = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_lr.advance && dut.u_lr.no_candidate)
      released_at_once <= released_at_once + 1;
  end

  bit driving = 1'b0;
  int in_percent;

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Behavioural model of the output rule and the median. The window runs
  // from the offset o to o + ndisp - 1, left pixels x < o have no candidate,
  // and right pixels W - o to W - 1 come as invalid results with any value.
  task automatic build_frame();
    int d1[];
    int dr[];
    bit inv_right[];
    int top;
    lefts.delete();
    rights.delete();
    d1 = new[width * height];
    dr = new[width * height];
    inv_right = new[width * height];
    pre = new[width * height];
    expect_disp = new[width * height];
    expect_conf = new[width * height];
    top = offset + ndisp - 1;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int i;
        i = y * width + x;
        if (x <= width - 1 - offset) begin
          dr[i] = $urandom_range(min2(top, width - 1 - x), offset);
          inv_right[i] = $urandom_range(19, 0) == 0;
        end else begin
          dr[i] = $urandom_range(SearchRange - 1, 0);
          inv_right[i] = 1'b1;
        end
      end
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int i;
        i = y * width + x;
        if (x < offset) begin
          d1[i] = $urandom_range(SearchRange - 1, 0);
        end else if ($urandom_range(3, 0) != 0) begin
          // Mostly consistent with the right view, so the check passes and fails
          int want;
          int partner;
          want = $urandom_range(min2(top, x), offset);
          partner = x - want;
          d1[i] = want;
          dr[y*width+partner] =
              max2(offset, min2(min2(top, width - 1 - partner), want + $urandom_range(4, 0) - 2));
        end else begin
          d1[i] = $urandom_range(min2(top, x), offset);
        end
      end
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        tmk_left_res_t res;
        int i;
        int disp;
        int dmax;
        bit invalid;
        int partner;
        i = y * width + x;
        res = '0;
        res.conf = ConfWidth'($urandom_range(255, 0));
        if (x < offset) begin
          // No candidate: the selection marks it invalid, mostly with confidence 0
          disp = $urandom_range(65535, 0);
          res.invalid = $urandom_range(7, 0) != 0;
          if ($urandom_range(1, 0) == 0) res.conf = '0;
          invalid = 1'b1;
        end else begin
          // Refinement moves the code only strictly inside the window
          dmax = min2(top, x);
          disp = 16 * d1[i];
          if (d1[i] > offset && d1[i] < dmax) disp = disp + $urandom_range(16, 0) - 8;
          res.invalid = $urandom_range(9, 0) == 0;
          partner = y * width + x - d1[i];
          invalid = res.invalid || inv_right[partner] ||
              (lr_enable && (d1[i] - dr[partner] > threshold || dr[partner] - d1[i] > threshold));
        end
        res.disp = OutDispWidth'(disp);
        res.d1 = FullDispWidth'(d1[i]);
        res.x = coord_t'(x);
        res.y = coord_t'(y);
        res.frame_last = (x == width - 1) && (y == height - 1);
        lefts.push_back(res);
        pre[i] = invalid ? -1 : disp;
        expect_conf[i] = invalid ? 0 : int'(res.conf);
      end
      for (int xr = 0; xr < width; xr++) begin
        tmk_right_res_t res;
        res = '0;
        res.disp = FullDispWidth'(dr[y*width+xr]);
        res.inv_right = inv_right[y*width+xr];
        res.x = coord_t'(xr);
        res.y = coord_t'(y);
        res.frame_last = (xr == width - 1) && (y == height - 1);
        rights.push_back(res);
      end
    end
    expect_invalid = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int i;
        int values[$];
        i = y * width + x;
        if (pre[i] < 0) begin
          expect_disp[i] = 32'h0000_FFFF;
          expect_invalid++;
        end else if (!median_enable) begin
          expect_disp[i] = pre[i];
        end else begin
          for (int dy = -1; dy <= 1; dy++) begin
            for (int dx = -1; dx <= 1; dx++) begin
              if (x + dx >= 0 && x + dx < width && y + dy >= 0 && y + dy < height &&
                  pre[(y+dy)*width+x+dx] >= 0) begin
                values.push_back(pre[(y+dy)*width+x+dx]);
              end
            end
          end
          values.sort();
          expect_disp[i] = values[(values.size()-1)>>1];
        end
      end
    end
  endtask

  // Stream drivers
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (frame_start || frame_abort || !driving) begin
      left_sent   <= 0;
      right_sent  <= 0;
      left_valid  <= 1'b0;
      right_valid <= 1'b0;
    end else begin
      if (!left_valid || left_ready) begin
        int next;
        next = left_sent + int'(left_valid && left_ready);
        left_sent <= next;
        if (next < lefts.size() && $urandom_range(99, 0) < in_percent) begin
          left_valid <= 1'b1;
          left <= lefts[next];
        end else begin
          left_valid <= 1'b0;
        end
      end
      if (!right_valid || right_ready) begin
        int next;
        next = right_sent + int'(right_valid && right_ready);
        right_sent <= next;
        if (next < rights.size() && $urandom_range(99, 0) < in_percent) begin
          right_valid <= 1'b1;
          right <= rights[next];
        end else begin
          right_valid <= 1'b0;
        end
      end
    end
  end

  // AXI write memory
  always_comb begin
    case (aw_wait)
      1: aw_ready = aw_ready_random && aw_taken < w_bursts_ended + int'(w_burst_open || w_valid);
      2: aw_ready = aw_ready_random && aw_taken < w_bursts_ended;
      default: aw_ready = aw_ready_random;
    endcase
  end

  always @(posedge clk) begin
    aw_ready_random <= (aw_force == 0) ? $urandom_range(99, 0) < ready_percent : aw_force == 2;
    w_ready <= $urandom_range(99, 0) < ready_percent;
    if (frame_start) begin
      burst_count   <= 0;
      invalid_count <= 0;
      error_events  <= 0;
    end else begin
      if (burst) burst_count <= burst_count + 1;
      if (invalid_pixel) invalid_count <= invalid_count + 1;
      if (err.wr_slverr || err.wr_decerr) error_events <= error_events + 1;
    end
    if (frame_done) done_count <= done_count + 1;

    if (aw_valid && aw_ready) begin
      int plane;
      aw_queue.push_back(aw);
      aw_count <= aw_count + 1;
      aw_taken <= aw_taken + 1;
      if (aw.id != 0 || aw.size != AxiSize16 || aw.burst != AxiBurstIncr ||
          aw.cache != AxiCacheModifiable || aw.lock || aw.prot != 0 || aw.qos != 0 ||
          aw.region != 0 || aw.len > 15 || aw.addr[3:0] != 0) begin
        $error("bad AW %p", aw);
        errors++;
      end
      if (int'(aw.addr & 32'hFFF) + (int'(aw.len) + 1) * 16 > 4096) begin
        $error("AW crosses 4 KB: %p", aw);
        errors++;
      end
      plane = (aw.addr >= conf_base && aw.addr - conf_base < conf_stride * height) ? 1 : 0;
      if (aw.addr < last_addr[plane]) begin
        $error("AW address falls in plane %0d: 0x%08x after 0x%08x", plane, aw.addr,
               last_addr[plane]);
        errors++;
      end
      last_addr[plane] = aw.addr;
    end

    if (w_valid && w_ready) begin
      if (w.strb != '1) begin
        $error("W strobes not all set");
        errors++;
      end
      w_queue.push_back(w);
      if (w.last) begin
        w_bursts_ended <= w_bursts_ended + 1;
        w_burst_open   <= 1'b0;
      end else begin
        w_burst_open <= 1'b1;
      end
    end else if (w_valid) begin
      w_burst_open <= 1'b1;
    end

    // W beats may arrive before their AW, so they are written once both are here
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      tmk_axi_aw_t head;
      tmk_axi_w_t  data_beat;
      head = aw_queue[0];
      data_beat = w_queue.pop_front();
      if (data_beat.last != (beat_in_burst == int'(head.len))) begin
        $error("W last at beat %0d of len %0d", beat_in_burst, head.len);
        errors++;
      end
      for (int k = 0; k < 16; k++) begin
        int unsigned address;
        address = head.addr + 16 * beat_in_burst + k;
        memory[address] = data_beat.data[8*k+:8];
        writes[address] = writes.exists(address) ? writes[address] + 1 : 1;
      end
      if (data_beat.last) begin
        void'(aw_queue.pop_front());
        b_delay.push_back(int'(cycle) + $urandom_range(30, 1));
        beat_in_burst = 0;
      end else begin
        beat_in_burst++;
      end
    end

    if (b_valid && b_ready) begin
      void'(b_delay.pop_front());
      b_count <= b_count + 1;
    end
    if (b_delay.size() != 0 && b_delay[0] <= int'(cycle) && !(b_valid && !b_ready)) begin
      b_valid <= 1'b1;
      b.id <= '0;
      b.resp <= (b_count + int'(b_valid && b_ready) == b_error_at) ? AxiRespSlvErr : AxiRespOkay;
    end else if (b_valid && b_ready) begin
      b_valid <= 1'b0;
    end

    // The port is reset with the block, so transactions in flight are dropped
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_delay.delete();
      b_valid <= 1'b0;
      beat_in_burst = 0;
      aw_taken <= 0;
      w_bursts_ended <= 0;
      w_burst_open <= 1'b0;
    end
  end

  function automatic tmk_frame_cfg_t frame_cfg();
    tmk_frame_cfg_t value;
    value = '0;
    value.width = coord_t'(width);
    value.height = coord_t'(height);
    value.ndisp = (DispWidth + 1)'(ndisp);
    value.disp_base = disp_base;
    value.disp_stride = disp_stride;
    value.conf_base = conf_base;
    value.conf_stride = conf_stride;
    value.lr_enable = lr_enable;
    value.lr_threshold = DispWidth'(threshold);
    value.search_offset = SearchOffsetWidth'(offset);
    value.median_enable = median_enable;
    value.refine_enable = 1'b1;
    return value;
  endfunction

  task automatic setup(int w_px, int h_px, int d, bit lr, int thr, bit median, int ready, int inp,
                       int off = 0);
    width  = w_px;
    height = h_px;
    ndisp  = d;
    offset = off;
    if (off + d > SearchRange) $fatal(1, "tb_post: offset %0d with %0d levels", off, d);
    lr_enable = lr;
    threshold = thr;
    median_enable = median;
    ready_percent = ready;
    in_percent = inp;
    // Bases near 4 KB boundaries, strides with padding
    disp_base = 32'h0001_0000 + 64 * $urandom_range(63, 0);
    disp_stride = 2 * w_px + 64 * $urandom_range(3, 0);
    conf_base = 32'h0010_0000 + 64 * $urandom_range(63, 0);
    conf_stride = w_px + 64 * $urandom_range(3, 0);
    conf_stride = (conf_stride + 63) / 64 * 64;
    disp_stride = (disp_stride + 63) / 64 * 64;
    memory.delete();
    writes.delete();
    last_addr[0] = 0;
    last_addr[1] = 0;
    build_frame();
  endtask

  task automatic start_frame();
    @(posedge clk);
    cfg <= frame_cfg();
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    driving <= 1'b1;
  endtask

  task automatic check_memory(string name);
    int bad;
    int count;
    bad   = 0;
    count = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int unsigned address;
        int got;
        address = disp_base + y * disp_stride + 2 * x;
        if (!writes.exists(
                address
            ) || writes[address] != 1 || !writes.exists(
                address + 1
            ) || writes[address+1] != 1) begin
          bad++;
        end else begin
          got = int'({memory[address+1], memory[address]});
          if (got != expect_disp[y*width+x]) begin
            if (bad < 10) begin
              $error("MISMATCH %s: disparity (%0d, %0d) got 0x%04x want 0x%04x", name, x, y, got,
                     expect_disp[y*width+x]);
            end
            bad++;
          end
        end
        address = conf_base + y * conf_stride + x;
        if (!writes.exists(address) || writes[address] != 1) begin
          bad++;
        end else if (int'(memory[address]) != expect_conf[y*width+x]) begin
          if (bad < 10) begin
            $error("MISMATCH %s: confidence (%0d, %0d) got %0d want %0d", name, x, y,
                   memory[address], expect_conf[y*width+x]);
          end
          bad++;
        end
        count += 3;
      end
    end
    if (writes.size() != count) begin
      $error("%s: %0d bytes written, expected %0d", name, writes.size(), count);
      bad++;
    end
    if (bad != 0) begin
      $error("%s: %0d bad bytes", name, bad);
      errors++;
    end
  endtask

  task automatic run_frame(string name, int w_px, int h_px, int d, bit lr, int thr, bit median,
                           int ready, int inp, int off = 0);
    longint start_cycle;
    int done_before;
    int aw_before;
    int at_once_before;
    setup(w_px, h_px, d, lr, thr, median, ready, inp, off);
    at_once_before = released_at_once;
    b_error_at = -1;
    done_before = done_count;
    aw_before = aw_count;
    start_frame();
    start_cycle = cycle;
    while (done_count == done_before) begin
      @(posedge clk);
      if (cycle - start_cycle > longint'(WatchdogCycles)) begin
        $error("WATCHDOG %s, %0d of %0d left and %0d of %0d right sent", name, left_sent,
               lefts.size(), right_sent, rights.size());
        $fatal(1, "tb_post: FAIL");
      end
    end
    driving <= 1'b0;
    repeat (50) @(posedge clk);
    check_memory(name);
    if (done_count != done_before + 1) begin
      $error("%s: frame_done pulsed %0d times", name, done_count - done_before);
      errors++;
    end
    if (!idle || aw_queue.size() != 0 || w_queue.size() != 0 || b_delay.size() != 0) begin
      $error("%s: not idle after frame_done", name);
      errors++;
    end
    if (burst_count != aw_count - aw_before) begin
      $error("%s: %0d burst pulses for %0d AWs", name, burst_count, aw_count - aw_before);
      errors++;
    end
    if (invalid_count != expect_invalid) begin
      $error("%s: %0d invalid pulses, expected %0d", name, invalid_count, expect_invalid);
      errors++;
    end
    // Every left pixel x < o passes the check through the release at once
    if (released_at_once - at_once_before != height * min2(off, w_px)) begin
      $error("%s: %0d left results released at once, expected %0d", name,
             released_at_once - at_once_before, height * min2(off, w_px));
      errors++;
    end
    $display("%s: %0dx%0d, offset %0d, %0d levels, %0d bursts, %0d invalid, %0d cycles", name,
             w_px, h_px, off, d, aw_count - aw_before, expect_invalid, cycle - start_cycle);
  endtask

  // Abort in mid-frame: every raised or issued burst completes, nothing new starts
  task automatic run_abort(string name, int after, int off = 0);
    longint start_cycle;
    int done_before;
    setup(160, 8, 64, 1'b1, 1, 1'b1, (after % 3 == 0) ? 60 : 8, 90, off);
    b_error_at  = -1;
    done_before = done_count;
    start_frame();
    repeat (after) @(posedge clk);
    frame_abort <= 1'b1;
    driving <= 1'b0;
    @(posedge clk);
    start_cycle = cycle;
    while (!(idle && aw_queue.size() == 0 && w_queue.size() == 0 && b_delay.size() == 0 &&
             !b_valid)) begin
      bit was_valid;
      was_valid = aw_valid;
      @(posedge clk);
      if (aw_valid && !was_valid) begin
        $error("%s: new AW during the abort", name);
        errors++;
      end
      if (cycle - start_cycle > 10000) begin
        $error("WATCHDOG %s: no idle after abort", name);
        $fatal(1, "tb_post: FAIL");
      end
    end
    repeat (20) @(posedge clk);
    frame_abort <= 1'b0;
    if (done_count != done_before) begin
      $error("%s: frame_done in an aborted frame", name);
      errors++;
    end
    if (after < 3200) begin
      $display("%s: idle %0d cycles after the abort, %0d bytes written", name, cycle - start_cycle,
               writes.size());
    end
  endtask

  // Abort in the cycle an AW handshake frees the channel while more bursts wait
  task automatic run_abort_handshake(string name);
    longint start_cycle;
    setup(160, 16, 64, 1'b1, 1, 1'b1, 100, 100);
    b_error_at = -1;
    aw_force <= 1;
    start_frame();
    repeat (1500) @(posedge clk);
    if (!aw_valid) begin
      $error("%s: no AW waiting before the abort", name);
      errors++;
    end
    aw_force <= 2;
    @(posedge clk);
    aw_force <= 1;
    @(posedge clk);
    frame_abort <= 1'b1;
    driving <= 1'b0;
    aw_force <= 0;
    @(posedge clk);
    start_cycle = cycle;
    while (!(idle && aw_queue.size() == 0 && w_queue.size() == 0 && b_delay.size() == 0 &&
             !b_valid)) begin
      @(posedge clk);
      if (aw_valid) begin
        $error("%s: AW raised during the abort", name);
        errors++;
      end
      if (cycle - start_cycle > 10000) begin
        $error("WATCHDOG %s: no idle after abort", name);
        $fatal(1, "tb_post: FAIL");
      end
    end
    repeat (20) @(posedge clk);
    frame_abort <= 1'b0;
    $display("%s: idle %0d cycles after the abort", name, cycle - start_cycle);
  endtask

  // Reset in mid-frame with bursts in flight, then a clean frame
  task automatic run_reset(string name, int after, int off = 0);
    setup(160, 16, 64, 1'b1, 1, 1'b1, 50, 90, off);
    b_error_at = -1;
    start_frame();
    repeat (after) @(posedge clk);
    rst_n   <= 1'b0;
    driving <= 1'b0;
    repeat (6) begin
      @(posedge clk);
      if (aw_valid || w_valid || b_ready) begin
        $error("%s: AXI port active in reset", name);
        errors++;
      end
    end
    rst_n <= 1'b1;
    $display("%s: reset after %0d cycles, %0d bytes written", name, after, writes.size());
  endtask

  // A write error is reported as an event and the frame still completes
  task automatic run_error(string name);
    longint start_cycle;
    int done_before;
    setup(64, 16, 32, 1'b0, 0, 1'b0, 80, 100);
    b_error_at  = b_count + 3;
    done_before = done_count;
    start_frame();
    start_cycle = cycle;
    while (done_count == done_before && cycle - start_cycle < 100000) @(posedge clk);
    driving <= 1'b0;
    repeat (10) @(posedge clk);
    if (error_events != 1) begin
      $error("%s: %0d write error events, expected 1", name, error_events);
      errors++;
    end
    b_error_at = -1;
    $display("%s: %0d error events", name, error_events);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cfg = '0;
    frame_start = 1'b0;
    frame_abort = 1'b0;
    left_valid = 1'b0;
    right_valid = 1'b0;
    b_valid = 1'b0;
    b = '0;
    aw_ready_random = 1'b0;
    w_ready = 1'b0;
    errors = 0;
    aw_count = 0;
    b_count = 0;
    done_count = 0;
    beat_in_burst = 0;
    ready_percent = 100;
    in_percent = 100;
    b_error_at = -1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    run_frame("fast_memory", 160, 16, 128, 1'b1, 1, 1'b1, 100, 100);
    run_frame("slow_memory", 96, 16, 64, 1'b1, 0, 1'b1, 30, 70);
    run_frame("median_off", 64, 16, 32, 1'b1, 3, 1'b0, 60, 50);
    run_frame("lr_off", 48, 16, 16, 1'b0, 0, 1'b1, 70, 80);
    run_frame("narrow", 16, 16, 128, 1'b1, 2, 1'b1, 50, 100);
    run_frame("wide", 1280, 16, 128, 1'b1, 1, 1'b1, 90, 100);
    run_abort("abort_early", 200);
    run_abort("abort_late", 3000);
    // Slow memory keeps bursts waiting, so some aborts land next to a burst that is ready
    for (int k = 0; k < 40; k++) run_abort($sformatf("abort_%0d", k), 300 + 71 * k);
    run_abort_handshake("abort_at_handshake");
    run_reset("reset_mid_frame", 2500);
    run_frame("after_reset", 96, 16, 96, 1'b1, 2, 1'b1, 70, 90);
    run_frame("after_abort", 80, 16, 48, 1'b1, 1, 1'b1, 60, 90);
    run_error("write_error");

    // Subordinates that wait for the burst's W beats before AWREADY
    aw_wait = 1;
    run_frame("aw_after_wvalid", 160, 16, 64, 1'b1, 1, 1'b1, 70, 90);
    for (int k = 0; k < 6; k++) run_abort($sformatf("abort_aw_after_wvalid_%0d", k), 300 + 213 * k);
    aw_wait = 2;
    run_frame("aw_after_wlast", 96, 16, 64, 1'b1, 2, 1'b1, 60, 90);
    run_frame("aw_after_wlast_fast", 160, 16, 128, 1'b1, 1, 1'b1, 100, 100);
    for (int k = 0; k < 6; k++) run_abort($sformatf("abort_aw_after_wlast_%0d", k), 300 + 213 * k);
    aw_wait = 0;
    run_frame("aw_independent_again", 64, 16, 32, 1'b0, 0, 1'b1, 50, 80);

    // Search offset: whole disparities o to o + ndisp - 1, up to 255
    run_frame("offset_1", 160, 16, 128, 1'b1, 1, 1'b1, 80, 100, 1);
    run_frame("offset_16_wide", 1280, 16, 128, 1'b1, 1, 1'b1, 90, 100, 16);
    run_frame("offset_16_rows", 48, 96, 32, 1'b1, 2, 1'b1, 60, 80, 16);
    run_frame("offset_128", 320, 16, 128, 1'b1, 1, 1'b1, 70, 90, 128);
    run_frame("offset_128_median_off", 160, 16, 128, 1'b1, 3, 1'b0, 50, 60, 128);
    run_frame("offset_160", 320, 16, 64, 1'b1, 1, 1'b1, 40, 70, 160);
    run_frame("offset_240", 256, 16, 16, 1'b1, 0, 1'b1, 60, 90, 240);
    run_frame("offset_240_wide", 1280, 8, 16, 1'b1, 2, 1'b1, 100, 100, 240);
    run_frame("offset_239_lr_off", 400, 16, 16, 1'b0, 0, 1'b1, 30, 70, 239);
    run_frame("offset_200_slow", 224, 24, 32, 1'b1, 1, 1'b1, 20, 50, 200);
    // Frames whose every pixel has no candidate
    run_frame("width_at_offset", 64, 16, 64, 1'b1, 1, 1'b1, 70, 90, 64);
    run_frame("width_below_offset", 16, 48, 16, 1'b1, 1, 1'b1, 50, 100, 240);
    run_frame("width_240_offset_240", 240, 16, 16, 1'b1, 1, 1'b0, 80, 90, 240);
    run_frame("width_128_offset_200", 128, 24, 32, 1'b0, 0, 1'b1, 100, 100, 200);
    for (int k = 0; k < 8; k++) run_abort($sformatf("abort_offset_96_%0d", k), 300 + 389 * k, 96);
    for (int k = 0; k < 4; k++) run_abort($sformatf("abort_offset_160_%0d", k), 250 + 601 * k, 160);
    run_reset("reset_offset_mid_frame", 1800, 64);
    run_frame("after_offset_reset", 160, 16, 64, 1'b1, 1, 1'b1, 70, 90, 64);
    run_frame("offset_0_again", 160, 16, 128, 1'b1, 1, 1'b1, 60, 80);

    if (errors != 0) begin
      $display("tb_post: FAIL, %0d errors", errors);
      $fatal(1, "tb_post: FAIL");
    end
    $display("tb_post: PASS");
    $finish;
  end

endmodule
