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

  // Stall gates on the columns between the units. A closed gate hides the
  // column from tmk_cwgt and holds ready low towards tmk_lbuf.
  logic            census_gate;
  logic            census_col_offered;
  logic            census_col_taken;
  logic            agg_gate;
  logic            agg_col_offered;
  logic            agg_col_taken;

  assign census_col_offered = census_col_valid && census_gate;
  assign census_col_taken   = census_col_ready && census_gate;
  assign agg_col_offered    = agg_col_valid && agg_gate;
  assign agg_col_taken      = agg_col_ready && agg_gate;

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
      .census_col_ready_i(census_col_taken),
      .agg_word_i        (agg_word),
      .agg_word_valid_i  (agg_word_valid),
      .agg_word_ready_o  (agg_word_ready),
      .agg_col_o         (agg_col),
      .agg_col_valid_o   (agg_col_valid),
      .agg_col_ready_i   (agg_col_taken)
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
      .census_col_valid_i(census_col_offered),
      .census_col_ready_o(census_col_ready),
      .agg_word_o        (agg_word),
      .agg_word_valid_o  (agg_word_valid),
      .agg_word_ready_i  (agg_word_ready),
      .agg_col_i         (agg_col),
      .agg_col_valid_i   (agg_col_offered),
      .agg_col_ready_o   (agg_col_ready),
      .pkt_o             (pkt),
      .pkt_valid_o       (pkt_valid),
      .pkt_ready_i       (pkt_ready)
  );

  // Random numbers, one generator per process
  int unsigned rng_scene = 32'h1234_5678;
  int unsigned rng_driver = 32'h0bad_cafe;
  int unsigned rng_reader = 32'h5eed_f00d;
  int unsigned rng_gate = 32'h7a11_5eed;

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
  int search_offset;
  tmk_rect_px_t image[MaxHeight][MaxWidth];
  code_t census_left[MaxHeight][MaxWidth];
  code_t census_right[MaxHeight][MaxWidth];
  tmk_col_pkt_t expected[$];
  tmk_census_col_t census_expected[$];
  tmk_agg_word_t word_expected[$];
  tmk_agg_col_t agg_expected[$];

  // A conditional between string literals pads the shorter one with zeros
  function automatic string choose(bit condition, string when_true, string when_false);
    return condition ? when_true : when_false;
  endfunction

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
        // tmk_sel pairs output x with right pixel x - o, which has no flag left of column 0
        packet.side.inv_right = (out_x >= search_offset) ?
            image[out_y][out_x-search_offset].inv_right : 1'b0;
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
    config_value.search_offset = SearchOffsetWidth'(search_offset);
    return config_value;
  endfunction

  // Streams between the units: census columns with three pad steps after
  // each row, aggregation words in raster order, and aggregation columns with
  // their row mask followed by the 15 phantoms
  localparam int CensusHalf = CensusWindowSize / 2;
  localparam int CensusPad = CensusHalf;

  function automatic tmk_agg_word_t agg_word_at(int x, int y);
    tmk_agg_word_t word;
    word.y_left = image[y][x].y_left;
    word.u_left = image[y][x].u_left;
    word.v_left = image[y][x].v_left;
    word.code_left = census_left[y][x];
    word.code_right = census_right[y][x];
    word.inv_left = image[y][x].inv_left;
    word.inv_right = image[y][x].inv_right;
    return word;
  endfunction

  task automatic build_columns();
    int pixels = width * height;
    census_expected.delete();
    word_expected.delete();
    agg_expected.delete();
    for (int y = 0; y < height; y++) begin
      for (int step = 0; step < width + CensusPad; step++) begin
        tmk_census_col_t column = '0;
        int x = (step < width) ? step : width - 1;
        for (int i = 0; i < CensusWindowSize; i++) begin
          column.px[i] = image[clamp(y-CensusHalf+i, 0, height-1)][x];
        end
        column.first = (step == 0);
        column.pad   = (step >= width);
        census_expected.push_back(column);
      end
      for (int x = 0; x < width; x++) begin
        word_expected.push_back(agg_word_at(x, y));
      end
    end
    for (int k = 0; k < pixels + Half; k++) begin
      tmk_agg_col_t column = '0;
      column.phantom = (k >= pixels);
      column.y = coord_t'(column.phantom ? height - 1 : k / width);
      column.xc = coord_t'(column.phantom ? width + k - pixels : k % width);
      column.frame_last = (k == pixels + Half - 1);
      if (!column.phantom) begin
        for (int j = 0; j < WindowSize; j++) begin
          int row = k / width - Half + j;
          if (row >= 0 && row < height) begin
            column.row_valid[j] = 1'b1;
            column.word[j] = agg_word_at(k % width, row);
          end
        end
      end
      agg_expected.push_back(column);
    end
  endtask

  task automatic clear_expected();
    expected.delete();
    census_expected.delete();
    word_expected.delete();
    agg_expected.delete();
  endtask

  function automatic bit census_is_pad(int index);
    return (index % (width + CensusPad)) >= width;
  endfunction

  function automatic string census_where(int index);
    string where = $sformatf(
        "y %0d, step %0d", index / (width + CensusPad), index % (width + CensusPad)
    );
    return census_is_pad(index) ? {where, ", pad"} : where;
  endfunction

  function automatic string agg_where(int index);
    if (index >= width * height) begin
      return $sformatf("phantom %0d", index - width * height);
    end
    return $sformatf("y %0d, xc %0d", index / width, index % width);
  endfunction

  // Row ends are the last column of a row and the first of the next, with the
  // pad steps between them on the census stream
  function automatic bit census_at_end(int index);
    int step = index % (width + CensusPad);
    return step >= width - 1 || step == 0;
  endfunction

  function automatic bit agg_at_end(int index);
    return index >= width * height || index % width == width - 1 || index % width == 0;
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

  // Handshakes that count; the consumers ignore their inputs during an abort
  logic census_handshake;
  logic word_handshake;
  logic agg_handshake;
  logic pkt_handshake;

  assign census_handshake = rst_n && !frame_abort && census_col_offered && census_col_ready;
  assign word_handshake = rst_n && !frame_abort && agg_word_valid && agg_word_ready;
  assign agg_handshake = rst_n && !frame_abort && agg_col_offered && agg_col_ready;
  assign pkt_handshake = rst_n && !frame_abort && pkt_valid && pkt_ready;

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

  // First pixel of a frame
  longint first_pixel_cycle;
  logic   pixel_seen;

  always @(posedge clk) begin
    if (frame_start) begin
      pixel_seen <= 1'b0;
    end else if (rst_n && px_valid && px_ready && !pixel_seen) begin
      pixel_seen <= 1'b1;
      first_pixel_cycle <= cycle;
    end
  end

  // Packet reader: random stalls, stalls aimed at the phantom steps, held
  // with the gates, or open with them
  logic hold_pkts;
  logic open_gates;
  bit   aim_ends;
  localparam int AimedOpenRate = 33;

  always @(posedge clk) begin
    int draw;
    int next;
    draw = pick(rng_reader, 0, 99);
    next = received + int'(pkt_handshake);
    cycle <= cycle + 1;
    if (hold_pkts) begin
      pkt_ready <= 1'b0;
    end else if (open_gates) begin
      pkt_ready <= 1'b1;
    end else if (aim_ends && next >= width * height) begin
      pkt_ready <= (draw < AimedOpenRate);
    end else begin
      pkt_ready <= (draw < pkt_rate);
    end
    if (frame_start) begin
      received <= 0;
    end
    if (pkt_handshake) begin
      if (frame_start) begin
        $fatal(1, "tb_lbuf: MISMATCH packet taken in a frame start cycle");
      end else if (!checking) begin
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

  // Column checkers between the units. A column is lost, stale or repeated
  // when it differs from the model's next column or is missing at the frame end.
  int census_received;
  int word_received;
  int agg_received;

  task automatic report_column(string stream, int index, string where, string field, int row,
                               logic [127:0] got, logic [127:0] want);
    errors++;
    $display("tb_lbuf: MISMATCH %s %0d (%s) %s[%0d]: got %0h expected %0h", stream, index, where,
             field, row, got, want);
    if (errors >= MaxErrors) begin
      $fatal(1, "tb_lbuf: too many mismatches");
    end
  endtask

  task automatic check_census(tmk_census_col_t got);
    tmk_census_col_t want = census_expected[0];
    string where = census_where(census_received);
    string stream = "census column";
    for (int i = 0; i < CensusWindowSize; i++) begin
      if (got.px[i] != want.px[i]) begin
        report_column(stream, census_received, where, "px", i, got.px[i], want.px[i]);
      end
    end
    if (got.first != want.first) begin
      report_column(stream, census_received, where, "first", 0, got.first, want.first);
    end
    if (got.pad != want.pad) begin
      report_column(stream, census_received, where, "pad", 0, got.pad, want.pad);
    end
  endtask

  task automatic check_word(tmk_agg_word_t got);
    tmk_agg_word_t want = word_expected[0];
    string where = $sformatf("y %0d, x %0d", word_received / width, word_received % width);
    if (got != want) begin
      report_column("aggregation word", word_received, where, "word", 0, got, want);
    end
  endtask

  // The words and the row mask of a phantom step are not specified, and
  // neither are the words of rows outside the frame
  task automatic check_agg(tmk_agg_col_t got);
    tmk_agg_col_t want = agg_expected[0];
    string where = agg_where(agg_received);
    string stream = "aggregation column";
    if (got.xc != want.xc) begin
      report_column(stream, agg_received, where, "xc", 0, got.xc, want.xc);
    end
    if (got.y != want.y) begin
      report_column(stream, agg_received, where, "y", 0, got.y, want.y);
    end
    if (got.phantom != want.phantom) begin
      report_column(stream, agg_received, where, "phantom", 0, got.phantom, want.phantom);
    end
    if (got.frame_last != want.frame_last) begin
      report_column(stream, agg_received, where, "frame_last", 0, got.frame_last, want.frame_last);
    end
    if (!want.phantom) begin
      if (got.row_valid != want.row_valid) begin
        report_column(stream, agg_received, where, "row_valid", 0, got.row_valid, want.row_valid);
      end
      for (int j = 0; j < WindowSize; j++) begin
        if (want.row_valid[j] && got.word[j] != want.word[j]) begin
          report_column(stream, agg_received, where, "word", j, got.word[j], want.word[j]);
        end
      end
    end
  endtask

  task automatic stream_fault(string stream, string what);
    if (frame_start) begin
      $fatal(1, "tb_lbuf: MISMATCH %s taken in a frame start cycle", stream);
    end else if (!checking) begin
      $fatal(1, "tb_lbuf: MISMATCH %s taken outside a checked frame", stream);
    end else begin
      $fatal(1, "tb_lbuf: MISMATCH %s beyond the frame end (%s)", stream, what);
    end
  endtask

  always @(posedge clk) begin
    if (frame_start) begin
      census_received <= 0;
      word_received   <= 0;
      agg_received    <= 0;
    end
    if (census_handshake) begin
      if (frame_start || !checking || census_expected.size() == 0) begin
        stream_fault("census column", census_where(census_received));
      end
      check_census(census_col);
      void'(census_expected.pop_front());
      census_received <= census_received + 1;
    end
    if (word_handshake) begin
      if (frame_start || !checking || word_expected.size() == 0) begin
        stream_fault("aggregation word", $sformatf("word %0d", word_received));
      end
      check_word(agg_word);
      void'(word_expected.pop_front());
      word_received <= word_received + 1;
    end
    if (agg_handshake) begin
      if (frame_start || !checking || agg_expected.size() == 0) begin
        stream_fault("aggregation column", agg_where(agg_received));
      end
      check_agg(agg_col);
      void'(agg_expected.pop_front());
      agg_received <= agg_received + 1;
    end
  end

  // Protocol checks. A producer keeps valid and payload until its handshake
  // except across a frame start, an abort or a reset. No valid is high in
  // reset or in a cycle that follows an abort cycle. A ready may be high in
  // reset, which the specification leaves open for the streams inside the
  // block.
  task automatic report_protocol(string what, string where = "");
    errors++;
    $display("tb_lbuf: MISMATCH protocol at cycle %0d: %s%s", cycle, what, where);
    if (errors >= MaxErrors) begin
      $fatal(1, "tb_lbuf: too many mismatches");
    end
  endtask

  function automatic string busy_outputs();
    string names = "";
    if (census_col_valid) names = {names, " census_col_valid"};
    if (agg_word_valid) names = {names, " agg_word_valid"};
    if (agg_col_valid) names = {names, " agg_col_valid"};
    if (pkt_valid) names = {names, " pkt_valid"};
    return names;
  endfunction

  logic            census_waiting;
  logic            word_waiting;
  logic            agg_waiting;
  logic            pkt_waiting;
  tmk_census_col_t census_held;
  tmk_agg_word_t   word_held;
  tmk_agg_col_t    agg_held;
  tmk_col_pkt_t    pkt_held;
  logic            abort_before;

  always @(posedge clk) begin
    logic  exempt;
    string busy;
    exempt = !rst_n || frame_abort || frame_start;
    if (!exempt) begin
      if (census_waiting && (!census_col_valid || census_col != census_held)) begin
        report_protocol("census column dropped or changed before its handshake at ", census_where(
                        census_received));
      end
      if (word_waiting && (!agg_word_valid || agg_word != word_held)) begin
        report_protocol("aggregation word dropped or changed before its handshake");
      end
      if (agg_waiting && (!agg_col_valid || agg_col != agg_held)) begin
        report_protocol("aggregation column dropped or changed before its handshake at ", agg_where(
                        agg_received));
      end
      if (pkt_waiting && (!pkt_valid || pkt != pkt_held)) begin
        report_protocol("packet dropped or changed before its handshake");
      end
    end
    census_waiting <= !exempt && census_col_valid && !(census_gate && census_col_ready);
    word_waiting <= !exempt && agg_word_valid && !agg_word_ready;
    agg_waiting <= !exempt && agg_col_valid && !(agg_gate && agg_col_ready);
    pkt_waiting <= !exempt && pkt_valid && !pkt_ready;
    census_held <= census_col;
    word_held <= agg_word;
    agg_held <= agg_col;
    pkt_held <= pkt;

    // The first edge can still see the random state from before the reset
    if (!rst_n && cycle > 0) begin
      busy = busy_outputs();
      if (busy != "") report_protocol("in reset:", busy);
    end
    if (rst_n && abort_before) begin
      busy = busy_outputs();
      if (busy != "") report_protocol("in the cycle after an abort cycle:", busy);
    end
    abort_before <= rst_n && frame_abort;
  end

  // Stall gates between the units. A column offered to tmk_cwgt stays offered
  // until it is taken, so a gate closes only when nothing is pending.
  int   gate_rate;
  logic hold_census;
  logic hold_agg;

  always @(posedge clk) begin
    int census_draw;
    int agg_draw;
    census_draw = pick(rng_gate, 0, 99);
    agg_draw = pick(rng_gate, 0, 99);
    if (census_col_offered && !census_col_ready) begin
      census_gate <= 1'b1;
    end else if (open_gates) begin
      census_gate <= 1'b1;
    end else if (hold_census) begin
      census_gate <= 1'b0;
    end else if (aim_ends && census_at_end(census_received + int'(census_handshake))) begin
      census_gate <= (census_draw < AimedOpenRate);
    end else begin
      census_gate <= (census_draw < gate_rate);
    end
    if (agg_col_offered && !agg_col_ready) begin
      agg_gate <= 1'b1;
    end else if (open_gates) begin
      agg_gate <= 1'b1;
    end else if (hold_agg) begin
      agg_gate <= 1'b0;
    end else if (aim_ends && agg_at_end(agg_received + int'(agg_handshake))) begin
      agg_gate <= (agg_draw < AimedOpenRate);
    end else begin
      agg_gate <= (agg_draw < gate_rate);
    end
  end

  // Stall cycles that land on the steps around the row and frame ends
  int census_pad_stalls;
  int census_last_row_pad_stalls;
  int agg_row_end_stalls;
  int agg_phantom_stalls;
  int pkt_phantom_stalls;

  always @(posedge clk) begin
    if (frame_start) begin
      census_pad_stalls  <= 0;
      agg_row_end_stalls <= 0;
      agg_phantom_stalls <= 0;
      pkt_phantom_stalls <= 0;
    end else if (rst_n && !frame_abort && checking) begin
      if (census_col_valid && !census_gate && census_is_pad(census_received)) begin
        census_pad_stalls <= census_pad_stalls + 1;
        if (census_received >= (height - 1) * (width + CensusPad)) begin
          census_last_row_pad_stalls <= census_last_row_pad_stalls + 1;
        end
      end
      if (agg_col_valid && !agg_gate) begin
        if (agg_received >= width * height) begin
          agg_phantom_stalls <= agg_phantom_stalls + 1;
        end else if (agg_received % width == width - 1) begin
          agg_row_end_stalls <= agg_row_end_stalls + 1;
        end
      end
      if (pkt_valid && !pkt_ready && received >= width * height) begin
        pkt_phantom_stalls <= pkt_phantom_stalls + 1;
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

  // One frame in three steps: the model, the start, and the wait for its
  // packets. The rates and gates hold until the next frame is prepared.
  tmk_frame_cfg_t next_config;
  longint         frame_start_cycle;

  task automatic prepare_frame(int frame_width, int frame_height, int ndisp, int input_rate,
                               int output_rate, int noise, bit default_census, int offset = 0);
    if (offset < 0 || offset + ndisp > int'(SearchRange)) begin
      $fatal(1, "tb_lbuf: offset %0d with ndisp %0d is not a legal window", offset, ndisp);
    end
    width = frame_width;
    height = frame_height;
    search_offset = offset;
    choose_census(default_census);
    build_image(noise);
    build_expected();
    build_columns();
    next_config = frame_config(ndisp);
    px_rate = input_rate;
    pkt_rate = output_rate;
  endtask

  // Called at a clock edge, which raises frame_start for the next cycle. The
  // first pixel can be offered in the cycle after it.
  task automatic launch_frame();
    cfg <= next_config;
    frame_start <= 1'b1;
    driving <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    checking <= 1'b1;
    // Let the counters clear before they are polled
    @(negedge clk);
    frame_start_cycle = cycle;
  endtask

  function automatic longint frame_limit();
    longint limit = longint'(width + 64) * longint'(height + 40) * 8 * 100 / longint'(px_rate) *
        100 / longint'(pkt_rate) + 5000;
    if (gate_rate < 100) begin
      limit = limit * 100 / longint'(gate_rate) * 100 / longint'(gate_rate);
    end
    return aim_ends ? limit * 4 : limit;
  endfunction

  task automatic finish_frame(string name);
    int total = width * height + Half;
    int ndisp = int'(cfg.ndisp);
    longint limit = frame_limit();
    while (received < total) begin
      @(posedge clk);
      if (cycle - frame_start_cycle > limit) begin
        $fatal(1, "tb_lbuf: WATCHDOG %s, %0d of %0d packets after %0d cycles", name, received,
               total, cycle - frame_start_cycle);
      end
    end
    if (px_count != width * height) begin
      $fatal(1, "tb_lbuf: %s took %0d pixels, expected %0d", name, px_count, width * height);
    end

    // Every column between the units has gone by the last packet
    @(negedge clk);
    if (census_expected.size() != 0 || word_expected.size() != 0 || agg_expected.size() != 0) begin
      $fatal(1, "tb_lbuf: MISMATCH %s lost columns: %0d census, %0d words, %0d aggregation", name,
             census_expected.size(), word_expected.size(), agg_expected.size());
    end
    $display(
        "tb_lbuf: %-16s %0dx%0d ndisp %3d offset %3d N %2d shift %0d: %0d packets, %0d cycles, %0.2f cycles per packet",
        name, width, height, ndisp, search_offset, census_count, weight_shift, received,
        cycle - frame_start_cycle,
        real'(last_packet_cycle - first_packet_cycle) / real'(total - 1));

    // Without stalls on either side a step takes at most one pixel period
    if (px_rate == 100 && pkt_rate == 100 && gate_rate == 100 && !aim_ends) begin
      int period = (ndisp / LaneCount < 2) ? 2 : ndisp / LaneCount;
      if (last_packet_cycle - first_packet_cycle > longint'(period) * longint'(total - 1)) begin
        $fatal(1, "tb_lbuf: %s slower than one step per %0d cycles", name, period);
      end
    end

    // A frame with aimed stalls must have stalled where it aimed
    if (aim_ends) begin
      $display(
          "tb_lbuf: %-16s stall cycles: %0d on census pads, %0d on row ends, %0d on phantoms, %0d on phantom packets",
          name, census_pad_stalls, agg_row_end_stalls, agg_phantom_stalls, pkt_phantom_stalls);
      if (census_pad_stalls == 0 || agg_row_end_stalls == 0 || agg_phantom_stalls == 0 ||
          pkt_phantom_stalls == 0) begin
        $fatal(1, "tb_lbuf: %s missed a stall it aimed at", name);
      end
    end
    driving <= 1'b0;
  endtask

  // One frame: configure, start, feed and check every packet
  task automatic run_frame(string name, int frame_width, int frame_height, int ndisp,
                           int input_rate, int output_rate, int noise, bit default_census,
                           int abort_after, int offset = 0);
    prepare_frame(frame_width, frame_height, ndisp, input_rate, output_rate, noise, default_census,
                  offset);
    @(posedge clk);
    launch_frame();

    // A positive count aborts the frame after that many packets, a negative
    // one resets the units instead
    if (abort_after != 0) begin
      int stop_after = (abort_after > 0) ? abort_after : -abort_after;
      longint limit = frame_limit();
      while (received < stop_after) begin
        @(posedge clk);
        if (cycle - frame_start_cycle > limit) begin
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
      clear_expected();
      repeat (20) @(posedge clk);
      $display("tb_lbuf: %-16s %0dx%0d ndisp %0d offset %0d %s after %0d packets", name, width,
               height, ndisp, search_offset, choose(abort_after > 0, "aborted", "reset"),
               stop_after);
      return;
    end
    finish_frame(name);
  endtask

  // Idle cycles after a frame; any packet or column here fails the checkers
  task automatic idle(int cycles);
    checking <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // A frame stops while a column waits in an output register of tmk_lbuf with
  // its consumer stalled, and the next frame starts in the first cycle after
  // the abort or the reset. The column is step `target` of the census stream
  // or of the aggregation stream, held by closing its gate for a few cycles
  // (cycle H is the last of them). The phase sets what happens next:
  //   0: the frame stops in cycle H+1 with the gate still closed
  //   1: the gates and the packet reader open in H+1 and the frame stops then
  //   2: they open in H+1 and the frame stops in H+2
  //   3: they open in H+1 and the frame stops in H+3
  //   4: the gates open in H+1 with the packets still held, so tmk_cwgt sees
  //      the column while stalled, and the frame stops in H+2
  // Phases 1 to 3 meet the handshake of the held column and the load of the
  // one after it. A reset also holds the other stream.
  localparam int HoldCycles = 3;
  localparam int StopPhases = 5;
  localparam int StopDelay[StopPhases] = '{1, 1, 2, 3, 2};
  localparam int StateHeld = 0;
  localparam int StateTaken = 1;
  localparam int StateOffered = 2;
  localparam int StateEmpty = 3;

  int stop_states[2][2][4];

  // Search offsets of the stopped frames and the frames after them, which
  // walk through 0 to a few columns past the frame width
  int stop_offset_draw = 0;

  function automatic int stop_offset(int frame_width);
    stop_offset_draw++;
    return (stop_offset_draw * 7) % (frame_width + 8);
  endfunction

  // Stopped frames are 32x16. The census stops are the first pad of row 4,
  // the last pad of row 9, the first and last columns of row 6 and the last
  // two pads of the frame. The aggregation stops are the end of row 7, the
  // start of row 8, the last column and phantoms 0, 7 and 14. The resets come
  // in mid-frame, on a census pad, a census row start and either side of an
  // aggregation row end.
  localparam int StopWidth = 32;
  localparam int StopHeight = 16;
  localparam int StopRow = StopWidth + CensusPad;
  localparam int StopPixels = StopWidth * StopHeight;
  localparam int StopNdisp[2] = '{16, 128};
  localparam int AbortCycles[2] = '{3, 1};
  localparam int CensusStops[6] = '{
      4 * StopRow + StopWidth,
      9 * StopRow + StopWidth + 2,
      6 * StopRow,
      6 * StopRow + StopWidth - 1,
      StopHeight * StopRow - 2,
      StopHeight * StopRow - 1
  };
  localparam int AggStops[6] = '{
      8 * StopWidth - 1,
      8 * StopWidth,
      StopPixels - 1,
      StopPixels,
      StopPixels + 7,
      StopPixels + Half - 1
  };
  localparam int ResetStops[4][2] = '{
      '{0, 9 * StopRow + StopWidth + 2},
      '{0, 6 * StopRow},
      '{1, 8 * StopWidth - 1},
      '{1, 8 * StopWidth}
  };

  function automatic int column_state(bit on_agg);
    logic valid = on_agg ? agg_col_valid : census_col_valid;
    logic gate = on_agg ? agg_gate : census_gate;
    logic ready = on_agg ? agg_col_ready : census_col_ready;
    if (!valid) return StateEmpty;
    if (!gate) return StateHeld;
    return ready ? StateTaken : StateOffered;
  endfunction

  function automatic string state_name(int state);
    case (state)
      StateHeld: return "held";
      StateTaken: return "taken";
      StateOffered: return "offered";
      default: return "empty";
    endcase
  endfunction

  task automatic run_stopped_frame(bit use_reset, bit on_agg, int target, int phase, int ndisp,
                                   int stop_cycles, int next_width, int next_height);
    string kind = choose(use_reset, "reset", "abort");
    string stream = choose(on_agg, "agg", "census");
    string name = $sformatf("%s_%s_%0d_p%0d_d%0d", kind, stream, target, phase, ndisp);
    string where;
    int held = 0;
    int state;
    int other_state;
    int index;
    longint limit;
    longint stop_end;
    gate_rate = 100;
    aim_ends  = 1'b0;
    prepare_frame(StopWidth, StopHeight, ndisp, 80, 80, 16, 1'b0, stop_offset(StopWidth));
    where = on_agg ? agg_where(target) : census_where(target);
    @(posedge clk);
    launch_frame();
    limit = frame_limit();

    // Close the gate behind the column before the target
    while (held < HoldCycles) begin
      @(negedge clk);
      index = on_agg ? agg_received + int'(agg_handshake) :
          census_received + int'(census_handshake);
      if (index >= target) begin
        hold_census = use_reset || !on_agg;
        hold_agg = use_reset || on_agg;
        hold_pkts = use_reset || on_agg;
      end
      index = on_agg ? agg_received : census_received;
      if (index > target) begin
        $fatal(1, "tb_lbuf: %s passed its column %s", name, where);
      end
      held = (index == target && column_state(on_agg) == StateHeld) ? held + 1 : 0;
      if (cycle - frame_start_cycle > limit) begin
        $fatal(1, "tb_lbuf: WATCHDOG %s waiting for its column %s", name, where);
      end
    end

    // Stop the frame
    if (phase > 0) begin
      open_gates = 1'b1;
      hold_pkts  = (phase == 4);
    end
    repeat (StopDelay[phase]) @(posedge clk);
    if (use_reset) begin
      @(negedge clk);
      state = column_state(on_agg);
      other_state = column_state(!on_agg);
      rst_n = 1'b0;
      driving = 1'b0;
      checking = 1'b0;
      #0.25;
      if (busy_outputs() != "") begin
        report_protocol("just after the reset was asserted:", busy_outputs());
      end
    end else begin
      frame_abort <= 1'b1;
      driving <= 1'b0;
      checking <= 1'b0;
      @(negedge clk);
      state = column_state(on_agg);
      other_state = column_state(!on_agg);
    end
    stop_states[use_reset][on_agg][state]++;
    hold_census = 1'b0;
    hold_agg = 1'b0;
    hold_pkts = 1'b0;
    open_gates = 1'b0;

    // Next frame, with the first pixel offered as early as it can be
    prepare_frame(next_width, next_height, ndisp, 100, 90, 24, 1'b0, stop_offset(next_width + 1));
    repeat (stop_cycles) @(posedge clk);
    if (use_reset) begin
      rst_n <= 1'b1;
    end else begin
      frame_abort <= 1'b0;
    end
    stop_end = cycle;
    launch_frame();
    finish_frame({name, "_next"});
    $display(
        "tb_lbuf: %-26s %0d-cycle %s at %s, column %s, other %s, next %0dx%0d from the first cycle after, first pixel %0d cycles after its start",
        name, stop_cycles, kind, where, state_name(state), state_name(other_state), next_width,
        next_height, first_pixel_cycle - stop_end - 1);
  endtask

  initial begin
    int unsigned seed = 1;
    int stop_count;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_scene ^= seed * 32'h9e37_79b9;
      rng_driver ^= seed * 32'h85eb_ca6b;
      rng_reader ^= seed * 32'hc2b2_ae35;
      rng_gate ^= seed * 32'h27d4_eb2f;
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
    search_offset = 0;
    width = 16;
    height = 16;
    px_rate = 100;
    pkt_rate = 100;
    gate_rate = 100;
    aim_ends = 1'b0;
    hold_census = 1'b0;
    hold_agg = 1'b0;
    hold_pkts = 1'b0;
    open_gates = 1'b0;
    census_last_row_pad_stalls = 0;
    stop_count = 0;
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
    idle(50);

    // Search offsets: the right flags of output x come from column x - o.
    // Frames run back to back with a change of offset, at the ends of the
    // legal range and with no output of a partner (W <= o).
    run_frame("offset_1", 32, 16, 128, 80, 80, 16, 1'b0, 0, 1);
    run_frame("offset_2", 48, 16, 64, 70, 90, 16, 1'b0, 0, 2);
    run_frame("offset_0_after", 32, 16, 128, 90, 90, 16, 1'b0, 0, 0);
    idle(20);
    run_frame("offset_17", 32, 32, 128, 90, 60, 16, 1'b0, 0, 17);
    run_frame("offset_15", 16, 48, 32, 60, 90, 16, 1'b0, 0, 15);
    idle(20);
    run_frame("offset_127", 160, 16, 128, 80, 80, 16, 1'b0, 0, 127);
    run_frame("offset_128", 160, 16, 128, 80, 80, 16, 1'b0, 0, 128);
    idle(20);
    run_frame("offset_160", 256, 16, 64, 90, 90, 16, 1'b0, 0, 160);
    idle(20);
    run_frame("offset_240", 272, 16, 16, 90, 90, 16, 1'b0, 0, 240);
    run_frame("offset_no_partner", 32, 16, 64, 90, 90, 16, 1'b0, 0, 64);
    run_frame("offset_at_width", 48, 16, 16, 90, 90, 16, 1'b0, 0, 48);
    idle(20);
    run_frame("offset_full_rate", 64, 16, 128, 100, 100, 10, 1'b0, 0, 100);
    idle(20);
    run_frame("offset_max_width", 1280, 16, 16, 90, 90, 8, 1'b0, 0, 240);
    idle(20);
    run_frame("offset_abort", 64, 32, 32, 70, 70, 16, 1'b0, 300, 100);
    run_frame("after_off_abort", 64, 32, 32, 70, 70, 16, 1'b0, 0, 33);
    idle(20);
    run_frame("offset_reset", 48, 32, 16, 80, 80, 16, 1'b0, -500, 200);
    run_frame("after_off_reset", 48, 32, 64, 80, 80, 16, 1'b0, 0, 5);
    idle(50);

    // Stalls between the units at random, then aimed at row ends, census pad
    // steps and aggregation phantom steps
    gate_rate = 70;
    run_frame("gated_32", 32, 32, 32, 90, 90, 16, 1'b0, 0);
    idle(20);
    aim_ends  = 1'b1;
    gate_rate = 85;
    run_frame("ends_16", 32, 16, 16, 100, 100, 16, 1'b0, 0);
    idle(20);
    run_frame("ends_128", 32, 16, 128, 100, 100, 16, 1'b0, 0);
    run_frame("ends_tall_32", 16, 32, 32, 90, 90, 16, 1'b0, 0);
    idle(20);
    run_frame("ends_wide_128", 96, 16, 128, 100, 100, 16, 1'b0, 0);
    idle(20);
    run_frame("ends_offset_37", 48, 16, 64, 100, 100, 16, 1'b0, 0, 37);
    idle(20);
    aim_ends  = 1'b0;
    gate_rate = 100;

    // Resets and aborts with a column held, at both ends of the aggregation
    // period, each followed at once by a frame of 32x16 or 48x16. Resets last
    // one or three cycles. Aborts of three cycles run before those of one.
    foreach (StopNdisp[n]) begin
      for (int phase = 0; phase < StopPhases; phase++) begin
        foreach (ResetStops[t]) begin
          run_stopped_frame(1'b1, ResetStops[t][0] != 0, ResetStops[t][1], phase, StopNdisp[n],
                            (stop_count % 2 == 0) ? 1 : 3, (stop_count % 4 < 2) ? StopWidth : 48,
                            StopHeight);
          stop_count++;
        end
      end
    end
    foreach (AbortCycles[a]) begin
      foreach (StopNdisp[n]) begin
        for (int phase = 0; phase < StopPhases; phase++) begin
          foreach (CensusStops[t]) begin
            run_stopped_frame(1'b0, 1'b0, CensusStops[t], phase, StopNdisp[n], AbortCycles[a],
                              (stop_count % 2 == 0) ? StopWidth : 48, StopHeight);
            stop_count++;
          end
          foreach (AggStops[t]) begin
            run_stopped_frame(1'b0, 1'b1, AggStops[t], phase, StopNdisp[n], AbortCycles[a],
                              (stop_count % 2 == 0) ? StopWidth : 48, StopHeight);
            stop_count++;
          end
        end
      end
    end
    idle(50);

    // Every state of a stopped column that the phases aim at was met. A census
    // column is not required to be left offered, because tmk_cwgt takes census
    // columns while its packets are held for a cycle or two.
    for (int use_reset = 0; use_reset < 2; use_reset++) begin
      for (int on_agg = 0; on_agg < 2; on_agg++) begin
        $display("tb_lbuf: %s on %s columns: %0d held, %0d taken, %0d offered, %0d empty", choose(
                 use_reset, "resets", "aborts"), choose(on_agg, "aggregation", "census"),
                 stop_states[use_reset][on_agg][StateHeld],
                 stop_states[use_reset][on_agg][StateTaken],
                 stop_states[use_reset][on_agg][StateOffered],
                 stop_states[use_reset][on_agg][StateEmpty]);
        for (int state = 0; state < 4; state++) begin
          if (stop_states[use_reset][on_agg][state] == 0 && (on_agg || state != StateOffered)) begin
            $fatal(1, "tb_lbuf: no %s met a %s column %s", choose(use_reset, "reset", "abort"),
                   choose(on_agg, "aggregation", "census"), state_name(state));
          end
        end
      end
    end
    $display("tb_lbuf: %0d stall cycles on census pads of a last row", census_last_row_pad_stalls);
    if (census_last_row_pad_stalls == 0) begin
      $fatal(1, "tb_lbuf: no stall landed on the census pads of a last row");
    end

    if (errors != 0) begin
      $fatal(1, "tb_lbuf: FAILED with %0d mismatches", errors);
    end
    $display("tb_lbuf: PASSED");
    $finish;
  end

endmodule
