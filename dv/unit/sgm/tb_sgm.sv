// Unit testbench of tmk_sgm against the path sum S of the reference model

module tb_sgm;
  import tmk_pkg::*;

  import "DPI-C" function void tb_sgm_model_frame(
    input int width,
    input int height,
    input int levels
  );
  import "DPI-C" function void tb_sgm_model_cost(
    input int index,
    input int cost
  );
  import "DPI-C" function int tb_sgm_model_solve(
    input int p1,
    input int p2
  );
  import "DPI-C" function int tb_sgm_model_sum(input int index);

  // A frame fails on the watchdog after this many cycles a group, plus the base
  localparam int unsigned WatchdogPerGroup = 16;
  localparam int unsigned WatchdogBase = 20_000;
  // Cycles above one a group allowed at full rate over the rows after the first
  localparam int unsigned StartupCycles = 8;
  // Failures printed in full for each frame
  localparam int unsigned ReportLimit = 8;
  // Cycles checked for stray outputs after a frame and after an abort
  localparam int unsigned IdleCycles = 24;

  // Input and output pacing
  typedef enum int {
    InFull,
    InRandom,
    InPixelGap,
    InPeriodic,
    InBursty
  } in_pace_e;

  typedef enum int {
    OutFull,
    OutRandom,
    OutBursty,
    OutRare
  } out_pace_e;

  // Cost vectors of one pixel in SGM mode
  typedef enum int {
    CostUniform,
    CostLow,
    CostFlat,
    CostWalk,
    CostExtreme,
    CostSpike,
    CostValley,
    CostMixed,
    CostStripe
  } cost_e;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Ports of the unit
  tmk_frame_cfg_t cfg;
  logic frame_start;
  logic frame_abort;
  tmk_hgroup_t group_in;
  logic group_valid;
  logic group_ready;
  tmk_hgroup_t group_out;
  logic out_valid;
  logic out_ready;

  // Flips group_valid_i for a moment in mid-cycle to show that ready does not follow it
  logic valid_probe = 1'b0;
  logic dut_valid;

  assign dut_valid = group_valid ^ valid_probe;

  tmk_sgm #(
      .Cfg(TmkDefaultCfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .group_i      (group_in),
      .group_valid_i(dut_valid),
      .group_ready_o(group_ready),
      .group_o      (group_out),
      .group_valid_o(out_valid),
      .group_ready_i(out_ready)
  );

  // Frame under test
  int unsigned seed;
  string frame_name;
  int width;
  int height;
  int ndisp;
  int groups_per_pixel;
  bit sgm;
  int p1;
  int p2;
  byte unsigned cost[];
  tmk_hgroup_t frame_groups[$];
  tmk_hgroup_t expect_groups[$];
  longint take_cycles[$];

  // Driver and monitor state
  in_pace_e in_pace = InFull;
  out_pace_e out_pace = OutFull;
  bit driving = 1'b0;
  int stop_after = -1;
  bit expect_open = 1'b0;
  int sent = 0;
  // Size of the launched frame, apart from the next frame prepared in its last cycle
  int frame_total = 0;
  int seen = 0;
  longint cycle = 0;
  longint launch_cycle = 0;
  longint steady_first = -1;
  longint steady_last = -1;
  longint input_stalls = 0;
  longint latency_min;
  longint latency_max;
  int errors = 0;
  int frame_mismatches = 0;
  int frames_run = 0;
  int gap_period = 1;
  // Gap period of the next frame, random when 0
  int next_gap_period = 0;
  bit in_gap_state = 1'b0;
  int in_run = 0;
  bit out_stall_state = 1'b0;
  int out_run = 0;

  // Ranges of S reached by the expected values
  int unsigned sums_checked = 0;
  int unsigned sums_above_255 = 0;
  int unsigned sums_above_511 = 0;
  int unsigned sum_largest = 0;

  // Disparity of the one zero cost of every pixel in a striped frame
  int stripe_level;

  // Random payloads and configuration
  function automatic tmk_hgroup_t garbage_group();
    logic [511:0] bits;
    for (int i = 0; i < 16; i++) bits[32*i+:32] = $urandom();
    return tmk_hgroup_t'(bits[$bits(tmk_hgroup_t)-1:0]);
  endfunction

  function automatic int pick_penalty();
    case ($urandom_range(
        3, 0
    ))
      0: return 0;
      1: return 127;
      default: return $urandom_range(127, 0);
    endcase
  endfunction

  // Every field the unit does not use gets a random legal value
  function automatic tmk_frame_cfg_t frame_cfg();
    tmk_frame_cfg_t value;
    logic [1023:0] bits;
    for (int i = 0; i < 32; i++) bits[32*i+:32] = $urandom();
    value = tmk_frame_cfg_t'(bits[$bits(tmk_frame_cfg_t)-1:0]);
    value.width = coord_t'(width);
    value.height = coord_t'(height);
    value.ndisp = (DispWidth + 1)'(ndisp);
    value.census_count = CostWidth'($urandom_range(CensusPointCount, 1));
    for (int k = 0; k < CensusPointCount; k++) begin
      value.census_point[k].dx = 3'($urandom_range(6, 0) - 3);
      value.census_point[k].dy = 3'($urandom_range(6, 0) - 3);
    end
    value.ly_base[5:0] = '0;
    value.luv_base[5:0] = '0;
    value.ry_base[5:0] = '0;
    value.mesh_l_base[5:0] = '0;
    value.mesh_r_base[5:0] = '0;
    value.disp_base[5:0] = '0;
    value.conf_base[5:0] = '0;
    value.ly_stride = addr_t'(4096);
    value.luv_stride = addr_t'(4096);
    value.ry_stride = addr_t'(4096);
    value.mesh_l_stride = addr_t'(4096);
    value.mesh_r_stride = addr_t'(4096);
    value.disp_stride = addr_t'(4096);
    value.conf_stride = addr_t'(4096);
    value.sgm_enable = sgm;
    value.sgm_p1 = SgmPenaltyWidth'(p1);
    value.sgm_p2 = SgmPenaltyWidth'(p2);
    return value;
  endfunction

  // Costs of one pixel, each 0 to 24
  task automatic fill_pixel(int base, cost_e pattern);
    int level;
    int centre;
    int slope;
    case (pattern)
      CostLow: begin
        for (int d = 0; d < ndisp; d++) cost[base+d] = 8'($urandom_range(3, 0));
      end
      CostFlat: begin
        level = $urandom_range(CensusPointCount, 0);
        for (int d = 0; d < ndisp; d++) cost[base+d] = 8'(level);
      end
      CostWalk: begin
        level = $urandom_range(CensusPointCount, 0);
        for (int d = 0; d < ndisp; d++) begin
          level = level + $urandom_range(4, 0) - 2;
          if (level < 0) level = 0;
          if (level > CensusPointCount) level = CensusPointCount;
          cost[base+d] = 8'(level);
        end
      end
      CostExtreme: begin
        for (int d = 0; d < ndisp; d++) begin
          cost[base+d] = ($urandom_range(1, 0) == 1) ? 8'(CensusPointCount) : 8'd0;
        end
      end
      CostSpike: begin
        for (int d = 0; d < ndisp; d++) cost[base+d] = 8'($urandom_range(CensusPointCount, 18));
        cost[base+$urandom_range(ndisp-1, 0)] = 8'($urandom_range(4, 0));
      end
      CostValley: begin
        centre = $urandom_range(ndisp - 1, 0);
        slope  = $urandom_range(4, 1);
        for (int d = 0; d < ndisp; d++) begin
          level = slope * ((d > centre) ? d - centre : centre - d) + $urandom_range(1, 0);
          cost[base+d] = 8'((level > CensusPointCount) ? CensusPointCount : level);
        end
      end
      CostStripe: begin
        for (int d = 0; d < ndisp; d++) cost[base+d] = 8'(CensusPointCount);
        cost[base+stripe_level] = 8'd0;
      end
      default: begin
        for (int d = 0; d < ndisp; d++) cost[base+d] = 8'($urandom_range(CensusPointCount, 0));
      end
    endcase
  endtask

  // Input groups of the frame and the groups expected at the output
  task automatic prepare_frame(string name, int w, int h, int d, bit sgm_mode, int penalty1,
                               int penalty2, cost_e costs);
    frame_name = name;
    width = w;
    height = h;
    ndisp = d;
    groups_per_pixel = d / LaneCount;
    sgm = sgm_mode;
    p1 = penalty1;
    p2 = penalty2;
    frame_groups.delete();
    expect_groups.delete();
    cost = new[w * h * d];

    if (sgm) begin
      stripe_level = $urandom_range(d - 1, 0);
      for (int p = 0; p < w * h; p++) begin
        cost_e pattern;
        pattern = costs;
        if (costs == CostMixed) pattern = cost_e'($urandom_range(CostMixed - 1, 0));
        fill_pixel(p * d, pattern);
      end
      tb_sgm_model_frame(w, h, d);
      for (int i = 0; i < w * h * d; i++) tb_sgm_model_cost(i, int'(cost[i]));
      if (tb_sgm_model_solve(p1, p2) != 0) begin
        $display("ERROR %s: the reference model refused the frame", name);
        errors++;
      end
    end

    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        logic inv_left;
        logic inv_right;
        logic [TotalWeightWidth-1:0] total_weight;
        inv_left = $urandom_range(7, 0) == 0;
        inv_right = $urandom_range(7, 0) == 0;
        total_weight = TotalWeightWidth'($urandom());
        if ($urandom_range(15, 0) == 0) total_weight = '1;
        for (int g = 0; g < groups_per_pixel; g++) begin
          tmk_hgroup_t item;
          tmk_hgroup_t want;
          item = '0;
          item.total_weight = total_weight;
          item.group = GroupWidth'(g);
          item.group_last = g == groups_per_pixel - 1;
          item.x = coord_t'(x);
          item.y = coord_t'(y);
          item.inv_left = inv_left;
          item.inv_right = inv_right;
          item.frame_last = (x == w - 1) && (y == h - 1) && (g == groups_per_pixel - 1);
          for (int l = 0; l < LaneCount; l++) begin
            if (sgm) begin
              item.hsum[l] = hsum_t'(cost[(y*w+x)*d+LaneCount*g+l]);
            end else if ($urandom_range(15, 0) == 0) begin
              item.hsum[l] = '1;
            end else begin
              item.hsum[l] = hsum_t'($urandom());
            end
          end
          want = item;
          if (sgm) begin
            want.total_weight = TotalWeightWidth'(SgmTotalWeight);
            for (int l = 0; l < LaneCount; l++) begin
              int unsigned sum;
              sum = tb_sgm_model_sum((y * w + x) * d + LaneCount * g + l);
              want.hsum[l] = hsum_t'(sum);
              sums_checked++;
              if (sum > 255) sums_above_255++;
              if (sum > 511) sums_above_511++;
              if (sum > sum_largest) sum_largest = sum;
            end
          end
          frame_groups.push_back(item);
          expect_groups.push_back(want);
        end
      end
    end
  endtask

  // Input driver: valid and payload are held until taken, garbage when idle
  task automatic offer(int next, bit taken, bit after_last);
    bit go;
    go = driving && next < frame_total && (stop_after < 0 || next <= stop_after);
    case (in_pace)
      InRandom:   go = go && $urandom_range(3, 0) != 0;
      InPixelGap: go = go && !after_last;
      InPeriodic: go = go && !(taken && next % gap_period == 0);
      InBursty: begin
        if (in_run == 0) begin
          in_gap_state = !in_gap_state;
          in_run = in_gap_state ? $urandom_range(30, 1) : $urandom_range(60, 1);
        end
        in_run--;
        go = go && !in_gap_state;
      end
      default: begin
      end
    endcase
    if (go) begin
      group_valid <= 1'b1;
      group_in <= frame_groups[next];
    end else begin
      group_valid <= 1'b0;
      group_in <= garbage_group();
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      group_valid <= 1'b0;
      group_in <= garbage_group();
    end else if (frame_start) begin
      sent <= 0;
      input_stalls <= 0;
      steady_first <= -1;
      steady_last <= -1;
      offer(0, 1'b0, 1'b0);
    end else if (!driving) begin
      group_valid <= 1'b0;
      group_in <= garbage_group();
    end else begin
      bit taken;
      taken = group_valid && group_ready;
      if (group_valid && !group_ready) input_stalls <= input_stalls + 1;
      if (taken) begin
        sent <= sent + 1;
        take_cycles.push_back(cycle);
        if (group_in.y == coord_t'(1) && group_in.x == '0 && group_in.group == '0) begin
          steady_first <= cycle;
        end
        if (group_in.frame_last) steady_last <= cycle;
      end
      if (!group_valid || taken) offer(sent + int'(taken), taken, taken && group_in.group_last);
    end
  end

  // Output pacing, with runs of stalls long enough to fill the unit
  always @(posedge clk) begin
    case (out_pace)
      OutRandom: out_ready <= $urandom_range(2, 0) != 0;
      OutBursty: begin
        if (out_run == 0) begin
          out_stall_state = !out_stall_state;
          out_run = out_stall_state ? $urandom_range(80, 1) : $urandom_range(50, 1);
        end
        out_run--;
        out_ready <= !out_stall_state;
      end
      OutRare:   out_ready <= $urandom_range(9, 0) == 0;
      default:   out_ready <= 1'b1;
    endcase
  end

  // Name, shape, mode, penalties and seed of the frame under test
  function automatic string frame_label();
    return $sformatf(
        "%s (%0dx%0d, ndisp %0d, %s, P1 %0d, P2 %0d, seed %0d)",
        frame_name,
        width,
        height,
        ndisp,
        sgm ? "SGM" : "ASW",
        p1,
        p2,
        seed
    );
  endfunction

  // Every failure counts, the first few of a frame are printed
  function automatic bit report(string message);
    errors++;
    frame_mismatches++;
    if (frame_mismatches <= ReportLimit) $display("%s", message);
    return frame_mismatches <= ReportLimit;
  endfunction

  // Output check, every group in order
  task automatic report_mismatch(tmk_hgroup_t got, tmk_hgroup_t want);
    if (!report(
            $sformatf(
                "MISMATCH %s: pixel (%0d, %0d) group %0d",
                frame_label(),
                want.x,
                want.y,
                want.group)
        ))
      return;
    for (int l = 0; l < LaneCount; l++) begin
      if (got.hsum[l] !== want.hsum[l]) begin
        $display("  lane %0d (d %0d) hsum: expected %0d, actual %0d", l,
                 LaneCount * want.group + l, want.hsum[l], got.hsum[l]);
      end
    end
    if (got.total_weight !== want.total_weight) begin
      $display("  total_weight: expected %0d, actual %0d", want.total_weight, got.total_weight);
    end
    if (got.group !== want.group || got.group_last !== want.group_last ||
        got.frame_last !== want.frame_last) begin
      $display(
          "  group %0d last %0b frame_last %0b: expected, actual group %0d last %0b frame_last %0b",
          want.group, want.group_last, want.frame_last, got.group, got.group_last, got.frame_last);
    end
    if (got.x !== want.x || got.y !== want.y) begin
      $display("  position: expected (%0d, %0d), actual (%0d, %0d)", want.x, want.y, got.x, got.y);
    end
    if (got.inv_left !== want.inv_left || got.inv_right !== want.inv_right) begin
      $display("  invalid flags: expected %0b %0b, actual %0b %0b", want.inv_left, want.inv_right,
               got.inv_left, got.inv_right);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (!expect_open) begin
        void'(report(
            $sformatf(
                "MISMATCH %s: group_valid_o outside a frame, pixel (%0d, %0d) group %0d",
                frame_label(),
                group_out.x,
                group_out.y,
                group_out.group)
        ));
      end else if (out_ready) begin
        seen++;
        if (expect_groups.size() == 0) begin
          void'(report(
              $sformatf(
                  "MISMATCH %s: group beyond the %0d of the frame, pixel (%0d, %0d) group %0d",
                  frame_label(),
                  frame_groups.size(),
                  group_out.x,
                  group_out.y,
                  group_out.group)
          ));
        end else begin
          tmk_hgroup_t want;
          longint latency;
          want = expect_groups.pop_front();
          if (group_out !== want) report_mismatch(group_out, want);
          if (take_cycles.size() != 0) begin
            latency = cycle - take_cycles.pop_front();
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
          end
        end
      end
    end
  end

  // Handshake rules
  property output_held;
    @(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !frame_abort |=>
        (out_valid && $stable(
        group_out
    )) || frame_abort;
  endproperty

  property quiet_in_reset;
    @(posedge clk) !rst_n |-> !out_valid && !group_ready;
  endproperty

  property input_held;
    @(posedge clk) disable iff (!rst_n)
      group_valid && !group_ready && !frame_abort |=> group_valid && $stable(
        group_in
    );
  endproperty

  property start_alone;
    @(posedge clk) disable iff (!rst_n) frame_start |-> !group_valid && !frame_abort;
  endproperty

  assert property (output_held)
  else begin
    void'(report(
          $sformatf("ASSERT %s: group_o or group_valid_o changed while stalled", frame_label())));
  end

  assert property (quiet_in_reset)
  else begin
    void'(report(
          $sformatf("ASSERT %s: group_valid_o or group_ready_o high in reset", frame_label())));
  end

  // Checks of the driver itself
  assert property (input_held)
  else $fatal(1, "tb_sgm: the driver dropped a group before it was taken");

  assert property (start_alone)
  else $fatal(1, "tb_sgm: frame_start_i met a group or an abort");

  // Mid-cycle checks: an asynchronous reset clears the outputs at once, and ready
  // does not move when group_valid_i does
  always @(posedge clk) begin
    logic ready_before;
    #3;
    if (!rst_n) begin
      if (out_valid || group_ready) begin
        void'(report(
            $sformatf(
                "ASSERT %s: group_valid_o or group_ready_o high in reset, mid-cycle", frame_label())
        ));
      end
    end else if (group_valid) begin
      ready_before = group_ready;
      valid_probe  = 1'b1;
      #1;
      if (group_ready !== ready_before) begin
        void'(report($sformatf("ASSERT %s: group_ready_o follows group_valid_i", frame_label())));
      end
      valid_probe = 1'b0;
    end
  end

  // Frame sequence
  task automatic begin_frame(in_pace_e inp, out_pace_e outp);
    in_pace = inp;
    gap_period = (next_gap_period > 0) ? next_gap_period : $urandom_range(23, 1);
    next_gap_period = 0;
    out_pace = outp;
    stop_after = -1;
    seen = 0;
    frame_mismatches = 0;
    take_cycles.delete();
    latency_min  = 64'sh7fff_ffff_ffff_ffff;
    latency_max  = 0;
    launch_cycle = cycle;
    frame_total <= frame_groups.size();
    cfg <= frame_cfg();
    frame_start <= 1'b1;
    driving <= 1'b1;
    expect_open <= 1'b1;
  endtask

  task automatic wait_frame();
    longint limit;
    limit = longint'(WatchdogBase) + longint'(WatchdogPerGroup) * frame_groups.size();
    while (sent != frame_groups.size() || expect_groups.size() != 0) begin
      @(posedge clk);
      if (cycle - launch_cycle > limit) begin
        $display(
            "WATCHDOG %s, %s, %s: %0d of %0d groups taken, %0d outputs missing after %0d cycles",
            frame_label(), in_pace.name(), out_pace.name(), sent, frame_groups.size(),
            expect_groups.size(), cycle - launch_cycle);
        $display("  group_valid_i %0b group_ready_o %0b group_valid_o %0b group_ready_i %0b",
                 group_valid, group_ready, out_valid, out_ready);
        $fatal(1, "tb_sgm: FAIL");
      end
    end
  endtask

  task automatic finish_frame(bit measure, bit idle_after);
    int total;
    total = frame_groups.size();
    // A frame launched back to back keeps the driver on
    if (idle_after) begin
      driving <= 1'b0;
      repeat (IdleCycles) begin
        @(posedge clk);
        if (out_valid) begin
          void'(report(
              $sformatf(
                  "MISMATCH %s: group_valid_o after the last group of the frame", frame_label())
          ));
        end
      end
    end
    if (seen != total) begin
      errors++;
      $display("MISMATCH %s: %0d output groups, expected %0d", frame_label(), seen, total);
    end
    if (frame_mismatches > ReportLimit) begin
      $display("%s: %0d failures in all", frame_name, frame_mismatches);
    end

    // Full rate: one group a cycle over the rows after the first
    if (measure) begin
      longint steady_groups;
      longint span;
      steady_groups = longint'(height) * longint'(width) * longint'(groups_per_pixel) -
          longint'(width) * longint'(groups_per_pixel);
      span = steady_last - steady_first + 1;
      if (steady_first < 0 || steady_last < 0 ||
          span > steady_groups + longint'(StartupCycles)) begin
        errors++;
        $display("RATE %s: %0d groups of rows 1 to %0d taken in %0d cycles, limit %0d",
                 frame_label(), steady_groups, height - 1, span,
                 steady_groups + longint'(StartupCycles));
      end else begin
        $display("%s: %0d groups of rows 1 to %0d taken in %0d cycles", frame_name, steady_groups,
                 height - 1, span);
      end
    end

    // Rate below eight groups, reported only
    if (!measure && in_pace == InFull && out_pace == OutFull && steady_first >= 0 &&
        steady_last >= 0) begin
      $display("%s: rows 1 to %0d at %0d groups a pixel took %0d cycles for %0d pixels", frame_name,
               height - 1, groups_per_pixel, steady_last - steady_first + 1, (height - 1) * width);
    end

    // ASW mode passes through at a fixed latency while the output is always ready
    if (!sgm && out_pace == OutFull && latency_min != latency_max) begin
      errors++;
      $display("LATENCY %s: ASW latency varies from %0d to %0d cycles", frame_label(), latency_min,
               latency_max);
    end
    frames_run++;
    $display("%s: %0d groups in %0d cycles, latency %0d to %0d, %0d input stalls", frame_label(),
             total, cycle - launch_cycle, latency_min, latency_max, input_stalls);
  endtask

  // One frame from launch to its last output. Without idle_after the next frame
  // launches in the cycle after this one's last output.
  task automatic run_frame(string name, int w, int h, int d, bit sgm_mode, int penalty1,
                           int penalty2, cost_e costs, in_pace_e inp, out_pace_e outp, bit measure,
                           bit idle_after);
    prepare_frame(name, w, h, d, sgm_mode, penalty1, penalty2, costs);
    begin_frame(inp, outp);
    @(posedge clk);
    frame_start <= 1'b0;
    wait_frame();
    finish_frame(measure, idle_after);
  endtask

  // Abort between two groups of one pixel, at_pixel in raster order or at random
  // below row 0 for -1. With hold_input the input stops after the chosen group, so
  // the abort meets an idle input; otherwise the next group is offered in the abort
  // cycle. gap is the number of idle cycles before the next launch.
  task automatic run_abort(string name, int w, int h, int d, bit sgm_mode, int at_pixel,
                           bit hold_input, in_pace_e inp, out_pace_e outp, int gap);
    int pixel;
    int target;
    prepare_frame(name, w, h, d, sgm_mode, pick_penalty(), pick_penalty(), CostMixed);
    if (groups_per_pixel < (hold_input ? 2 : 3)) begin
      $fatal(1, "tb_sgm: %s has too few groups a pixel for an abort inside one", name);
    end
    pixel  = (at_pixel < 0) ? w + $urandom_range(w * (h - 1) - 2, 1) : at_pixel;
    target = pixel * groups_per_pixel + $urandom_range(groups_per_pixel - 2, 0);
    begin_frame(inp, outp);
    if (hold_input) stop_after = target;
    @(posedge clk);
    frame_start <= 1'b0;
    if (hold_input) begin
      do @(posedge clk); while (sent <= target);
      repeat ($urandom_range(3, 0)) @(posedge clk);
    end else begin
      do begin
        @(posedge clk);
      end while (sent < target || sent % groups_per_pixel == 0 ||
                 sent % groups_per_pixel == groups_per_pixel - 1);
    end
    $display("%s: abort after %0d of %0d groups, pixel (%0d, %0d), %0d outputs, input valid %0b",
             frame_label(), sent, frame_groups.size(), (sent / groups_per_pixel) % w,
             (sent / groups_per_pixel) / w, seen, group_valid);
    frame_abort <= 1'b1;
    driving <= 1'b0;
    @(posedge clk);
    frame_abort <= 1'b0;
    expect_open <= 1'b0;
    stop_after = -1;
    repeat (gap) @(posedge clk);
    expect_groups.delete();
    frames_run++;
  endtask

  // Reset in mid-frame, asserted between clock edges, after at_group groups or at
  // random past the first third for -1. The next frame launches in the first cycle
  // after the reset ends and its first group follows at once.
  task automatic run_reset(string name, int w, int h, int d, bit sgm_mode, int at_group,
                           out_pace_e outp, string next_name, int next_w, int next_h, int next_d,
                           bit next_sgm, out_pace_e next_out, bit next_measure);
    int target;
    prepare_frame(name, w, h, d, sgm_mode, pick_penalty(), pick_penalty(), CostMixed);
    target = (at_group < 0) ? $urandom_range(frame_groups.size() - 2 * groups_per_pixel,
                                             frame_groups.size() / 3) : at_group;
    begin_frame(InRandom, outp);
    @(posedge clk);
    frame_start <= 1'b0;
    do @(posedge clk); while (sent < target);
    #2;
    $display("%s: %0dx%0d ndisp %0d %s, reset after %0d of %0d groups, %0d outputs", name, w, h, d,
             sgm ? "SGM" : "ASW", sent, frame_groups.size(), seen);
    rst_n <= 1'b0;
    driving <= 1'b0;
    expect_open <= 1'b0;
    repeat ($urandom_range(4, 1)) @(posedge clk);
    frames_run++;

    prepare_frame(next_name, next_w, next_h, next_d, next_sgm, pick_penalty(), pick_penalty(),
                  CostMixed);
    rst_n <= 1'b1;
    begin_frame(InFull, next_out);
    @(posedge clk);
    frame_start <= 1'b0;
    wait_frame();
    finish_frame(next_measure, 1'b1);
  endtask

  // A frame of random shape, mode, penalties and pacing
  task automatic run_random_frame(string name, bit idle_after);
    int d;
    d = LaneCount * $urandom_range(8, 1);
    run_frame(name, LaneCount * $urandom_range(12, 1), $urandom_range(4, 2), d, $urandom_range(3, 0
              ) != 0, pick_penalty(), pick_penalty(), CostMixed, in_pace_e'($urandom_range(
              InBursty, InFull)), out_pace_e'($urandom_range(OutRare, OutFull)), 1'b0, idle_after);
  endtask

  initial begin
    int p;
    frame_name = "initial_reset";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cfg = '0;
    frame_start = 1'b0;
    frame_abort = 1'b0;
    group_valid = 1'b0;
    group_in = '0;
    out_ready = 1'b0;
    #1 rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Full rate at 128 levels, the widest frame once
    run_frame("sgm_full_rate_1280", 1280, 3, 128, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InFull, OutFull, 1'b1, 1'b1);
    run_frame("sgm_full_rate_256", 256, 4, 128, 1'b1, $urandom_range(40, 1), $urandom_range(127, 41
              ), CostValley, InFull, OutFull, 1'b1, 1'b1);
    run_frame("asw_full_rate_256", 256, 3, 128, 1'b0, 0, 0, CostMixed, InFull, OutFull, 1'b1, 1'b1);
    run_frame("sgm_gaps_1280", 1280, 2, 128, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InRandom, OutRandom, 1'b0, 1'b1);
    run_frame("sgm_narrow_1280", 1280, 2, LaneCount * $urandom_range(7, 1), 1'b1, pick_penalty(),
              pick_penalty(), CostMixed, InPeriodic, OutRandom, 1'b0, 1'b1);

    // Full rate below eight groups, where the unit may hold groups off
    for (int g = 1; g <= 7; g++) begin
      run_frame($sformatf("sgm_rate_g%0d", g), 64, 3, LaneCount * g, 1'b1, pick_penalty(),
                pick_penalty(), CostMixed, InFull, OutFull, 1'b0, 1'b1);
    end

    // Every group count, random gaps and stalls
    for (int g = 1; g <= 8; g++) begin
      run_frame($sformatf("sgm_g%0d", g), LaneCount * $urandom_range(10, 1), $urandom_range(5, 2),
                LaneCount * g, 1'b1, pick_penalty(), pick_penalty(), CostMixed, InRandom, OutRandom,
                1'b0, 1'b1);
    end

    // Penalties at their limits, P1 above P2, and sums up to their bound
    run_frame("sgm_p0_p0", 48, 3, LaneCount * $urandom_range(8, 1), 1'b1, 0, 0, CostMixed, InRandom,
              OutRandom, 1'b0, 1'b1);
    run_frame("sgm_p127_p127", 32, 4, LaneCount * $urandom_range(8, 1), 1'b1, 127, 127, CostMixed,
              InRandom, OutRandom, 1'b0, 1'b1);
    run_frame("sgm_p127_p0", 64, 3, LaneCount * $urandom_range(8, 1), 1'b1, 127, 0, CostMixed,
              InFull, OutRandom, 1'b0, 1'b1);
    run_frame("sgm_p0_p127", 48, 3, LaneCount * $urandom_range(8, 1), 1'b1, 0, 127, CostValley,
              InRandom, OutFull, 1'b0, 1'b1);
    p = $urandom_range(100, 0);
    run_frame("sgm_p1_above_p2", 64, 3, LaneCount * $urandom_range(8, 1), 1'b1, $urandom_range(
              127, p + 1), p, CostMixed, InRandom, OutRandom, 1'b0, 1'b1);
    run_frame("sgm_large_sums", 64, 4, 128, 1'b1, 127, 127, CostSpike, InPeriodic, OutRandom, 1'b0,
              1'b1);
    run_frame("sgm_sum_bound", 32, 10, LaneCount * $urandom_range(8, 1), 1'b1, 127, 127, CostStripe,
              InRandom, OutRandom, 1'b0, 1'b1);

    // One idle input cycle after every pixel, or after every few groups
    run_frame("sgm_pixel_gap_g8", 128, 3, 128, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InPixelGap, OutFull, 1'b0, 1'b1);
    run_frame("sgm_pixel_gap_g1", 64, 4, 16, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InPixelGap, OutFull, 1'b0, 1'b1);
    run_frame("sgm_pixel_gap_g3", 80, 3, 48, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InPixelGap, OutRandom, 1'b0, 1'b1);
    for (int g = 2; g <= 8; g += 2) begin
      run_frame($sformatf("sgm_pixel_gap_g%0d", g), LaneCount * $urandom_range(8, 2), 3,
                LaneCount * g, 1'b1, pick_penalty(), pick_penalty(), CostMixed, InPixelGap,
                g == 8 ? OutRandom : OutFull, 1'b0, 1'b1);
    end
    for (int k = 1; k <= 4; k++) begin
      next_gap_period = (k == 4) ? 0 : k;
      run_frame($sformatf("sgm_periodic_gap_%0d", k), LaneCount * $urandom_range(8, 2), 3,
                LaneCount * $urandom_range(8, 1), 1'b1, pick_penalty(), pick_penalty(), CostMixed,
                InPeriodic, OutFull, 1'b0, 1'b1);
    end

    // Long output stalls and input bursts
    run_frame("sgm_stall_bursty", 192, 3, 128, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InFull, OutBursty, 1'b0, 1'b1);
    run_frame("sgm_stall_rare", 64, 2, 64, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InRandom, OutRare, 1'b0, 1'b1);
    run_frame("sgm_gaps_bursty", 96, 3, 96, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InBursty, OutRandom, 1'b0, 1'b1);
    run_frame("sgm_height_16", 32, 16, 64, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InRandom, OutRandom, 1'b0, 1'b1);

    // ASW mode at several group counts
    run_frame("asw_g1", 48, 3, 16, 1'b0, 0, 0, CostMixed, InRandom, OutFull, 1'b0, 1'b1);
    run_frame("asw_g5", 64, 2, 80, 1'b0, pick_penalty(), pick_penalty(), CostMixed, InBursty,
              OutBursty, 1'b0, 1'b1);
    run_frame("asw_g8", 96, 3, 128, 1'b0, pick_penalty(), pick_penalty(), CostMixed, InPixelGap,
              OutRandom, 1'b0, 1'b1);

    // Mode and size changes, each frame launched in the cycle after the last output of
    // the one before, the last at full rate
    run_frame("mode_asw_a", 64, 3, 64, 1'b0, pick_penalty(), pick_penalty(), CostMixed, InRandom,
              OutFull, 1'b0, 1'b0);
    run_frame("mode_sgm_b", 96, 3, 128, 1'b1, pick_penalty(), pick_penalty(), CostMixed, InFull,
              OutRandom, 1'b0, 1'b0);
    run_frame("mode_asw_c", 48, 2, 32, 1'b0, pick_penalty(), pick_penalty(), CostMixed, InFull,
              OutFull, 1'b0, 1'b0);
    run_frame("mode_sgm_d", 32, 4, 80, 1'b1, pick_penalty(), pick_penalty(), CostMixed, InRandom,
              OutRandom, 1'b0, 1'b0);
    run_frame("mode_sgm_e", 160, 3, 48, 1'b1, pick_penalty(), pick_penalty(), CostMixed, InPeriodic,
              OutBursty, 1'b0, 1'b0);
    run_frame("mode_sgm_f", 16, 3, 128, 1'b1, pick_penalty(), pick_penalty(), CostMixed, InRandom,
              OutFull, 1'b0, 1'b0);
    run_frame("mode_sgm_g", 144, 3, 128, 1'b1, pick_penalty(), pick_penalty(), CostMixed, InFull,
              OutFull, 1'b1, 1'b1);

    // Aborts between two groups of one pixel, each followed by a clean frame
    run_abort("abort_idle_input", 128, 3, 128, 1'b1, -1, 1'b1, InRandom, OutRandom, $urandom_range(
              IdleCycles, 2));
    run_frame("after_abort_idle_input", 64, 3, 96, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InFull, OutRandom, 1'b0, 1'b1);
    run_abort("abort_busy", 96, 3, 128, 1'b1, -1, 1'b0, InFull, OutRare, 1);
    run_frame("after_abort_busy", 48, 3, 128, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InFull, OutFull, 1'b1, 1'b1);
    run_abort("abort_row0", 80, 3, 64, 1'b1, $urandom_range(78, 1), 1'b1, InFull, OutFull, 1);
    run_frame("after_abort_row0", 80, 3, 64, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InRandom, OutRandom, 1'b0, 1'b1);
    run_abort("abort_first_group", 64, 3, 32, 1'b1, 0, 1'b1, InFull, OutFull, 1);
    run_frame("after_abort_first_group", 64, 3, 32, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InFull, OutRandom, 1'b0, 1'b1);
    run_abort("abort_asw", 64, 3, 64, 1'b0, -1, 1'b0, InRandom, OutBursty, 2);
    run_frame("after_abort_asw", 64, 2, 32, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InRandom, OutRandom, 1'b0, 1'b1);
    run_abort("abort_g2", 32, 3, 32, 1'b1, -1, 1'b1, InRandom, OutRandom, $urandom_range(6, 1));
    run_frame("after_abort_g2", 128, 3, 128, 1'b1, pick_penalty(), pick_penalty(), CostMixed,
              InFull, OutFull, 1'b1, 1'b1);

    // Resets in mid-frame, each followed by a clean frame
    run_reset("reset_sgm", 128, 4, 128, 1'b1, -1, OutRandom, "after_reset_sgm", 80, 3, 112, 1'b1,
              OutRandom, 1'b0);
    run_reset("reset_sgm_row0", 96, 3, 64, 1'b1, $urandom_range(300, 4), OutRare,
              "after_reset_sgm_row0", 128, 3, 128, 1'b1, OutFull, 1'b1);
    run_reset("reset_asw", 64, 3, 96, 1'b0, -1, OutBursty, "after_reset_asw", 48, 3, 48, 1'b1,
              OutRandom, 1'b0);

    // Random shapes, some back to back
    for (int k = 0; k < 12; k++) begin
      run_random_frame($sformatf("random_%0d", k), $urandom_range(1, 0) == 1 || k == 11);
    end

    $display("sums: %0d checked, %0d above 255, %0d above 511, largest %0d", sums_checked,
             sums_above_255, sums_above_511, sum_largest);
    if (sums_above_255 == 0 || sums_above_511 == 0 || sum_largest != SgmSumBound) begin
      errors++;
      $display("COVER expected sums miss the range above 255, above 511 or the bound %0d",
               SgmSumBound);
    end

    if (errors != 0) begin
      $display("tb_sgm: FAIL, %0d errors in %0d frames, seed %0d", errors, frames_run, seed);
      $fatal(1, "tb_sgm: FAIL");
    end
    $display("tb_sgm: PASS, %0d frames, seed %0d", frames_run, seed);
    $finish;
  end

endmodule
