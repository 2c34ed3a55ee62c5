// tmk_mesh unit testbench with a node-row memory responder and a reference of the sample positions
module tb_mesh;
  import tmk_pkg::*;

  localparam int MaxNodeColumns = TmkDefaultCfg.MaxWidth / 16 + 1;
  localparam int MaxNodeRows = TmkDefaultCfg.MaxHeight / 16 + 1;
  localparam int FrameCycleLimit = 400000;
  localparam int IntMax = 32'h7fffffff;
  localparam int IntMin = 32'h80000000;

  // Mesh kinds
  typedef enum int {
    MeshIdentity,
    MeshPerturbed,
    MeshRowsMoved,
    MeshFarOutside,
    MeshExtreme
  } mesh_kind_e;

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
  tmk_rd_req_t    rd_req;
  logic           rd_req_valid;
  logic           rd_req_ready;
  tmk_rd_beat_t   rd_beat;
  logic           rd_beat_valid;
  tmk_sample_t    sample_left;
  logic           sample_left_valid;
  logic           sample_left_ready;
  tmk_sample_t    sample_right;
  logic           sample_right_valid;
  logic           sample_right_ready;

  tmk_mesh #(
      .Cfg(TmkDefaultCfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .frame_start_i       (frame_start),
      .frame_abort_i       (frame_abort),
      .rd_req_o            (rd_req),
      .rd_req_valid_o      (rd_req_valid),
      .rd_req_ready_i      (rd_req_ready),
      .rd_beat_i           (rd_beat),
      .rd_beat_valid_i     (rd_beat_valid),
      .sample_left_o       (sample_left),
      .sample_left_valid_o (sample_left_valid),
      .sample_left_ready_i (sample_left_ready),
      .sample_right_o      (sample_right),
      .sample_right_valid_o(sample_right_valid),
      .sample_right_ready_i(sample_right_ready)
  );

  // Errors
  int errors = 0;

  function automatic void mismatch(input string text);
    errors++;
    $display("MISMATCH at cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many mismatches");
  endfunction

  // Memory in 16-byte words, unwritten words read a pattern of their address
  logic [127:0] memory[int unsigned];

  function automatic logic [127:0] read_word(input int unsigned addr);
    int unsigned key = addr >> 4;
    if (memory.exists(key)) return memory[key];
    return {4{addr ^ 32'h5a5a_0f0f}};
  endfunction

  // Reference mesh, node (n, m) of camera c
  int node_x[2][MaxNodeRows][MaxNodeColumns];
  int node_y[2][MaxNodeRows][MaxNodeColumns];

  function automatic void store_node(input int unsigned addr, input int x, input int y);
    int unsigned key = addr >> 4;
    logic [127:0] word = memory.exists(key) ? memory[key] : 128'(0);
    if (addr[3]) word[127:64] = {y, x};
    else word[63:0] = {y, x};
    memory[key] = word;
  endfunction

  // Mesh values come from their own generator, so that a mesh depends only
  // on the seed and never on the timing of the design
  longint unsigned mesh_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int random_int();
    mesh_state ^= mesh_state << 13;
    mesh_state ^= mesh_state >> 7;
    mesh_state ^= mesh_state << 17;
    return int'(mesh_state[47:16]);
  endfunction

  function automatic int random_range(input int low, input int high);
    longint unsigned span = longint'(high) - longint'(low) + 1;
    return low + int'(longint'({32'b0, random_int()}) % span);
  endfunction

  function automatic int extreme_value();
    case (random_range(
        0, 5
    ))
      0: return IntMax;
      1: return IntMin;
      2: return IntMax - random_range(0, 4095);
      3: return IntMin + random_range(0, 4095);
      default: return random_int();
    endcase
  endfunction

  function automatic void make_mesh(input int camera, input mesh_kind_e kind, input int width,
                                    input int height, input int unsigned base,
                                    input int unsigned stride);
    int columns = width / 16 + 1;
    int rows = height / 16 + 1;
    int shift_y = random_range(-2560, 2560);
    for (int m = 0; m < rows; m++) begin
      for (int n = 0; n < columns; n++) begin
        int x = 1024 * n;
        int y = 1024 * m;
        case (kind)
          MeshIdentity: ;
          MeshPerturbed: begin
            x += random_range(-3000, 3000);
            y += random_range(-3000, 3000);
          end
          MeshRowsMoved: begin
            x += random_range(-200, 200);
            y += shift_y + random_range(-200, 200);
          end
          MeshFarOutside: begin
            x = x * 37 - 500000 + random_range(-100000, 100000);
            y = y * 29 + 300000 + random_range(-100000, 100000);
          end
          MeshExtreme: begin
            x = extreme_value();
            y = extreme_value();
          end
          default: ;
        endcase
        node_x[camera][m][n] = x;
        node_y[camera][m][n] = y;
        store_node(base + m * stride + 8 * n, x, y);
      end
      // The bytes read beyond the last node of a row
      store_node(base + m * stride + 8 * columns, random_int(), random_int());
    end
  endfunction

  // Reference positions, exact in 64 bits
  function automatic longint position(input int camera, input int coordinate, input int x,
                                      input int y);
    int n = x >> 4;
    int m = y >> 4;
    longint fx = longint'(x & 15);
    longint fy = longint'(y & 15);
    longint a, b, c, e, sum;
    if (coordinate == 0) begin
      a = node_x[camera][m][n];
      b = node_x[camera][m][n+1];
      c = node_x[camera][m+1][n];
      e = node_x[camera][m+1][n+1];
    end else begin
      a = node_y[camera][m][n];
      b = node_y[camera][m][n+1];
      c = node_y[camera][m+1][n];
      e = node_y[camera][m+1][n+1];
    end
    sum = (16 - fx) * (16 - fy) * a + fx * (16 - fy) * b + (16 - fx) * fy * c + fx * fy * e;
    return (sum + 128) >>> 8;
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic tmk_sample_t reference_sample(
      input longint px, input longint py, input bit chroma, input int width, input int height);
    tmk_sample_t s;
    longint qx = chroma ? (px >>> 1) : px;
    longint qy = chroma ? (py >>> 1) : py;
    longint last_x = chroma ? width / 2 - 1 : width - 1;
    longint last_y = chroma ? height / 2 - 1 : height - 1;
    longint ix = qx >>> 6;
    longint iy = qy >>> 6;
    s.chroma = chroma;
    s.x0 = coord_t'(clamp(ix, 0, last_x));
    s.x1 = coord_t'(clamp(ix + 1, 0, last_x));
    s.y0 = coord_t'(clamp(iy, 0, last_y));
    s.y1 = coord_t'(clamp(iy + 1, 0, last_y));
    s.frac_x = 6'(qx & 63);
    s.frac_y = 6'(qy & 63);
    s.outside = (px < 0) || (px > 64 * longint'(width - 1)) || (py < 0) ||
        (py > 64 * longint'(height - 1));
    return s;
  endfunction

  // Expected samples
  tmk_sample_t expected_left[$];
  tmk_sample_t expected_right[$];
  int outside_count;

  function automatic void build_expected(input int width, input int height);
    outside_count = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        longint px, py;
        tmk_sample_t s;
        px = position(0, 0, x, y);
        py = position(0, 1, x, y);
        s  = reference_sample(px, py, 1'b0, width, height);
        expected_left.push_back(s);
        outside_count += int'(s.outside);
        expected_left.push_back(reference_sample(px, py, 1'b1, width, height));
        px = position(1, 0, x, y);
        py = position(1, 1, x, y);
        expected_right.push_back(reference_sample(px, py, 1'b0, width, height));
      end
    end
  endfunction

  // Sample sinks with random ready
  int ready_percent = 100;
  bit check_data = 1'b1;
  int left_received;
  int right_received;
  longint first_sample_cycle;
  longint last_sample_cycle;

  function automatic string sample_text(input tmk_sample_t s);
    return $sformatf(
        "chroma %0d x %0d/%0d y %0d/%0d frac %0d,%0d outside %0d",
        s.chroma,
        s.x0,
        s.x1,
        s.y0,
        s.y1,
        s.frac_x,
        s.frac_y,
        s.outside
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n && sample_left_valid && sample_left_ready) begin
      if (left_received == 0 && right_received == 0) first_sample_cycle = cycle;
      last_sample_cycle = cycle;
      if (expected_left.size() == 0) begin
        mismatch({"unexpected left sample ", sample_text(sample_left)});
      end else begin
        tmk_sample_t e;
        e = expected_left.pop_front();
        if (check_data && sample_left !== e) begin
          mismatch($sformatf(
                   "left sample %0d: got %s, expected %s",
                   left_received,
                   sample_text(
                       sample_left
                   ),
                   sample_text(
                       e
                   )
                   ));
        end
      end
      left_received++;
    end
    if (rst_n && sample_right_valid && sample_right_ready) begin
      if (left_received == 0 && right_received == 0) first_sample_cycle = cycle;
      last_sample_cycle = cycle;
      if (expected_right.size() == 0) begin
        mismatch({"unexpected right sample ", sample_text(sample_right)});
      end else begin
        tmk_sample_t e;
        e = expected_right.pop_front();
        if (check_data && sample_right !== e) begin
          mismatch($sformatf(
                   "right sample %0d: got %s, expected %s",
                   right_received,
                   sample_text(
                       sample_right
                   ),
                   sample_text(
                       e
                   )
                   ));
        end
      end
      right_received++;
    end
    sample_left_ready  <= ($urandom_range(0, 99) < ready_percent);
    sample_right_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // Read responder: random acceptance and latency, beats of different bursts interleave
  typedef struct {
    int unsigned addr;
    int          beats;
    logic [7:0]  tag;
    int          next;
    longint      due;
  } burst_t;

  burst_t bursts[$];
  int latency_min = 4;
  int latency_max = 100;
  int accept_percent = 75;
  int error_beat = -1;
  int beats_sent;
  int requests;
  int row_beats_requested[2][MaxNodeRows + 1];
  int unsigned mesh_base[2];
  int unsigned mesh_stride[2];
  int frame_width;
  int frame_height;

  function automatic int node_row_beats(input int width);
    return (width / 2 + 8 + 15) / 16;
  endfunction

  function automatic void check_request(input tmk_rd_req_t req);
    int camera = int'(req.tag[7]);
    int beats = int'(req.len) + 1;
    longint offset = longint'(req.addr) - longint'(mesh_base[camera]);
    longint row = offset / longint'(mesh_stride[camera]);
    longint row_offset = offset - row * longint'(mesh_stride[camera]);
    if (req.addr[3:0] != 4'b0) mismatch($sformatf("request address %h not aligned", req.addr));
    if ((req.addr & 32'hfff) + beats * 16 > 4096)
      mismatch($sformatf("request %h of %0d beats crosses 4 KB", req.addr, beats));
    if (offset < 0 || row > frame_height / 16) begin
      mismatch($sformatf("request %h outside the node rows of camera %0d", req.addr, camera));
      return;
    end
    if (row_offset + beats * 16 > node_row_beats(frame_width) * 16)
      mismatch($sformatf("request %h of %0d beats beyond node row %0d", req.addr, beats, row));
    row_beats_requested[camera][row] += beats;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_beat_valid <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        burst_t b;
        check_request(rd_req);
        b.addr  = rd_req.addr;
        b.beats = int'(rd_req.len) + 1;
        b.tag   = rd_req.tag;
        b.next  = 0;
        b.due   = cycle + longint'($urandom_range(latency_min, latency_max));
        bursts.push_back(b);
        requests++;
      end

      rd_req_ready  <= ($urandom_range(0, 99) < accept_percent);

      // One beat per cycle from a random due burst
      rd_beat_valid <= 1'b0;
      if (bursts.size() > 0) begin
        int pick;
        pick = int'($urandom_range(0, bursts.size() - 1));
        if (bursts[pick].due <= cycle) begin
          rd_beat.data  <= read_word(bursts[pick].addr + 16 * bursts[pick].next);
          rd_beat.tag   <= bursts[pick].tag;
          rd_beat.beat  <= 4'(bursts[pick].next);
          rd_beat.last  <= (bursts[pick].next == bursts[pick].beats - 1);
          rd_beat.err   <= (beats_sent == error_beat);
          rd_beat_valid <= 1'b1;
          beats_sent++;
          bursts[pick].next++;
          if (bursts[pick].next == bursts[pick].beats) bursts.delete(pick);
        end
      end
    end
  end

  // Frame control
  task automatic configure(input int width, input int height, input int unsigned base_left,
                           input int unsigned base_right, input int unsigned stride);
    tmk_frame_cfg_t c = cfg;
    c.width         = coord_t'(width);
    c.height        = coord_t'(height);
    c.mesh_l_base   = base_left;
    c.mesh_l_stride = stride;
    c.mesh_r_base   = base_right;
    c.mesh_r_stride = stride + 64;
    mesh_base[0]    = base_left;
    mesh_stride[0]  = stride;
    mesh_base[1]    = base_right;
    mesh_stride[1]  = stride + 64;
    frame_width     = width;
    frame_height    = height;
    // The shadow changes at the edge that raises the start pulse
    @(posedge clk);
    cfg         <= c;
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
  endtask

  task automatic prepare(input int width, input int height, input mesh_kind_e kind_left,
                         input mesh_kind_e kind_right, input int unsigned base_left,
                         input int unsigned base_right, input int unsigned stride);
    memory.delete();
    make_mesh(0, kind_left, width, height, base_left, stride);
    make_mesh(1, kind_right, width, height, base_right, stride + 64);
    expected_left.delete();
    expected_right.delete();
    build_expected(width, height);
    left_received = 0;
    right_received = 0;
    requests = 0;
    foreach (row_beats_requested[c, r]) row_beats_requested[c][r] = 0;
  endtask

  task automatic run_frame(input string name, input int width, input int height,
                           input mesh_kind_e kind_left, input mesh_kind_e kind_right,
                           input int unsigned base_left, input int unsigned base_right,
                           input int unsigned stride, input real min_rate);
    longint start;
    int total;
    real rate;
    prepare(width, height, kind_left, kind_right, base_left, base_right, stride);
    total = expected_left.size() + expected_right.size();
    configure(width, height, base_left, base_right, stride);
    start = cycle;
    while (expected_left.size() != 0 || expected_right.size() != 0 || bursts.size() != 0) begin
      @(posedge clk);
      if (cycle - start > FrameCycleLimit) begin
        $display("WATCHDOG %s: %0d left and %0d right samples missing after %0d cycles", name,
                 expected_left.size(), expected_right.size(), cycle - start);
        $fatal(1, "watchdog");
      end
    end

    // Nothing more may come
    repeat (200) @(posedge clk);
    if (bursts.size() != 0 || rd_req_valid) mismatch({name, ": requests after the last sample"});
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r <= MaxNodeRows; r++) begin
        int want = (r <= height / 16) ? node_row_beats(width) : 0;
        if (row_beats_requested[c][r] != want) begin
          mismatch($sformatf(
                   "%s: camera %0d node row %0d requested %0d beats, expected %0d",
                   name,
                   c,
                   r,
                   row_beats_requested[c][r],
                   want
                   ));
        end
      end
    end
    rate = real'(total) / real'(last_sample_cycle - first_sample_cycle + 1);
    $display(
        "frame %-14s %4dx%-4d samples %6d, bursts %5d, outside pixels %5d, %.2f samples per cycle",
        name, width, height, total, requests, outside_count, rate);
    if (rate < min_rate) begin
      mismatch($sformatf("%s: %.3f samples per cycle, below %.3f", name, rate, min_rate));
    end
  endtask

  // Frame aborted after some cycles, or a few cycles after an error beat as
  // the register block would do. Samples after the error beat are not checked.
  task automatic abort_frame(input string name, input int width, input int height,
                             input int cycles_before_abort, input int error_at);
    longint start;
    prepare(width, height, MeshPerturbed, MeshRowsMoved, 32'h0001_0000, 32'h0002_0000, 1024);
    error_beat = (error_at < 0) ? -1 : beats_sent + error_at;
    configure(width, height, 32'h0001_0000, 32'h0002_0000, 1024);
    start = cycle;
    if (error_at < 0) begin
      repeat (cycles_before_abort) @(posedge clk);
    end else begin
      while (beats_sent <= error_beat) begin
        @(posedge clk);
        if (cycle - start > FrameCycleLimit) $fatal(1, "WATCHDOG %s: no error beat", name);
      end
      check_data = 1'b0;
      repeat (3) @(posedge clk);
    end
    frame_abort <= 1'b1;

    // Abort stays high until every read has returned
    start = cycle;
    @(posedge clk);
    while (bursts.size() != 0) begin
      @(posedge clk);
      if (cycle - start > FrameCycleLimit) $fatal(1, "WATCHDOG %s: reads never drained", name);
    end
    repeat (5) @(posedge clk);
    if (sample_left_valid || sample_right_valid || rd_req_valid)
      mismatch({name, ": valid output while aborting"});
    frame_abort <= 1'b0;
    error_beat = -1;
    if (error_at < 0) begin
      $display("frame %-14s aborted after %0d cycles, %0d left and %0d right samples received",
               name, cycles_before_abort, left_received, right_received);
    end else begin
      $display("frame %-14s aborted 3 cycles after an error beat, %0d samples received", name,
               left_received + right_received);
    end
    expected_left.delete();
    expected_right.delete();
    repeat (20) @(posedge clk);
    check_data = 1'b1;
  endtask

  // An error beat without an abort must not hang the frame, and its data is not checked
  task automatic error_frame(input string name, input int width, input int height,
                             input int error_at);
    longint start;
    prepare(width, height, MeshIdentity, MeshPerturbed, 32'h0003_0000, 32'h0004_0000, 320);
    error_beat = beats_sent + error_at;
    check_data = 1'b0;
    configure(width, height, 32'h0003_0000, 32'h0004_0000, 320);
    start = cycle;
    while (expected_left.size() != 0 || expected_right.size() != 0 || bursts.size() != 0) begin
      @(posedge clk);
      if (cycle - start > FrameCycleLimit) begin
        $display("WATCHDOG %s: hung after an error beat", name);
        $fatal(1, "watchdog");
      end
    end
    repeat (50) @(posedge clk);
    error_beat = -1;
    check_data = 1'b1;
    $display("frame %-14s completed after an error beat, %0d samples received", name,
             left_received + right_received);
  endtask

  // Sequence
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mesh_state ^= 64'(seed) * 64'h2545_f491_4f6c_dd1d;
    cfg = '0;
    frame_start = 1'b0;
    frame_abort = 1'b0;
    rd_beat = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Full rate sinks and fast memory
    ready_percent = 100;
    run_frame("identity", 64, 48, MeshIdentity, MeshIdentity, 32'h0000_1000, 32'h0000_8000, 64,
              0.375);
    run_frame("smallest", 16, 16, MeshPerturbed, MeshIdentity, 32'h0000_0fc0, 32'h0000_0040, 64,
              0.0);
    run_frame("wide", 1280, 32, MeshRowsMoved, MeshPerturbed, 32'h0000_3f40, 32'h0001_0fc0, 704,
              1.2);

    // All node rows of the tallest frame, near the top of the address space
    run_frame("tall", 32, 800, MeshRowsMoved, MeshPerturbed, 32'hfff0_0000, 32'hffe0_0000, 64, 1.2);

    // Random backpressure and meshes far outside the source
    ready_percent = 60;
    run_frame("perturbed", 96, 64, MeshPerturbed, MeshRowsMoved, 32'h0000_0fc0, 32'h0000_5000, 1024,
              0.0);
    run_frame("far-outside", 48, 32, MeshFarOutside, MeshFarOutside, 32'h0000_2000, 32'h0000_6000,
              128, 0.0);
    run_frame("extreme", 80, 48, MeshExtreme, MeshExtreme, 32'hffff_0000, 32'h0000_4000, 704, 0.0);
    ready_percent  = 20;
    accept_percent = 30;
    run_frame("slow-sinks", 160, 32, MeshExtreme, MeshPerturbed, 32'h0001_0000, 32'h0000_0000, 192,
              0.0);

    // Aborts, one after an error beat, each followed by a good frame
    ready_percent  = 70;
    accept_percent = 75;
    abort_frame("abort", 320, 48, 150, -1000000);
    run_frame("after-abort", 320, 48, MeshPerturbed, MeshIdentity, 32'h0000_7000, 32'h0000_9000,
              192, 0.0);
    abort_frame("error-abort", 320, 48, 0, 3);
    run_frame("after-error", 64, 32, MeshPerturbed, MeshIdentity, 32'h0000_3000, 32'h0000_5000, 64,
              0.0);
    error_frame("error-no-abort", 128, 48, 5);
    run_frame("after-error2", 64, 32, MeshExtreme, MeshRowsMoved, 32'h0000_7000, 32'h0000_9000, 128,
              0.0);

    if (errors != 0) $fatal(1, "tb_mesh: %0d mismatches", errors);
    $display("tb_mesh: PASS, seed %0d", seed);
    $finish;
  end

endmodule
