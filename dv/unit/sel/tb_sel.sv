// Unit testbench of tmk_sel against a behavioural model of the selection rules (ASW
// mode) and against the reference model through DPI (SGM mode)

module tb_sel;
  import tmk_pkg::*;

  import "DPI-C" function void tb_sel_model_frame(
    input int width,
    input int height,
    input int levels,
    input int offset
  );
  import "DPI-C" function int tb_sel_model_total_weight();
  import "DPI-C" function void tb_sel_model_cost(
    input int index,
    input int cost
  );
  import "DPI-C" function int tb_sel_model_paths(
    input int p1,
    input int p2
  );
  import "DPI-C" function int tb_sel_model_sum(input int index);
  import "DPI-C" function void tb_sel_model_set_sum(
    input int index,
    input int value
  );
  import "DPI-C" function int tb_sel_model_left(
    input  int x,
    input  int y,
    input  int ratio,
    input  int floor,
    input  int refine,
    input  int gain,
    output int disparity,
    output int winner,
    output int confidence,
    output int unique_fail,
    output int margin_fail,
    output int has_second,
    output int best,
    output int second,
    output int has_candidate
  );
  import "DPI-C" function int tb_sel_model_right(
    input int xr,
    input int y
  );

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned Bound = HSumBound;

  // Cost patterns of one pixel
  typedef enum int {
    PatternRandom,
    PatternSmall,
    PatternFlat,
    PatternZero,
    PatternParabola,
    PatternFalling,
    PatternPairTie,
    PatternRatio,
    PatternHigh,
    PatternCount
  } pattern_e;

  // Input and output pacing
  typedef enum int {
    PaceFull,
    PaceRandom,
    PaceBursty
  } pace_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  tmk_frame_cfg_t cfg;
  logic frame_start;
  logic frame_abort;
  tmk_hgroup_t group;
  logic group_valid;
  logic group_ready;
  tmk_left_res_t left;
  logic left_valid;
  logic left_ready;
  tmk_right_res_t right;
  logic right_valid;
  logic right_ready;

  tmk_sel #(
      .Cfg(TmkDefaultCfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .group_i      (group),
      .group_valid_i(group_valid),
      .group_ready_o(group_ready),
      .left_o       (left),
      .left_valid_o (left_valid),
      .left_ready_i (left_ready),
      .right_o      (right),
      .right_valid_o(right_valid),
      .right_ready_i(right_ready)
  );

  // Frame under test
  int width;
  int height;
  int ndisp;
  // Search offset o of the frame, the window runs from o to o + ndisp - 1
  int offset = 0;
  int unsigned ratio;
  int unsigned margin_floor = 0;
  bit refine;
  int gain;
  int unsigned cost[];
  int unsigned weight[];
  bit inv_left[];
  bit inv_right[];
  tmk_hgroup_t groups[$];
  tmk_left_res_t expect_left[$];
  tmk_right_res_t expect_right[$];
  pace_e in_pace;
  pace_e out_pace;
  bit driving;
  int sent = 0;
  int errors;
  longint cycle = 0;
  longint input_stalls = 0;
  int left_seen = 0;
  int right_seen = 0;
  // Raster position of the next right result and the unreached ones of its row
  int right_next_x = 0;
  int right_next_y = 0;
  int right_unreached = 0;

  // The testbench holds costs by window index k, so H at disparity d is at k = d - o
  function automatic longint cost_at(int x, int y, int d);
    return longint'(cost[(y*width+x)*ndisp+d]);
  endfunction

  function automatic longint h_at(int x, int y, int d);
    return cost_at(x, y, d - offset);
  endfunction

  // Normalized cost of the right view
  function automatic longint norm_at(int x, int y, int d);
    longint total;
    longint reciprocal;
    int exponent;
    total = longint'(weight[y*width+x]);
    if (total == 0) begin
      hits[CoverWeightZero]++;
      return 0;
    end
    if ((total & (total - 1)) == 0) hits[CoverWeightPower]++;
    exponent = 0;
    while ((longint'(1) << (exponent + 1)) <= total) exponent++;
    reciprocal = (longint'(1) << (exponent + 9)) / total;
    return (cost_at(x, y, d) * reciprocal) >> exponent;
  endfunction

  function automatic longint hn_at(int x, int y, int d);
    return norm_at(x, y, d - offset);
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // Cover points of the model, each must be hit at least once
  typedef enum int {
    CoverRefined,
    CoverRefineNegative,
    CoverRefineEdgeLow,
    CoverRefineEdgeHigh,
    CoverSecondAbsent,
    CoverSecondZero,
    CoverUniqueFail,
    CoverUniqueEqual,
    CoverUniqueTieZero,
    CoverUniqueTieAbove,
    CoverUniqueOffTie,
    CoverUniqueAbsentOn,
    CoverMarginFail,
    CoverMarginEqual,
    CoverMarginAbsentOn,
    CoverMarginOnly,
    CoverUniqueOnly,
    CoverMarginWeightMax,
    CoverConfSaturated,
    CoverConfFull,
    CoverWinnerAtZero,
    CoverWinnerAtMax,
    CoverWinnerTie,
    CoverRightTie,
    CoverRightCut,
    CoverNormChanges,
    CoverWeightZero,
    CoverWeightPower,
    CoverNoCandidate,
    CoverOffsetWinnerLow,
    CoverOffsetWinnerTop,
    CoverOffsetCut,
    CoverOffsetRefined,
    CoverRightUnreached,
    CoverRowUnreached,
    CoverPoints
  } cover_e;

  int unsigned hits[CoverPoints];

  // Behavioural model, written from the selection and right-view rules in
  // whole disparities d = o + k
  function automatic tmk_left_res_t model_left(int x, int y);
    tmk_left_res_t res;
    int dlow;
    int dmax;
    int d1;
    longint c1;
    longint c2;
    bit exists;
    bit fail;
    bit margin_fail;
    longint gap;
    longint floor_weight;
    int disp;
    int conf;
    res.x = coord_t'(x);
    res.y = coord_t'(y);
    res.frame_last = (x == width - 1) && (y == height - 1);

    // No candidate: invalid at disparity o, confidence 0
    if (x < offset) begin
      hits[CoverNoCandidate]++;
      res.disp = OutDispWidth'(16 * offset);
      res.d1 = FullDispWidth'(offset);
      res.conf = '0;
      res.invalid = 1'b1;
      return res;
    end

    dlow = offset;
    dmax = min2(offset + ndisp - 1, x);
    d1   = dlow;
    c1   = h_at(x, y, dlow);
    for (int d = dlow + 1; d <= dmax; d++) begin
      if (h_at(x, y, d) < c1) begin
        d1 = d;
        c1 = h_at(x, y, d);
      end
    end
    exists = 1'b0;
    c2 = 0;
    for (int d = dlow; d <= dmax; d++) begin
      if ((d - d1 >= 2 || d1 - d >= 2) && (!exists || h_at(x, y, d) < c2)) begin
        exists = 1'b1;
        c2 = h_at(x, y, d);
      end
    end
    fail = ratio != 0 && exists && (256 * c1 >= (256 - longint'(ratio)) * c2);
    if (!exists) hits[CoverSecondAbsent]++;
    if (exists && c2 == 0) hits[CoverSecondZero]++;
    if (fail) hits[CoverUniqueFail]++;
    if (exists && ratio != 0 && 256 * c1 == (256 - longint'(ratio)) * c2) hits[CoverUniqueEqual]++;
    if (exists && ratio != 0 && c2 == 0) hits[CoverUniqueTieZero]++;
    if (exists && ratio != 0 && c2 != 0 && c1 == c2) hits[CoverUniqueTieAbove]++;
    if (exists && ratio == 0 && c1 == c2) hits[CoverUniqueOffTie]++;
    if (!exists && ratio != 0) hits[CoverUniqueAbsentOn]++;
    gap = 512 * (c2 - c1);
    floor_weight = longint'(margin_floor) * longint'(weight[y*width+x]);
    margin_fail = exists && gap < floor_weight;
    if (margin_fail) hits[CoverMarginFail]++;
    if (exists && margin_floor != 0 && gap == floor_weight) hits[CoverMarginEqual]++;
    if (!exists && margin_floor != 0) hits[CoverMarginAbsentOn]++;
    if (margin_fail && ratio != 0 && !fail) hits[CoverMarginOnly]++;
    if (fail && margin_floor != 0 && !margin_fail) hits[CoverUniqueOnly]++;
    if (exists && margin_floor == 255 && weight[y*width+x] == TotalWeightBound) begin
      hits[CoverMarginWeightMax]++;
    end
    if (d1 == dlow && dmax > dlow) hits[CoverWinnerAtZero]++;
    if (d1 == dmax && dmax > dlow) hits[CoverWinnerAtMax]++;
    if (d1 < dmax && h_at(x, y, d1 + 1) == c1) hits[CoverWinnerTie]++;
    if (offset != 0 && d1 == dlow && dmax > dlow) hits[CoverOffsetWinnerLow]++;
    if (offset != 0 && d1 == offset + ndisp - 1) hits[CoverOffsetWinnerTop]++;
    if (offset != 0 && dmax < offset + ndisp - 1) hits[CoverOffsetCut]++;
    if (refine && d1 > dlow && d1 < dmax) begin
      longint cm;
      longint cp;
      longint num;
      longint den;
      longint magnitude;
      cm = h_at(x, y, d1 - 1);
      cp = h_at(x, y, d1 + 1);
      den = cm + cp - 2 * c1;
      num = cm - cp;
      magnitude = (16 * (num < 0 ? -num : num) + den) / (2 * den);
      hits[CoverRefined]++;
      if (offset != 0) hits[CoverOffsetRefined]++;
      if (num < 0 && magnitude != 0) hits[CoverRefineNegative]++;
      if (magnitude == 8) hits[CoverRefineEdgeHigh]++;
      if (magnitude == 0) hits[CoverRefineEdgeLow]++;
      disp = 16 * d1 + int'(num < 0 ? -magnitude : magnitude);
    end else begin
      disp = 16 * d1;
    end
    if (!exists || c2 == 0) begin
      conf = 0;
    end else begin
      longint q;
      q = (256 * (c2 - c1)) / c2;
      if (q == 256) hits[CoverConfFull]++;
      q = q << gain;
      if (q > 255) hits[CoverConfSaturated]++;
      conf = (q > 255) ? 255 : int'(q);
    end
    res.disp = OutDispWidth'(disp);
    res.d1 = FullDispWidth'(d1);
    res.conf = ConfWidth'(conf);
    res.invalid = fail || margin_fail || inv_left[y*width+x];
    return res;
  endfunction

  function automatic tmk_right_res_t model_right(int xr, int y);
    tmk_right_res_t res;
    int best;
    int limit;
    res.x = coord_t'(xr);
    res.y = coord_t'(y);
    res.frame_last = (xr == width - 1) && (y == height - 1);

    // Right pixels W - o to W - 1 are reached by no left pixel: invalid at disparity o
    if (xr > width - 1 - offset) begin
      hits[CoverRightUnreached]++;
      if (xr == 0) hits[CoverRowUnreached]++;
      res.disp = FullDispWidth'(offset);
      res.inv_right = 1'b1;
      return res;
    end

    limit = min2(offset + ndisp - 1, width - 1 - xr);
    best  = offset;
    for (int d = offset + 1; d <= limit; d++) begin
      if (hn_at(xr + d, y, d) < hn_at(xr + best, y, best)) begin
        best = d;
      end else if (hn_at(xr + d, y, d) == hn_at(xr + best, y, best)) begin
        hits[CoverRightTie]++;
      end
    end
    if (limit < offset + ndisp - 1) hits[CoverRightCut]++;
    begin
      int raw;
      raw = offset;
      for (int d = offset + 1; d <= limit; d++) begin
        if (h_at(xr + d, y, d) < h_at(xr + raw, y, raw)) raw = d;
      end
      if (raw != best) hits[CoverNormChanges]++;
    end
    res.disp = FullDispWidth'(best);
    res.inv_right = inv_right[y*width+xr];
    return res;
  endfunction

  // Cost patterns
  function automatic int unsigned random_cost(int unsigned limit);
    return $urandom_range(limit, 0);
  endfunction

  task automatic fill_pixel(int x, int y, pattern_e pattern);
    int base;
    int dmax;
    int centre;
    int unsigned level;
    base = (y * width + x) * ndisp;
    // Top window index of the candidates, negative for a pixel without one
    dmax = min2(ndisp - 1, x - offset);
    if (dmax < 0) pattern = PatternRandom;
    for (int d = 0; d < ndisp; d++) begin
      cost[base+d] = random_cost(Bound);
    end
    // Every cost is at most 24 times the pixel's total weight
    case ($urandom_range(
        9, 0
    ))
      0: weight[y*width+x] = 0;
      1: weight[y*width+x] = 1 << $urandom_range(21, 0);
      2: weight[y*width+x] = $urandom_range(100, 1);
      3: weight[y*width+x] = TotalWeightBound - $urandom_range(3, 0);
      default: weight[y*width+x] = $urandom_range(TotalWeightBound, 1);
    endcase
    case (pattern)
      PatternSmall: begin
        for (int d = 0; d <= dmax; d++) cost[base+d] = random_cost(3);
      end
      PatternFlat: begin
        level = random_cost(Bound);
        for (int d = 0; d <= dmax; d++) cost[base+d] = level;
      end
      PatternZero: begin
        for (int d = 0; d <= dmax; d++) cost[base+d] = 0;
      end
      PatternParabola: begin
        int unsigned curve;
        centre = $urandom_range(dmax, 0);
        curve  = $urandom_range(5000, 1);
        level  = random_cost(1_000_000);
        for (int d = 0; d <= dmax; d++) begin
          cost[base+d] = level + curve * (d - centre) * (d - centre) + random_cost(curve * 2);
        end
      end
      PatternFalling: begin
        // Minimum at dmax, the last candidate
        for (int d = 0; d <= dmax; d++) cost[base+d] = 1000 * (dmax - d) + random_cost(999);
        if ($urandom_range(1, 0) == 1) cost[base+dmax] = 0;
      end
      PatternPairTie: begin
        centre = $urandom_range(dmax, 0);
        level  = random_cost(1000);
        for (int d = 0; d <= dmax; d++) cost[base+d] = level + 1 + random_cost(Bound - 2000);
        cost[base+centre] = level;
        if (centre < dmax) cost[base+centre+1] = level;
      end
      PatternRatio: begin
        // Second cost at the largest one that fails, or one either side
        int unsigned c1;
        int unsigned c2;
        int other;
        centre = $urandom_range(dmax, 0);
        c1 = $urandom_range(200_000, 0);
        c2 = int'((longint'(c1) * 256) / (256 - longint'(ratio)));
        c2 = c2 + $urandom_range(2, 0) - 1;
        if (c2 < c1) c2 = c1;
        for (int d = 0; d <= dmax; d++) cost[base+d] = c2 + 1 + random_cost(1000);
        cost[base+centre] = c1;
        other = $urandom_range(dmax, 0);
        if (other - centre >= 2 || centre - other >= 2) cost[base+other] = c2;
      end
      PatternHigh: begin
        for (int d = 0; d <= dmax; d++) cost[base+d] = Bound - random_cost(3);
      end
      default: begin
      end
    endcase
    for (int d = 0; d < ndisp; d++) begin
      if (longint'(cost[base+d]) > 24 * longint'(weight[y*width+x])) begin
        cost[base+d] = 24 * weight[y*width+x] - $urandom_range(1, 0) * (weight[y*width+x] != 0);
      end
    end
  endtask

  task automatic build_frame(int w, int h, int d, int unsigned r, bit refine_on, int conf_gain,
                             int pattern_weight);
    sgm_mode = 1'b0;
    width = w;
    height = h;
    ndisp = d;
    ratio = r;
    refine = refine_on;
    gain = conf_gain;
    cost = new[w * h * d];
    inv_left = new[w * h];
    weight = new[w * h];
    inv_right = new[w * h];
    groups.delete();
    expect_left.delete();
    expect_right.delete();

    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        pattern_e pattern;
        if ($urandom_range(99, 0) < pattern_weight) begin
          pattern = pattern_e'($urandom_range(PatternCount - 1, 0));
        end else begin
          pattern = PatternRandom;
        end
        fill_pixel(x, y, pattern);
        inv_left[y*w+x]  = $urandom_range(9, 0) == 0;
        inv_right[y*w+x] = $urandom_range(9, 0) == 0;
      end
    end
    pack_frame();
  endtask

  // Input groups and expected results of the frame's costs
  task automatic pack_frame();
    groups.delete();
    expect_left.delete();
    expect_right.delete();
    if (sgm_mode) push_sums();
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        for (int g = 0; g < ndisp / 16; g++) begin
          tmk_hgroup_t item;
          item = '0;
          for (int l = 0; l < 16; l++) item.hsum[l] = hsum_t'(cost_at(x, y, 16 * g + l));
          item.total_weight = TotalWeightWidth'(weight[y*width+x]);
          item.group = GroupWidth'(g);
          item.group_last = g == ndisp / 16 - 1;
          item.x = coord_t'(x);
          item.y = coord_t'(y);
          item.inv_left = inv_left[y*width+x];
          // The side path brings IR of right pixel x - o, and nothing defined for x < o
          if (x >= offset) begin
            item.inv_right = inv_right[y*width+x-offset];
          end else begin
            item.inv_right = 1'($urandom_range(1, 0));
          end
          item.frame_last = (x == width - 1) && (y == height - 1);
          groups.push_back(item);
        end
        expect_left.push_back(sgm_mode ? sgm_left(x, y) : model_left(x, y));
      end
      for (int xr = 0; xr < width; xr++) begin
        expect_right.push_back(sgm_mode ? sgm_right(xr, y) : model_right(xr, y));
      end
    end
  endtask

  // Directed uniqueness case: cost c1 at d1, c2 at d2 (none for d2 < 0), others rest
  task automatic set_case(int x, int y, int d1, int unsigned c1, int d2, int unsigned c2,
                          int unsigned rest, bit want_fail);
    set_weighted_case(x, y, d1, c1, d2, c2, rest, TotalWeightBound, want_fail);
  endtask

  // The same with the pixel's total weight, want_fail from both tests
  task automatic set_weighted_case(int x, int y, int d1, int unsigned c1, int d2, int unsigned c2,
                                   int unsigned rest, int unsigned total, bit want_fail);
    int base;
    tmk_left_res_t res;
    base = (y * width + x) * ndisp;
    for (int d = 0; d < ndisp; d++) cost[base+d] = rest;
    cost[base+d1] = c1;
    if (d2 >= 0) cost[base+d2] = c2;
    weight[y*width+x] = total;
    inv_left[y*width+x] = 1'b0;
    res = model_left(x, y);
    if (res.d1 != FullDispWidth'(offset + d1) || res.invalid != want_fail) begin
      $error(
          "directed case at (%0d, %0d), ratio %0d, floor %0d: model gives d1 %0d invalid %0b, want %0d %0b",
          x, y, ratio, margin_floor, res.d1, res.invalid, d1, want_fail);
      errors++;
    end
  endtask

  function automatic tmk_frame_cfg_t frame_cfg();
    tmk_frame_cfg_t value;
    value = '0;
    value.width = coord_t'(width);
    value.height = coord_t'(height);
    value.ndisp = (DispWidth + 1)'(ndisp);
    value.search_offset = SearchOffsetWidth'(offset);
    value.uniqueness = 8'(ratio);
    value.margin_floor = MarginFloorWidth'(margin_floor);
    value.refine_enable = refine;
    value.conf_gain = 3'(gain);
    value.lr_enable = 1'b1;
    value.median_enable = 1'b1;
    if (sgm_mode) begin
      value.sgm_enable = 1'b1;
      value.sgm_p1 = SgmPenaltyWidth'(sgm_p1);
      value.sgm_p2 = SgmPenaltyWidth'(sgm_p2);
      value.lr_enable = sgm_lr_enable;
      value.lr_threshold = DispWidth'(sgm_lr_threshold);
      value.median_enable = sgm_median_enable;
      value.outside_invalid = sgm_outside_invalid;
      value.census_count = ($clog2(CensusPointCount + 1))'(sgm_census_count);
    end
    return value;
  endfunction

  // Input driver, holds valid and payload until ready
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (frame_start) begin
      input_stalls <= 0;
    end else if (group_valid && !group_ready && driving) begin
      input_stalls <= input_stalls + 1;
    end
    if (frame_start) begin
      sent <= 0;
      group_valid <= 1'b0;
    end else if (!driving) begin
      group_valid <= 1'b0;
    end else if (!group_valid || group_ready) begin
      int next;
      next = sent + int'(group_valid && group_ready);
      sent <= next;
      if (next < groups.size() && (in_pace == PaceFull || (in_pace == PaceRandom && $urandom_range(
              3, 0
          ) != 0) || (in_pace == PaceBursty && (cycle % 64) < 40))) begin
        group_valid <= 1'b1;
        group <= groups[next];
      end else begin
        group_valid <= 1'b0;
        group <= 'x;
      end
    end
  end

  // Output pacing
  always @(posedge clk) begin
    case (out_pace)
      PaceFull: begin
        left_ready  <= 1'b1;
        right_ready <= 1'b1;
      end
      PaceRandom: begin
        left_ready  <= $urandom_range(2, 0) != 0;
        right_ready <= $urandom_range(2, 0) != 0;
      end
      default: begin
        left_ready  <= (cycle % 200) < 60;
        right_ready <= (cycle % 150) > 100;
      end
    endcase
  end

  // Monitors
  always @(posedge clk) begin
    if (frame_start) begin
      left_seen <= 0;
      right_seen <= 0;
      right_next_x <= 0;
      right_next_y <= 0;
      right_unreached <= 0;
    end
    if (rst_n && left_valid && left_ready) begin
      left_seen <= left_seen + 1;
      if (int'(left.d1) < offset || int'(left.d1) > offset + ndisp - 1 ||
          int'(left.disp) > 16 * (offset + ndisp - 1) || int'(left.disp) < 16 * offset) begin
        $error("MISMATCH left at (%0d, %0d): d1 %0d disp %0h outside the window from %0d", left.x,
               left.y, left.d1, left.disp, offset);
        errors <= errors + 1;
      end
      if (int'(left.x) < offset && (!left.invalid || left.conf != 0)) begin
        $error("MISMATCH left at (%0d, %0d): no candidate but valid or confident", left.x, left.y);
        errors <= errors + 1;
      end
      if (expect_left.size() == 0) begin
        $error("MISMATCH left result beyond the expected count: %p", left);
        errors <= errors + 1;
      end else begin
        tmk_left_res_t want;
        want = expect_left.pop_front();
        if (left !== want) begin
          $error("MISMATCH left at (%0d, %0d): got %p want %p", want.x, want.y, left, want);
          errors <= errors + 1;
        end
      end
    end
    if (rst_n && right_valid && right_ready) begin
      right_seen <= right_seen + 1;
      // W results a row in raster order, the last o of them invalid at disparity o
      if (int'(right.x) != right_next_x || int'(right.y) != right_next_y) begin
        $error("MISMATCH right (%0d, %0d) out of raster order, (%0d, %0d) was due", right.x,
               right.y, right_next_x, right_next_y);
        errors <= errors + 1;
      end
      if (int'(right.disp) < offset || int'(right.disp) > offset + ndisp - 1) begin
        $error("MISMATCH right at (%0d, %0d): disparity %0d outside the window from %0d", right.x,
               right.y, right.disp, offset);
        errors <= errors + 1;
      end
      if (int'(right.x) >= width - offset && !right.inv_right) begin
        $error("MISMATCH right at (%0d, %0d): unreached right pixel not invalid", right.x, right.y);
        errors <= errors + 1;
      end
      if (int'(right.x) == width - 1) begin
        int unreached;
        unreached = right_unreached + int'(int'(right.x) >= width - offset);
        if (unreached != min2(offset, width)) begin
          $error("MISMATCH right row %0d: %0d unreached results, %0d expected", right.y, unreached,
                 min2(offset, width));
          errors <= errors + 1;
        end
        right_next_x <= 0;
        right_next_y <= int'(right.y) + 1;
        right_unreached <= 0;
      end else begin
        right_next_x <= int'(right.x) + 1;
        right_next_y <= int'(right.y);
        right_unreached <= right_unreached + int'(int'(right.x) >= width - offset);
      end
      if (expect_right.size() == 0) begin
        $error("MISMATCH right result beyond the expected count: %p", right);
        errors <= errors + 1;
      end else begin
        tmk_right_res_t want;
        want = expect_right.pop_front();
        if (right !== want) begin
          $error("MISMATCH right at (%0d, %0d): got %p want %p", want.x, want.y, right, want);
          errors <= errors + 1;
        end
      end
    end
  end

  // One frame from start to its last result
  task automatic run_frame(string name, int w, int h, int d, int unsigned r, bit refine_on,
                           int conf_gain, int pattern_weight, pace_e inp, pace_e outp,
                           bit expect_full_rate);
    build_frame(w, h, d, r, refine_on, conf_gain, pattern_weight);
    drive_frame(name, inp, outp, expect_full_rate);
  endtask

  task automatic drive_frame(string name, pace_e inp, pace_e outp, bit expect_full_rate);
    longint start_cycle;
    int left_total;
    int right_total;
    left_total = expect_left.size();
    right_total = expect_right.size();
    in_pace = inp;
    out_pace = outp;
    @(posedge clk);
    cfg <= frame_cfg();
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    driving <= 1'b1;
    start_cycle = cycle;
    while (expect_left.size() != 0 || expect_right.size() != 0 || sent < groups.size()) begin
      @(posedge clk);
      if (cycle - start_cycle > longint'(WatchdogCycles)) begin
        $error("WATCHDOG %s, %0d of %0d groups sent, %0d left and %0d right results missing", name,
               sent, groups.size(), expect_left.size(), expect_right.size());
        $fatal(1, "tb_sel: FAIL");
      end
    end
    driving <= 1'b0;
    repeat (40) @(posedge clk);
    if (left_seen != left_total || right_seen != right_total) begin
      $error("%s: %0d left and %0d right results, expected %0d and %0d", name, left_seen,
             right_seen, left_total, right_total);
      errors++;
    end
    if (left_total != width * height || right_total != width * height || right_next_x != 0 ||
        right_next_y != height) begin
      $error("%s: right stream ended at (%0d, %0d), %0d results expected a plane", name,
             right_next_x, right_next_y, width * height);
      errors++;
    end
    if (left_valid || right_valid) begin
      $error("%s: results left over after the frame", name);
      errors++;
    end
    if (expect_full_rate && input_stalls != 0) begin
      $error("%s: %0d input stalls at full rate", name, input_stalls);
      errors++;
    end
    $display("%s: %0dx%0d ndisp %0d offset %0d, %0d groups in %0d cycles, %0d input stalls", name,
             width, height, ndisp, offset, groups.size(), cycle - start_cycle, input_stalls);
  endtask

  // A frame at search offset o, then back to o = 0
  task automatic run_offset_frame(string name, int w, int h, int d, int o, int unsigned r,
                                  bit refine_on, int conf_gain, int pattern_weight, pace_e inp,
                                  pace_e outp, bit expect_full_rate);
    offset = o;
    run_frame(name, w, h, d, r, refine_on, conf_gain, pattern_weight, inp, outp, expect_full_rate);
    offset = 0;
  endtask

  // Ties and exact limits of the uniqueness test on row 0, random pixels elsewhere
  task automatic run_uniqueness(string name, int unsigned r);
    int unsigned high;
    bit on;
    build_frame(32, 2, 32, r, 1'($urandom_range(1, 0)), $urandom_range(7, 0), 30);
    high = 500_000;
    on   = r != 0;

    // No second cost at the left edge
    set_case(0, 0, 0, 0, -1, 0, high, 1'b0);
    set_case(1, 0, 0, 0, 1, 0, high, 1'b0);
    set_case(2, 0, 1, 0, 2, 0, 1, 1'b0);

    // Ties at 0 and above 0
    set_case(3, 0, 0, 0, 2, 0, 0, on);
    set_case(4, 0, 2, 0, 4, 0, high, on);
    set_case(9, 0, 3, 1, 9, 1, high, on);
    set_case(13, 0, 5, Bound - 1, 12, Bound - 1, Bound, on);
    set_case(31, 0, 7, 40_000, 31, 40_000, high, on);

    // Both sides of the limit for the ratios with a directed pair
    case (r)
      1: begin
        set_case(16, 0, 4, 255, 10, 256, high, 1'b1);
        set_case(17, 0, 4, 254, 10, 255, high, 1'b0);
        set_case(18, 0, 4, 0, 10, 1, high, 1'b0);
      end
      3: begin
        set_case(16, 0, 4, 85, 10, 86, high, 1'b1);
        set_case(17, 0, 4, 84, 10, 85, high, 1'b0);
      end
      15: begin
        set_case(16, 0, 4, 15, 10, 16, high, 1'b0);
      end
      16: begin
        set_case(16, 0, 4, 15, 10, 16, high, 1'b1);
        set_case(17, 0, 4, 14, 10, 15, high, 1'b0);
      end
      255: begin
        set_case(16, 0, 4, 1, 10, 256, high, 1'b1);
        set_case(17, 0, 4, 1, 10, 257, high, 1'b0);
        set_case(18, 0, 4, 0, 10, 1, high, 1'b0);
      end
      default: begin
      end
    endcase

    pack_frame();
    drive_frame(name, PaceRandom, PaceRandom, 1'b0);
  endtask

  // Margin test at its limits on row 0, random pixels elsewhere. Each want_fail is
  // worked out by hand from 512 (C2 - C1) < f Wt and the ratio test.
  task automatic run_margin(string name, int unsigned r, int unsigned f);
    margin_floor = f;
    build_frame(32, 2, 32, r, 1'($urandom_range(1, 0)), $urandom_range(7, 0), 30);

    // No second cost, at every floor
    set_weighted_case(0, 0, 0, 4000, -1, 0, 4000, 200, 1'b0);
    set_weighted_case(1, 0, 1, 4000, 0, 4001, 4001, 200, 1'b0);

    // Zero total weight, every cost 0, the tie passes the margin test
    set_weighted_case(3, 0, 0, 0, 2, 0, 0, 0, r != 0);

    case (f)
      0: begin
        // Ties and gaps of 1 never fail
        set_weighted_case(12, 0, 3, 1_000_000, 9, 1_000_000, 2_000_000, TotalWeightBound, r != 0);
        set_weighted_case(13, 0, 5, 0, 12, 0, Bound, TotalWeightBound, r != 0);
        set_weighted_case(14, 0, 4, 7, 10, 8, 100, 5, r >= 32);
        set_weighted_case(15, 0, 6, 90_000_000, 14, 90_000_001, Bound, TotalWeightBound, r != 0);
      end
      1: begin
        // f Wt = 512, a gap of 1 passes and a tie fails, at f Wt = 513 a gap of 1 fails
        set_weighted_case(12, 0, 3, 300, 9, 301, 1000, 513, 1'b1);
        set_weighted_case(13, 0, 3, 300, 9, 300, 1000, 512, 1'b1);
        set_weighted_case(14, 0, 3, 0, 9, 1, 1000, 512, 1'b0);
        set_weighted_case(15, 0, 3, 0, 9, 0, 1000, 512, 1'b1);
      end
      45: begin
        // f Wt = 46,080 = 512 x 90: a gap of 90 passes, 89 fails
        set_weighted_case(12, 0, 4, 1000, 10, 1090, 20_000, 1024, 1'b0);
        set_weighted_case(13, 0, 4, 1000, 10, 1089, 20_000, 1024, 1'b1);
        // f Wt = 45,000, between 512 x 87 and 512 x 88
        set_weighted_case(14, 0, 4, 1000, 10, 1088, 20_000, 1000, 1'b0);
        set_weighted_case(15, 0, 4, 1000, 10, 1087, 20_000, 1000, 1'b1);
        // Ratio 16 fails at 256 x 15,000 >= 240 x 16,000, the margin of 1000 passes
        set_weighted_case(16, 0, 4, 15_000, 10, 16_000, 20_000, 1024, 1'b1);
        set_weighted_case(17, 0, 4, 14_999, 10, 16_000, 20_000, 1024, 1'b0);
        // Winner cost 0, the ratio passes and the margin decides
        set_weighted_case(18, 0, 4, 0, 10, 89, 20_000, 1024, 1'b1);
        set_weighted_case(19, 0, 4, 0, 10, 90, 20_000, 1024, 1'b0);
        // A second cost to the left of the winner
        set_weighted_case(20, 0, 12, 1000, 3, 1089, 20_000, 1024, 1'b1);
        set_weighted_case(21, 0, 12, 1000, 3, 1090, 20_000, 1024, 1'b0);
      end
      255: begin
        // Largest weight, f Wt = 1,003,745,280 = 512 x 1,960,440
        set_weighted_case(12, 0, 4, 0, 10, 1_960_440, Bound, TotalWeightBound, 1'b0);
        set_weighted_case(13, 0, 4, 0, 10, 1_960_439, Bound, TotalWeightBound, 1'b1);
        set_weighted_case(14, 0, 4, 92_000_000, 10, 93_960_440, Bound, TotalWeightBound, 1'b0);
        set_weighted_case(15, 0, 4, 92_000_000, 10, 93_960_439, Bound, TotalWeightBound, 1'b1);
        // A tie at 0 fails, the largest gap passes
        set_weighted_case(31, 0, 7, 0, 31, 0, Bound, TotalWeightBound, 1'b1);
        set_weighted_case(30, 0, 7, 0, 30, Bound, Bound, TotalWeightBound, 1'b0);
      end
      default: begin
      end
    endcase

    pack_frame();
    drive_frame(name, PaceRandom, PaceRandom, 1'b0);
  endtask

  // Abort in mid-frame, then a clean frame
  task automatic run_abort(string name);
    build_frame(64, 3, 64, 20, 1'b1, 1, 30);
    abort_frame(name);
  endtask

  task automatic abort_frame(string name);
    in_pace  = PaceRandom;
    out_pace = PaceRandom;
    @(posedge clk);
    cfg <= frame_cfg();
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    driving <= 1'b1;
    repeat (300 + $urandom_range(200, 0)) @(posedge clk);
    driving <= 1'b0;
    frame_abort <= 1'b1;
    // Results of the aborted frame are dropped once the abort is seen, so later ones are errors
    @(posedge clk);
    expect_left.delete();
    expect_right.delete();
    repeat (30) begin
      @(posedge clk);
      if (left_valid || right_valid) begin
        $error("%s: valid output during abort", name);
        errors++;
      end
    end
    frame_abort <= 1'b0;
    @(posedge clk);
    $display("%s: aborted after %0d groups", name, sent);
  endtask

  // Reset in mid-frame, the results of the frame are dropped
  task automatic run_reset(string name);
    build_frame(96, 3, 128, 16, 1'b1, 2, 50);
    reset_frame(name);
  endtask

  task automatic reset_frame(string name);
    in_pace  = PaceFull;
    out_pace = PaceRandom;
    @(posedge clk);
    cfg <= frame_cfg();
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    driving <= 1'b1;
    repeat (700) @(posedge clk);
    rst_n   <= 1'b0;
    driving <= 1'b0;
    @(posedge clk);
    expect_left.delete();
    expect_right.delete();
    repeat (5) begin
      @(posedge clk);
      if (left_valid || right_valid) begin
        $error("%s: valid output in reset", name);
        errors++;
      end
    end
    rst_n <= 1'b1;
    @(posedge clk);
    $display("%s: reset after %0d groups", name, sent);
  endtask

  // ---------------------------------------------------------------------------
  // SGM mode
  // ---------------------------------------------------------------------------

  // S patterns of one pixel, over the candidates unless named otherwise
  typedef enum int {
    SgmRandom,
    SgmFlat,
    SgmZero,
    SgmBound,
    SgmLowAtZero,
    SgmLowAtTop,
    SgmPairTie,
    SgmSecondTie,
    SgmParabola,
    SgmRatio,
    SgmMarginEdge,
    SgmMaskedLow,
    SgmPatternCount
  } sgm_pattern_e;

  // Cover points of SGM mode, each must be hit at least once
  typedef enum int {
    SgmCoverPathSum,
    SgmCoverSumAtBound,
    SgmCoverBestAtBound,
    SgmCoverAllEqual,
    SgmCoverWinnerAtZero,
    SgmCoverWinnerAtTop,
    SgmCoverWinnerAtEdge,
    SgmCoverWinnerTie,
    SgmCoverSecondAbsent,
    SgmCoverSecondTie,
    SgmCoverMaskedLow,
    SgmCoverUniqueFail,
    SgmCoverUniqueEqual,
    SgmCoverMarginFail,
    SgmCoverMarginEqual,
    SgmCoverMarginOnly,
    SgmCoverRefined,
    SgmCoverRefineEdgeHigh,
    SgmCoverConfFull,
    SgmCoverConfSaturated,
    SgmCoverRightTie,
    SgmCoverRightCut,
    SgmCoverRightTop,
    SgmCoverPoints
  } sgm_cover_e;

  int unsigned sgm_hits[SgmCoverPoints];

  localparam int unsigned SgmBoundValue = SgmSumBound;

  // Frame settings of SGM mode, in the configuration only while sgm_mode is set
  bit sgm_mode = 1'b0;
  int sgm_p1 = 0;
  int sgm_p2 = 0;
  int sgm_census_count = 6;
  bit sgm_lr_enable = 1'b1;
  int sgm_lr_threshold = 0;
  bit sgm_median_enable = 1'b1;
  bit sgm_outside_invalid = 1'b0;
  // Pattern of every patterned pixel, or any pattern when negative
  int sgm_only_pattern = -1;
  int sgm_model_errors = 0;

  // Left result of the reference model, checked against the rules of model_left too
  function automatic tmk_left_res_t sgm_left(int x, int y);
    tmk_left_res_t res;
    tmk_left_res_t rules;
    int unsigned saved[CoverPoints];
    int disparity;
    int winner;
    int confidence;
    int unique_fail;
    int margin_fail;
    int has_second;
    int best;
    int second;
    int has_candidate;
    int dmax;
    int index;
    if (tb_sel_model_left(
            x,
            y,
            int'(ratio),
            int'(margin_floor),
            int'(refine),
            gain,
            disparity,
            winner,
            confidence,
            unique_fail,
            margin_fail,
            has_second,
            best,
            second,
            has_candidate
        ) != 0) begin
      $error("MISMATCH reference model refused pixel (%0d, %0d)", x, y);
      sgm_model_errors++;
      errors++;
    end
    res.disp = OutDispWidth'(disparity);
    res.d1 = FullDispWidth'(winner);
    res.conf = ConfWidth'(confidence);
    res.invalid = unique_fail != 0 || margin_fail != 0 || inv_left[y*width+x];
    // The model marks a pixel without a candidate by its invalid codes, and the
    // result stream carries it invalid at disparity o with confidence 0
    if (has_candidate == 0) begin
      if (disparity != int'(DispInvalid) || winner != int'(DispInvalid) || confidence != 0 ||
          x >= offset) begin
        $error("reference model: pixel (%0d, %0d) without a candidate as %0h %0h %0d", x, y,
               disparity, winner, confidence);
        sgm_model_errors++;
        errors++;
      end
      res.disp = OutDispWidth'(16 * offset);
      res.d1 = FullDispWidth'(offset);
      res.invalid = 1'b1;
    end
    res.x = coord_t'(x);
    res.y = coord_t'(y);
    res.frame_last = (x == width - 1) && (y == height - 1);

    // The same pixel under the selection rules of this testbench, without their cover counts
    saved = hits;
    rules = model_left(x, y);
    hits = saved;
    if (rules !== res) begin
      $error("reference model and testbench rules differ at (%0d, %0d): model %p, rules %p", x, y,
             res, rules);
      sgm_model_errors++;
      errors++;
    end

    // Cover counts by window index
    dmax  = min2(ndisp - 1, x - offset);
    index = winner - offset;
    if (has_candidate == 0) return res;
    begin
      bit all_equal;
      bit at_bound;
      bit masked_low;
      all_equal = dmax >= 2;
      at_bound  = 1'b0;
      for (int d = 0; d <= dmax; d++) begin
        if (cost_at(x, y, d) != cost_at(x, y, 0)) all_equal = 1'b0;
        if (cost_at(x, y, d) == longint'(SgmBoundValue)) at_bound = 1'b1;
      end
      masked_low = 1'b0;
      for (int d = dmax + 1; d < ndisp; d++) begin
        if (cost_at(x, y, d) < longint'(best)) masked_low = 1'b1;
      end
      if (all_equal) sgm_hits[SgmCoverAllEqual]++;
      if (at_bound) sgm_hits[SgmCoverSumAtBound]++;
      if (masked_low) sgm_hits[SgmCoverMaskedLow]++;
    end
    if (best == SgmBoundValue) sgm_hits[SgmCoverBestAtBound]++;
    if (index == 0 && dmax > 0) sgm_hits[SgmCoverWinnerAtZero]++;
    if (index == ndisp - 1) sgm_hits[SgmCoverWinnerAtTop]++;
    if (index == x - offset && index > 0 && index < ndisp - 1) sgm_hits[SgmCoverWinnerAtEdge]++;
    if (index < dmax && cost_at(x, y, index + 1) == longint'(best)) begin
      sgm_hits[SgmCoverWinnerTie]++;
    end
    if (has_second == 0) sgm_hits[SgmCoverSecondAbsent]++;
    if (has_second != 0 && second == best) sgm_hits[SgmCoverSecondTie]++;
    if (unique_fail != 0) sgm_hits[SgmCoverUniqueFail]++;
    if (has_second != 0 && ratio != 0 && second != 0 &&
        256 * longint'(best) == (256 - longint'(ratio)) * longint'(second)) begin
      sgm_hits[SgmCoverUniqueEqual]++;
    end
    if (margin_fail != 0) sgm_hits[SgmCoverMarginFail]++;
    if (has_second != 0 && margin_floor != 0 && second - best == int'(margin_floor)) begin
      sgm_hits[SgmCoverMarginEqual]++;
    end
    if (margin_fail != 0 && ratio != 0 && unique_fail == 0) sgm_hits[SgmCoverMarginOnly]++;
    if (refine && index > 0 && index < dmax) begin
      sgm_hits[SgmCoverRefined]++;
      if (disparity - 16 * winner == 8 || 16 * winner - disparity == 8) begin
        sgm_hits[SgmCoverRefineEdgeHigh]++;
      end
    end
    if (has_second != 0 && best == 0 && second != 0) sgm_hits[SgmCoverConfFull]++;
    if (has_second != 0 && second != 0 && best != 0 && gain != 0 &&
        ((256 * (second - best) / second) << gain) > 255) begin
      sgm_hits[SgmCoverConfSaturated]++;
    end
    return res;
  endfunction

  // Right result of the reference model, checked against the rules of model_right too
  function automatic tmk_right_res_t sgm_right(int xr, int y);
    tmk_right_res_t res;
    tmk_right_res_t rules;
    int unsigned saved[CoverPoints];
    int disparity;
    int limit;
    longint lowest;
    int at_lowest;
    disparity = tb_sel_model_right(xr, y);
    res.disp = FullDispWidth'(disparity);
    res.inv_right = inv_right[y*width+xr];
    // An unreached right pixel leaves invalid at disparity o
    if (xr >= width - offset) begin
      if (disparity != int'(DispInvalid)) begin
        $error("reference model: unreached right pixel (%0d, %0d) with disparity %0d", xr, y,
               disparity);
        sgm_model_errors++;
        errors++;
      end
      res.disp = FullDispWidth'(offset);
      res.inv_right = 1'b1;
    end
    res.x = coord_t'(xr);
    res.y = coord_t'(y);
    res.frame_last = (xr == width - 1) && (y == height - 1);

    saved = hits;
    rules = model_right(xr, y);
    hits = saved;
    if (rules !== res) begin
      $error("reference model and testbench rules differ at right (%0d, %0d): model %p, rules %p",
             xr, y, res, rules);
      sgm_model_errors++;
      errors++;
    end

    // Cover counts by window index k, left pixel xr + o + k
    if (xr >= width - offset) return res;
    limit  = min2(ndisp - 1, width - 1 - offset - xr);
    lowest = cost_at(xr + offset, y, 0);
    for (int d = 1; d <= limit; d++) begin
      if (cost_at(xr + offset + d, y, d) < lowest) lowest = cost_at(xr + offset + d, y, d);
    end
    at_lowest = 0;
    for (int d = 0; d <= limit; d++) begin
      if (cost_at(xr + offset + d, y, d) == lowest) at_lowest++;
    end
    if (at_lowest > 1) sgm_hits[SgmCoverRightTie]++;
    if (limit < ndisp - 1) sgm_hits[SgmCoverRightCut]++;
    if (disparity == offset + ndisp - 1) sgm_hits[SgmCoverRightTop]++;
    return res;
  endfunction

  // The frame's S values, as the testbench holds them, into the model
  task automatic push_sums();
    for (int i = 0; i < width * height * ndisp; i++) tb_sel_model_set_sum(i, int'(cost[i]));
  endtask

  // A penalty with a third of the draws at 0 or 127
  function automatic int draw_penalty();
    case ($urandom_range(
        5, 0
    ))
      0: return 0;
      1: return (1 << SgmPenaltyWidth) - 1;
      default: return $urandom_range((1 << SgmPenaltyWidth) - 1, 0);
    endcase
  endfunction

  // Census costs of one pixel for the path sum. A right column left of column 0
  // costs N, the census point count.
  task automatic fill_census(int x, int y, int truth, int kind);
    int base;
    int level;
    base  = (y * width + x) * ndisp;
    level = $urandom_range(sgm_census_count, 0);
    for (int d = 0; d < ndisp; d++) begin
      int value;
      case (kind)
        0: value = $urandom_range(sgm_census_count, 0);
        1: begin
          value = (d > truth ? d - truth : truth - d) * $urandom_range(4, 1) + $urandom_range(2, 0);
        end
        2: value = level;
        3: value = 0;
        default: value = sgm_census_count - $urandom_range(1, 0);
      endcase
      if (value > sgm_census_count) value = sgm_census_count;
      if (value < 0) value = 0;
      if (d > x - offset) value = sgm_census_count;
      tb_sel_model_cost((y * width + x) * ndisp + d, value);
    end
  endtask

  // S of one pixel replaced by a pattern, every value within 0 to SgmSumBound
  task automatic fill_sgm_pixel(int x, int y, sgm_pattern_e pattern);
    int base;
    int dmax;
    int centre;
    int unsigned level;
    base = (y * width + x) * ndisp;
    dmax = min2(ndisp - 1, x - offset);
    // A pixel without a candidate keeps its path sums
    if (dmax < 0) return;
    centre = $urandom_range(dmax, 0);
    case (pattern)
      SgmRandom: begin
        for (int d = 0; d <= dmax; d++) cost[base+d] = $urandom_range(SgmBoundValue, 0);
      end
      SgmFlat: begin
        level = $urandom_range(SgmBoundValue, 0);
        for (int d = 0; d <= dmax; d++) cost[base+d] = level;
      end
      SgmZero: begin
        for (int d = 0; d <= dmax; d++) cost[base+d] = 0;
      end
      SgmBound: begin
        bit exact;
        exact = $urandom_range(1, 0) == 1;
        for (int d = 0; d <= dmax; d++) begin
          cost[base+d] = exact ? SgmBoundValue : SgmBoundValue - $urandom_range(3, 0);
        end
      end
      SgmLowAtZero, SgmLowAtTop: begin
        int low;
        low   = (pattern == SgmLowAtZero) ? 0 : dmax;
        level = $urandom_range(40, 0);
        for (int d = 0; d <= dmax; d++) begin
          cost[base+d] = level + 1 + $urandom_range(SgmBoundValue - level - 1, 0);
        end
        cost[base+low] = level;
      end
      SgmPairTie: begin
        level = $urandom_range(300, 0);
        for (int d = 0; d <= dmax; d++) begin
          cost[base+d] = level + 1 + $urandom_range(SgmBoundValue - level - 1, 0);
        end
        cost[base+centre] = level;
        if (centre < dmax) cost[base+centre+1] = level;
      end
      SgmSecondTie: begin
        int other;
        level = $urandom_range(SgmBoundValue - 1, 0);
        for (int d = 0; d <= dmax; d++) begin
          cost[base+d] = level + 1 + $urandom_range(SgmBoundValue - level - 1, 0);
        end
        cost[base+centre] = level;
        other = $urandom_range(dmax, 0);
        if (other - centre >= 2 || centre - other >= 2) cost[base+other] = level;
      end
      SgmParabola: begin
        int unsigned curve;
        curve = $urandom_range(20, 1);
        level = $urandom_range(100, 0);
        for (int d = 0; d <= dmax; d++) begin
          longint value;
          int square;
          square = (d - centre) * (d - centre);
          value = longint'(level) + longint'(curve) * longint'(square) +
              longint'($urandom_range(curve, 0));
          cost[base+d] = int'((value > longint'(SgmBoundValue)) ? longint'(SgmBoundValue) : value);
        end
      end
      SgmRatio: begin
        // Second cost at the limit of the ratio test, or one either side
        int unsigned c1;
        int unsigned c2;
        int other;
        c1 = $urandom_range((300 * (256 - ratio)) / 256, 0);
        c2 = int'((longint'(c1) * 256) / (256 - longint'(ratio)));
        c2 = c2 + $urandom_range(2, 0) - 1;
        if (c2 < c1) c2 = c1;
        if (c2 > SgmBoundValue) c2 = SgmBoundValue;
        for (int d = 0; d <= dmax; d++) begin
          cost[base+d] = (c2 == SgmBoundValue) ? c2 :
              c2 + 1 + $urandom_range(SgmBoundValue - c2 - 1, 0);
        end
        cost[base+centre] = c1;
        other = $urandom_range(dmax, 0);
        if (other - centre >= 2 || centre - other >= 2) cost[base+other] = c2;
      end
      SgmMarginEdge: begin
        // Gap between the best two at the margin floor, or one below it
        int unsigned c1;
        int unsigned c2;
        int other;
        c1 = $urandom_range(SgmBoundValue - margin_floor, 0);
        c2 = c1 + margin_floor;
        if (c2 > c1 && $urandom_range(1, 0) == 1) c2 = c2 - 1;
        for (int d = 0; d <= dmax; d++) begin
          cost[base+d] = (c2 == SgmBoundValue) ? c2 :
              c2 + 1 + $urandom_range(SgmBoundValue - c2 - 1, 0);
        end
        cost[base+centre] = c1;
        other = $urandom_range(dmax, 0);
        if (other - centre >= 2 || centre - other >= 2) cost[base+other] = c2;
      end
      SgmMaskedLow: begin
        // Lower sums beyond the candidates, which must never win
        for (int d = 0; d <= dmax; d++) cost[base+d] = 100 + $urandom_range(SgmBoundValue - 100, 0);
        for (int d = dmax + 1; d < ndisp; d++) cost[base+d] = $urandom_range(3, 0);
      end
      default: begin
      end
    endcase
  endtask

  // An SGM frame: census costs drawn here, S from the model's path sum, then
  // patterns of S on a share of the pixels. Every pixel has the total weight of
  // SGM mode.
  task automatic build_sgm_frame(int w, int h, int d, int unsigned r, int unsigned f, bit refine_on,
                                 int conf_gain, int pattern_weight);
    int base_truth;
    sgm_mode = 1'b1;
    width = w;
    height = h;
    ndisp = d;
    ratio = r;
    margin_floor = f;
    refine = refine_on;
    gain = conf_gain;
    sgm_p1 = draw_penalty();
    sgm_p2 = draw_penalty();
    case ($urandom_range(
        2, 0
    ))
      0: sgm_census_count = CensusPointCount;
      1: sgm_census_count = 6;
      default: sgm_census_count = $urandom_range(CensusPointCount, 1);
    endcase
    sgm_lr_enable = 1'($urandom_range(1, 0));
    sgm_lr_threshold = $urandom_range(1, 0) == 1 ? 0 : $urandom_range(ndisp - 1, 0);
    sgm_median_enable = 1'($urandom_range(1, 0));
    sgm_outside_invalid = 1'($urandom_range(1, 0));
    cost = new[w * h * d];
    inv_left = new[w * h];
    weight = new[w * h];
    inv_right = new[w * h];

    tb_sel_model_frame(w, h, d, offset);
    base_truth = $urandom_range(ndisp - 1, 0);
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        int kind;
        kind = $urandom_range(9, 0);
        kind = (kind < 5) ? 1 : (kind < 7) ? 0 : (kind == 7) ? 2 : (kind == 8) ? 3 : 4;
        fill_census(x, y, (base_truth + x / 8 + y) % ndisp, kind);
        weight[y*w+x] = SgmTotalWeight;
        inv_left[y*w+x] = $urandom_range(9, 0) == 0;
        inv_right[y*w+x] = $urandom_range(9, 0) == 0;
      end
    end
    if (tb_sel_model_paths(sgm_p1, sgm_p2) != 0) begin
      $error("reference model refused the path sum, P1 %0d P2 %0d", sgm_p1, sgm_p2);
      sgm_model_errors++;
      errors++;
    end
    for (int i = 0; i < w * h * d; i++) begin
      cost[i] = tb_sel_model_sum(i);
      if (cost[i] > SgmBoundValue) begin
        $error("path sum %0d above the bound of S", cost[i]);
        errors++;
      end
    end

    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        if ($urandom_range(99, 0) < pattern_weight) begin
          if (sgm_only_pattern >= 0) begin
            fill_sgm_pixel(x, y, sgm_pattern_e'(sgm_only_pattern));
          end else begin
            fill_sgm_pixel(x, y, sgm_pattern_e'($urandom_range(SgmPatternCount - 1, 0)));
          end
        end else begin
          sgm_hits[SgmCoverPathSum]++;
        end
      end
    end
  endtask

  task automatic run_sgm_frame(string name, int w, int h, int d, int unsigned r, int unsigned f,
                               bit refine_on, int conf_gain, int pattern_weight, pace_e inp,
                               pace_e outp, bit expect_full_rate);
    build_sgm_frame(w, h, d, r, f, refine_on, conf_gain, pattern_weight);
    pack_frame();
    drive_frame(name, inp, outp, expect_full_rate);
  endtask

  // Directed SGM pixel: c1 at d1, c2 at d2 (none for d2 < 0), rest elsewhere,
  // the masked disparities included. want_fail is worked out from the rules.
  task automatic set_sgm_case(int x, int y, int d1, int unsigned c1, int d2, int unsigned c2,
                              int unsigned rest, bit want_fail);
    int base;
    tmk_left_res_t res;
    base = (y * width + x) * ndisp;
    for (int d = 0; d < ndisp; d++) cost[base+d] = rest;
    cost[base+d1] = c1;
    if (d2 >= 0) cost[base+d2] = c2;
    inv_left[y*width+x] = 1'b0;
    for (int d = 0; d < ndisp; d++) tb_sel_model_set_sum(base + d, int'(cost[base+d]));
    res = sgm_left(x, y);
    if (res.d1 != FullDispWidth'(d1) || res.invalid != want_fail) begin
      $error(
          "directed SGM case at (%0d, %0d), ratio %0d, floor %0d: model gives d1 %0d invalid %0b, want %0d %0b",
          x, y, ratio, margin_floor, res.d1, res.invalid, d1, want_fail);
      errors++;
    end
  endtask

  // Ties, edges, the bound of S and the limits of both tests on row 0 at 32
  // levels and 48 columns, random pixels elsewhere
  task automatic run_sgm_directed(string name, int unsigned r, int unsigned f);
    int unsigned level;
    bit on;
    bit floor_on;
    build_sgm_frame(48, 2, 32, r, f, 1'($urandom_range(1, 0)), $urandom_range(7, 0), 40);
    on = r != 0;
    floor_on = f != 0;

    // No second cost at the left edge, the minimum beside it
    set_sgm_case(0, 0, 0, 0, -1, 0, SgmBoundValue, 1'b0);
    set_sgm_case(1, 0, 0, 0, 1, 0, SgmBoundValue, 1'b0);
    set_sgm_case(2, 0, 1, 0, 2, 0, 1, 1'b0);

    // All candidates equal: random, at the bound and at 0
    level = $urandom_range(SgmBoundValue, 0);
    set_sgm_case(3, 0, 0, level, -1, 0, level, on || floor_on);
    set_sgm_case(4, 0, 0, SgmBoundValue, -1, 0, SgmBoundValue, on || floor_on);
    set_sgm_case(5, 0, 0, 0, -1, 0, 0, on || floor_on);

    // Minimum at 0, at dmax = x and at ndisp - 1, alone and in a pair
    set_sgm_case(6, 0, 0, 0, -1, 0, SgmBoundValue, 1'b0);
    set_sgm_case(7, 0, 7, 0, -1, 0, SgmBoundValue, 1'b0);
    set_sgm_case(40, 0, 31, 0, -1, 0, SgmBoundValue, 1'b0);
    set_sgm_case(41, 0, 30, 0, 31, 0, SgmBoundValue, 1'b0);
    set_sgm_case(42, 0, 0, 0, 1, 0, SgmBoundValue, 1'b0);
    set_sgm_case(47, 0, 31, SgmBoundValue - 1, -1, 0, SgmBoundValue, on || f > 1);

    // Ties of the second cost, just outside d1 - 1 to d1 + 1 and far away
    set_sgm_case(9, 0, 3, 1, 9, 1, SgmBoundValue, on || floor_on);
    set_sgm_case(11, 0, 5, 17, 7, 17, SgmBoundValue, on || floor_on);
    set_sgm_case(13, 0, 5, SgmBoundValue - 1, 12, SgmBoundValue - 1, SgmBoundValue, on || floor_on);

    // Lower sums beyond x, which are not candidates
    set_sgm_case(10, 0, 4, 1, -1, 0, SgmBoundValue, 1'b0);
    for (int d = 11; d < ndisp; d++) cost[(10*ndisp)+d] = 0;

    // Both sides of the ratio limit
    case (r)
      1: begin
        set_sgm_case(16, 0, 4, 255, 10, 256, SgmBoundValue, 1'b1);
        set_sgm_case(17, 0, 4, 254, 10, 255, SgmBoundValue, f > 1);
        set_sgm_case(18, 0, 4, 0, 10, 1, SgmBoundValue, f > 1);
      end
      3: begin
        set_sgm_case(16, 0, 4, 85, 10, 86, SgmBoundValue, 1'b1);
        set_sgm_case(17, 0, 4, 84, 10, 85, SgmBoundValue, f > 1);
      end
      16: begin
        set_sgm_case(16, 0, 4, 15, 10, 16, SgmBoundValue, 1'b1);
        set_sgm_case(17, 0, 4, 14, 10, 15, SgmBoundValue, f > 1);
        set_sgm_case(18, 0, 4, 567, 10, SgmBoundValue, SgmBoundValue, 1'b1);
        set_sgm_case(19, 0, 4, 566, 10, SgmBoundValue, SgmBoundValue, f > 38);
      end
      255: begin
        set_sgm_case(16, 0, 4, 1, 10, 256, SgmBoundValue, 1'b1);
        set_sgm_case(17, 0, 4, 1, 10, 257, SgmBoundValue, 1'b0);
        set_sgm_case(18, 0, 4, 0, 10, 1, SgmBoundValue, f > 1);
        set_sgm_case(19, 0, 4, 2, 10, SgmBoundValue, SgmBoundValue, 1'b0);
      end
      default: begin
      end
    endcase

    // Both sides of the margin floor, in units of S, with the best cost at 0
    // (which the ratio test passes) and with the second cost one below the bound
    if (f != 0) begin
      set_sgm_case(20, 0, 4, 0, 10, f, SgmBoundValue, 1'b0);
      set_sgm_case(21, 0, 4, 0, 10, f - 1, SgmBoundValue, 1'b1);
      set_sgm_case(22, 0, 12, SgmBoundValue - 1 - f, 20, SgmBoundValue - 1, SgmBoundValue,
                   on && 256 * (SgmBoundValue - 1 - f) >= (256 - r) * (SgmBoundValue - 1));
      set_sgm_case(23, 0, 12, SgmBoundValue - f, 20, SgmBoundValue - 1, SgmBoundValue, 1'b1);
    end

    pack_frame();
    drive_frame(name, PaceRandom, PaceRandom, 1'b0);
  endtask

  task automatic run_sgm_abort(string name);
    build_sgm_frame(64, 3, 64, 20, 3, 1'b1, 1, 40);
    pack_frame();
    abort_frame(name);
  endtask

  task automatic run_sgm_reset(string name);
    build_sgm_frame(96, 3, 128, 16, 0, 1'b1, 2, 40);
    pack_frame();
    reset_frame(name);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cfg = '0;
    frame_start = 1'b0;
    frame_abort = 1'b0;
    group_valid = 1'b0;
    group = '0;
    left_ready = 1'b0;
    right_ready = 1'b0;
    driving = 1'b0;
    errors = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Full rate at eight groups, outputs always ready
    run_frame("full_rate_128", 272, 3, 128, 0, 1'b1, 0, 30, PaceFull, PaceFull, 1'b1);
    run_frame("full_rate_narrow", 64, 3, 128, 40, 1'b1, 2, 50, PaceFull, PaceFull, 1'b1);
    // Every ndisp, patterns everywhere, random margin floors
    for (int d = 16; d <= 128; d += 16) begin
      margin_floor = $urandom_range(255, 0);
      run_frame($sformatf("patterns_d%0d", d), 16 * $urandom_range(12, 1), 2, d, $urandom_range(
                255, 0), 1'($urandom_range(1, 0)), $urandom_range(7, 0), 80, PaceRandom, PaceRandom,
                1'b0);
    end
    margin_floor = 0;
    // Output stalls and gaps
    run_frame("stalls_128", 160, 3, 128, 30, 1'b1, 3, 60, PaceFull, PaceRandom, 1'b0);
    run_frame("bursty_48", 96, 4, 48, 100, 1'b1, 1, 60, PaceBursty, PaceBursty, 1'b0);
    run_frame("fast_16", 48, 4, 16, 10, 1'b1, 4, 60, PaceFull, PaceFull, 1'b0);
    run_frame("narrow_16x128", 16, 5, 128, 64, 1'b1, 5, 60, PaceRandom, PaceBursty, 1'b0);
    run_frame("width_is_ndisp", 64, 3, 64, 20, 1'b1, 1, 60, PaceFull, PaceRandom, 1'b0);
    run_frame("width_above_ndisp", 144, 3, 128, 20, 1'b1, 1, 60, PaceRandom, PaceFull, 1'b0);
    run_frame("refine_off", 80, 2, 64, 0, 1'b0, 7, 60, PaceRandom, PaceRandom, 1'b0);
    run_frame("ratio_255", 64, 2, 32, 255, 1'b1, 0, 60, PaceFull, PaceRandom, 1'b0);
    // Uniqueness ties and limits
    run_uniqueness("unique_r0", 0);
    run_uniqueness("unique_r1", 1);
    run_uniqueness("unique_r3", 3);
    run_uniqueness("unique_r15", 15);
    run_uniqueness("unique_r16", 16);
    run_uniqueness("unique_r255", 255);
    // Margin floors at their limits
    run_margin("margin_f0_r0", 0, 0);
    run_margin("margin_f0_r16", 16, 0);
    run_margin("margin_f1_r0", 0, 1);
    run_margin("margin_f45_r16", 16, 45);
    run_margin("margin_f255_r1", 1, 255);
    run_margin("margin_f255_r0", 0, 255);
    margin_floor = 0;
    // Abort, then a clean frame
    run_abort("abort");
    run_reset("reset_mid_frame");
    run_frame("after_reset", 64, 3, 96, 30, 1'b1, 1, 60, PaceFull, PaceRandom, 1'b0);
    run_frame("after_abort", 48, 2, 64, 12, 1'b1, 2, 60, PaceRandom, PaceRandom, 1'b0);

    // Search offset: the window o to o + ndisp - 1, pixels x < o without a candidate
    // and right pixels W - o to W - 1 invalid at the end of each row
    run_offset_frame("offset_1", 160, 3, 128, 1, 20, 1'b1, 1, 60, PaceRandom, PaceRandom, 1'b0);
    run_offset_frame("offset_2", 144, 3, 128, 2, 0, 1'b1, 2, 60, PaceFull, PaceRandom, 1'b0);
    run_offset_frame("offset_16_full_rate", 272, 3, 128, 16, 0, 1'b1, 0, 30, PaceFull, PaceFull,
                     1'b1);
    run_offset_frame("offset_17", 160, 3, 128, 17, 40, 1'b1, 3, 70, PaceRandom, PaceBursty, 1'b0);
    run_offset_frame("offset_127_full_rate", 272, 3, 128, 127, 16, 1'b1, 1, 50, PaceFull, PaceFull,
                     1'b1);
    run_offset_frame("offset_128_full_rate", 288, 3, 128, 128, 0, 1'b1, 2, 50, PaceFull, PaceFull,
                     1'b1);
    run_offset_frame("offset_128_stalls", 300, 2, 128, 128, 30, 1'b1, 4, 60, PaceFull, PaceRandom,
                     1'b0);
    run_offset_frame("offset_240_d16", 272, 3, 16, 240, 10, 1'b1, 2, 70, PaceRandom, PaceRandom,
                     1'b0);
    run_offset_frame("offset_240_d16_fast", 256, 2, 16, 240, 0, 1'b1, 0, 70, PaceFull, PaceFull,
                     1'b0);
    run_offset_frame("offset_160_d64", 240, 3, 64, 160, 20, 1'b1, 1, 70, PaceRandom, PaceRandom,
                     1'b0);
    run_offset_frame("offset_100_d96_bursty", 230, 3, 96, 100, 60, 1'b1, 5, 60, PaceBursty,
                     PaceBursty, 1'b0);
    run_offset_frame("offset_refine_off", 120, 2, 48, 33, 0, 1'b0, 7, 60, PaceRandom, PaceRandom,
                     1'b0);
    // Rows that reach fewer right pixels than ndisp, and no right pixel at all
    run_offset_frame("offset_40_short_row", 100, 3, 128, 40, 20, 1'b1, 1, 60, PaceRandom,
                     PaceRandom, 1'b0);
    run_offset_frame("width_is_offset", 64, 3, 128, 64, 20, 1'b1, 1, 60, PaceFull, PaceRandom,
                     1'b0);
    run_offset_frame("width_below_offset", 48, 3, 32, 200, 0, 1'b1, 2, 60, PaceRandom, PaceFull,
                     1'b0);
    run_offset_frame("width_16_offset_240", 16, 4, 16, 240, 0, 1'b1, 2, 60, PaceFull, PaceBursty,
                     1'b0);
    run_offset_frame("width_one_past_offset", 65, 3, 128, 64, 8, 1'b1, 1, 60, PaceRandom,
                     PaceRandom, 1'b0);
    // Abort with the drain of unreached pixels under way, then a clean frame at o = 0
    offset = 90;
    build_frame(128, 3, 64, 20, 1'b1, 1, 30);
    abort_frame("abort_offset");
    offset = 0;
    run_frame("after_abort_offset", 96, 2, 64, 12, 1'b1, 2, 60, PaceRandom, PaceRandom, 1'b0);

    // SGM mode, the total weight of the reference model
    if (tb_sel_model_total_weight() != int'(SgmTotalWeight)) begin
      $error("SgmTotalWeight %0d differs from the reference model's %0d", SgmTotalWeight,
             tb_sel_model_total_weight());
      errors++;
    end
    // Full rate at eight groups on path sums
    run_sgm_frame("sgm_full_rate_128", 272, 3, 128, 0, 0, 1'b1, 0, 30, PaceFull, PaceFull, 1'b1);
    run_sgm_frame("sgm_full_rate_narrow", 64, 3, 128, 16, 4, 1'b1, 2, 50, PaceFull, PaceFull, 1'b1);
    // Every ndisp, random ratios and floors, half of each off
    for (int d = 16; d <= 128; d += 16) begin
      int unsigned sgm_ratio;
      int unsigned sgm_floor;
      sgm_ratio = ($urandom_range(1, 0) == 1) ? 0 : $urandom_range(255, 1);
      sgm_floor = ($urandom_range(1, 0) == 1) ? 0 : $urandom_range(255, 1);
      run_sgm_frame($sformatf("sgm_patterns_d%0d", d), 16 * $urandom_range(12, 1), 2, d, sgm_ratio,
                    sgm_floor, 1'($urandom_range(1, 0)), $urandom_range(7, 0), 70, PaceRandom,
                    PaceRandom, 1'b0);
    end
    // Path sums alone, stalls and gaps
    run_sgm_frame("sgm_paths_d64", 96, 4, 64, 16, 0, 1'b1, 1, 0, PaceRandom, PaceRandom, 1'b0);
    run_sgm_frame("sgm_paths_d128", 160, 3, 128, 0, 2, 1'b1, 3, 0, PaceFull, PaceRandom, 1'b0);
    run_sgm_frame("sgm_bursty_48", 96, 4, 48, 100, 8, 1'b1, 1, 60, PaceBursty, PaceBursty, 1'b0);
    run_sgm_frame("sgm_fast_16", 48, 4, 16, 10, 1, 1'b1, 4, 60, PaceFull, PaceFull, 1'b0);
    run_sgm_frame("sgm_narrow_16x128", 16, 5, 128, 64, 0, 1'b1, 5, 60, PaceRandom, PaceBursty,
                  1'b0);
    run_sgm_frame("sgm_refine_off", 80, 2, 64, 0, 0, 1'b0, 7, 60, PaceRandom, PaceRandom, 1'b0);
    // Minima at the top of the range and sums at their bound
    sgm_only_pattern = SgmLowAtTop;
    run_sgm_frame("sgm_top_d32", 64, 3, 32, 16, 0, 1'b1, 1, 70, PaceRandom, PaceRandom, 1'b0);
    run_sgm_frame("sgm_top_d128", 160, 2, 128, 0, 0, 1'b1, 0, 70, PaceFull, PaceRandom, 1'b0);
    sgm_only_pattern = SgmBound;
    run_sgm_frame("sgm_bound_d48", 64, 2, 48, 1, 1, 1'b1, 2, 80, PaceRandom, PaceRandom, 1'b0);
    sgm_only_pattern = SgmFlat;
    run_sgm_frame("sgm_flat_d16", 48, 3, 16, 16, 0, 1'b1, 0, 80, PaceRandom, PaceRandom, 1'b0);
    sgm_only_pattern = -1;
    // Ties and limits of the uniqueness and margin tests
    run_sgm_directed("sgm_unique_r0", 0, 0);
    run_sgm_directed("sgm_unique_r1", 1, 0);
    run_sgm_directed("sgm_unique_r3", 3, 0);
    run_sgm_directed("sgm_unique_r16", 16, 0);
    run_sgm_directed("sgm_unique_r255", 255, 0);
    run_sgm_directed("sgm_margin_f1_r0", 0, 1);
    run_sgm_directed("sgm_margin_f45_r16", 16, 45);
    run_sgm_directed("sgm_margin_f255_r0", 0, 255);
    run_sgm_directed("sgm_margin_f255_r1", 1, 255);
    // Abort and reset in SGM mode, then clean frames of both modes
    run_sgm_abort("sgm_abort");
    run_sgm_frame("sgm_after_abort", 48, 2, 64, 12, 5, 1'b1, 2, 60, PaceRandom, PaceRandom, 1'b0);
    run_sgm_reset("sgm_reset_mid_frame");
    run_sgm_frame("sgm_after_reset", 64, 3, 96, 30, 0, 1'b1, 1, 60, PaceFull, PaceRandom, 1'b0);
    // Search offset on path sums of the reference model
    offset = 16;
    run_sgm_frame("sgm_offset_16_full_rate", 272, 3, 128, 0, 0, 1'b1, 0, 30, PaceFull, PaceFull,
                  1'b1);
    offset = 1;
    run_sgm_frame("sgm_offset_1", 160, 3, 128, 16, 2, 1'b1, 1, 50, PaceRandom, PaceRandom, 1'b0);
    offset = 127;
    run_sgm_frame("sgm_offset_127", 200, 3, 128, 0, 4, 1'b1, 2, 50, PaceFull, PaceRandom, 1'b0);
    offset = 128;
    run_sgm_frame("sgm_offset_128_full_rate", 288, 3, 128, 20, 0, 1'b1, 3, 40, PaceFull, PaceFull,
                  1'b1);
    offset = 240;
    run_sgm_frame("sgm_offset_240_d16", 272, 3, 16, 10, 1, 1'b1, 1, 60, PaceRandom, PaceRandom,
                  1'b0);
    offset = 160;
    run_sgm_frame("sgm_offset_160_d64", 240, 3, 64, 0, 3, 1'b1, 2, 60, PaceRandom, PaceRandom,
                  1'b0);
    offset = 100;
    run_sgm_frame("sgm_width_below_offset", 64, 3, 48, 16, 0, 1'b1, 1, 60, PaceRandom, PaceFull,
                  1'b0);
    offset = 0;
    margin_floor = 0;
    run_frame("asw_after_sgm", 64, 3, 64, 20, 1'b1, 1, 60, PaceRandom, PaceRandom, 1'b0);

    for (int k = 0; k < CoverPoints; k++) begin
      $display("cover %s: %0d", cover_e'(k), hits[k]);
      if (hits[k] == 0) begin
        $error("cover point %s never hit", cover_e'(k));
        errors++;
      end
    end

    for (int k = 0; k < SgmCoverPoints; k++) begin
      $display("cover %s: %0d", sgm_cover_e'(k), sgm_hits[k]);
      if (sgm_hits[k] == 0) begin
        $error("cover point %s never hit", sgm_cover_e'(k));
        errors++;
      end
    end
    if (sgm_model_errors != 0) begin
      $display("tb_sel: %0d reference model errors in SGM mode", sgm_model_errors);
    end

    if (errors != 0) begin
      $display("tb_sel: FAIL, %0d errors", errors);
      $fatal(1, "tb_sel: FAIL");
    end
    $display("tb_sel: PASS");
    $finish;
  end

endmodule
