// Aggregation unit testbench
//
// tmk_vagg feeds tmk_hagg, driven by random column packets that keep the
// column-step order, with random input gaps and output stalls. The vertical
// groups between the units and the horizontal groups at the end are compared
// with V, H and the weight sums Sv and Wt computed here from the formulas.
// In SGM mode both units take weight code 1 at the centre and 0 elsewhere, so
// V is the cost C of the centre row and H is V of the centre column. With a
// search offset o, lane l of group g holds window index k = 16g + l, the
// disparity o + k.
module tb_agg;
  import tmk_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam tmk_cfg_t Cfg = TmkDefaultCfg;
  localparam int Half = HalfWindowSize;
  localparam int MaxErrors = 10;
  localparam int WatchdogCycles = 100000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Frame control and streams
  tmk_frame_cfg_t cfg;
  logic           frame_start;
  logic           frame_abort;
  tmk_col_pkt_t   pkt;
  logic           pkt_valid;
  logic           pkt_ready;
  tmk_vgroup_t    vgroup;
  logic           vgroup_valid;
  logic           vgroup_ready;
  tmk_hgroup_t    hgroup;
  logic           hgroup_valid;
  logic           hgroup_ready;

  tmk_vagg #(
      .Cfg(Cfg)
  ) u_vagg (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .pkt_i        (pkt),
      .pkt_valid_i  (pkt_valid),
      .pkt_ready_o  (pkt_ready),
      .group_o      (vgroup),
      .group_valid_o(vgroup_valid),
      .group_ready_i(vgroup_ready)
  );

  tmk_hagg #(
      .Cfg(Cfg)
  ) u_hagg (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .frame_start_i(frame_start),
      .frame_abort_i(frame_abort),
      .group_i      (vgroup),
      .group_valid_i(vgroup_valid),
      .group_ready_o(vgroup_ready),
      .group_o      (hgroup),
      .group_valid_o(hgroup_valid),
      .group_ready_i(hgroup_ready)
  );

  // Frame under test
  tmk_col_pkt_t packets[$];
  int vref[][];
  int column_weight[];
  tmk_vgroup_t expected_v[$];
  tmk_hgroup_t expected_h[$];
  int in_gap_percent;
  int stall_percent;
  int errors = 0;
  int cycle = 0;

  bit sgm = 1'b0;
  int offset = 0;

  // Weight codes that the units apply in the current mode
  function automatic wcode_t vertical_code(tmk_col_pkt_t p, int j);
    if (!sgm) return p.wv[j];
    return (j == Half) ? wcode_t'(1) : wcode_t'(0);
  endfunction

  function automatic wcode_t horizontal_code(tmk_col_pkt_t p, int i);
    if (!sgm) return p.side.wh[i];
    return (i == Half) ? wcode_t'(1) : wcode_t'(0);
  endfunction

  function automatic int weight_of(wcode_t code);
    return (code == 0) ? 0 : 1 << (code - 1);
  endfunction

  function automatic code_t random_code(int points);
    code_t mask = code_t'((1 << points) - 1);
    return code_t'($urandom) & mask;
  endfunction

  function automatic wcode_t random_weight();
    return ($urandom_range(99) < 20) ? wcode_t'(0) : wcode_t'($urandom_range(7, 1));
  endfunction

  // Column steps of one frame and the sums they must produce
  task automatic build_frame(int width, int height, int ndisp, int points);
    int steps = width * height + Half;
    int groups = ndisp / LaneCount;
    packets.delete();
    expected_v.delete();
    expected_h.delete();
    vref = new[steps];
    column_weight = new[steps];

    for (int k = 0; k < steps; k++) begin
      tmk_col_pkt_t p = '0;
      int y = (k < width * height) ? k / width : height - 1;
      int xc = (k < width * height) ? k % width : width + k - width * height;
      p.phantom = k >= width * height;
      p.xc = coord_t'(xc);
      p.y = coord_t'(y);
      for (int j = 0; j < WindowSize; j++) begin
        int row = y - Half + j;
        // Rows outside the frame carry codes that must not count. A phantom
        // step gets weights too, to show that they are ignored.
        if (p.phantom) begin
          p.code_left[j] = code_t'($urandom);
          p.code_right[j] = code_t'($urandom);
          p.wv[j] = random_weight();
        end else if (row < 0 || row >= height) begin
          p.code_left[j] = code_t'($urandom);
          p.code_right[j] = code_t'($urandom);
          p.wv[j] = '0;
        end else begin
          p.code_left[j] = random_code(points);
          p.code_right[j] = random_code(points);
          p.wv[j] = random_weight();
        end
      end
      p.side.out_valid = k >= Half;
      if (p.side.out_valid) begin
        int out = k - Half;
        p.side.out_x = coord_t'(out % width);
        p.side.out_y = coord_t'(out / width);
        for (int i = 0; i < WindowSize; i++) begin
          int column = out % width - Half + i;
          p.side.wh[i] = (column < 0 || column >= width) ? wcode_t'(0) : random_weight();
        end
      end else begin
        for (int i = 0; i < WindowSize; i++) begin
          p.side.wh[i] = wcode_t'($urandom_range(7));
        end
      end
      p.side.inv_left   = 1'($urandom);
      p.side.inv_right  = 1'($urandom);
      p.side.frame_last = k == steps - 1;
      packets.push_back(p);
    end

    // Vertical sums from the cost formula, right codes taken from the step of column x - o - k
    for (int k = 0; k < steps; k++) begin
      int xc = int'(packets[k].xc);
      int y = int'(packets[k].y);
      vref[k] = new[ndisp];
      column_weight[k] = 0;
      for (int j = 0; j < WindowSize; j++) begin
        if (!packets[k].phantom) column_weight[k] += weight_of(vertical_code(packets[k], j));
      end
      for (int index = 0; index < ndisp; index++) begin
        int sum = 0;
        int right = xc - offset - index;
        for (int j = 0; j < WindowSize; j++) begin
          int cost;
          if (packets[k].phantom || vertical_code(packets[k], j) == 0) continue;
          if (right < 0) begin
            cost = points;
          end else begin
            cost = $countones(packets[k].code_left[j] ^ packets[y*width+right].code_right[j]);
          end
          sum += cost * weight_of(vertical_code(packets[k], j));
        end
        vref[k][index] = sum;
      end
      for (int g = 0; g < groups; g++) begin
        tmk_vgroup_t v;
        for (int l = 0; l < LaneCount; l++) begin
          v.vsum[l] = vsum_t'(vref[k][LaneCount*g+l]);
        end
        v.col_weight = ColWeightWidth'(column_weight[k]);
        v.group = GroupWidth'(g);
        v.group_last = g == groups - 1;
        v.side = packets[k].side;
        expected_v.push_back(v);
      end
    end

    // Horizontal sums over the columns of the output row
    for (int k = Half; k < steps; k++) begin
      int x = int'(packets[k].side.out_x);
      int y = int'(packets[k].side.out_y);
      longint total = 0;
      for (int i = 0; i < WindowSize; i++) begin
        if (horizontal_code(packets[k], i) == 0) continue;
        total += longint'(column_weight[y*width+x-Half+i]) * weight_of(
            horizontal_code(packets[k], i)
        );
      end
      for (int g = 0; g < groups; g++) begin
        tmk_hgroup_t h;
        h.total_weight = TotalWeightWidth'(total);
        for (int l = 0; l < LaneCount; l++) begin
          longint sum = 0;
          for (int i = 0; i < WindowSize; i++) begin
            if (horizontal_code(packets[k], i) == 0) continue;
            sum += longint'(vref[y*width+x-Half+i][LaneCount*g+l]) * weight_of(
                horizontal_code(packets[k], i)
            );
          end
          h.hsum[l] = hsum_t'(sum);
        end
        h.group = GroupWidth'(g);
        h.group_last = g == groups - 1;
        h.x = coord_t'(x);
        h.y = coord_t'(y);
        h.inv_left = packets[k].side.inv_left;
        h.inv_right = packets[k].side.inv_right;
        h.frame_last = packets[k].side.frame_last;
        expected_h.push_back(h);
      end
    end
  endtask

  // Packet driver: holds valid and payload until ready
  int   sent;
  logic driving = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || frame_start || frame_abort) begin
      pkt_valid <= 1'b0;
      sent <= 0;
    end else begin
      int next;
      next = sent + int'(pkt_valid && pkt_ready);
      sent <= next;
      if (pkt_valid && !pkt_ready) begin
        pkt_valid <= 1'b1;
      end else if (driving && next < packets.size() && $urandom_range(99) >= in_gap_percent) begin
        pkt_valid <= 1'b1;
        pkt <= packets[next];
      end else begin
        pkt_valid <= 1'b0;
      end
    end
  end

  // Checkers and the output stall
  int v_seen;
  int h_seen;
  int h_first_cycle;
  int h_last_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    hgroup_ready <= $urandom_range(99) >= stall_percent;
    if (frame_start) begin
      v_seen <= 0;
      h_seen <= 0;
    end else if (rst_n) begin
      if (frame_abort && (vgroup_valid || hgroup_valid)) begin
        errors++;
        $error("MISMATCH: valid output while aborting");
      end
      if (vgroup_valid && vgroup_ready) begin
        if (expected_v.size() == 0) begin
          errors++;
          $error("MISMATCH: unexpected vertical group");
        end else begin
          tmk_vgroup_t want;
          want = expected_v.pop_front();
          if (vgroup !== want) begin
            errors++;
            $error("MISMATCH: vertical group %0d for output (%0d, %0d): group %0d/%0d, Sv %0d/%0d",
                   v_seen, want.side.out_x, want.side.out_y, vgroup.group, want.group,
                   vgroup.col_weight, want.col_weight);
            for (int l = 0; l < LaneCount; l++) begin
              if (vgroup.vsum[l] !== want.vsum[l]) begin
                $display("  lane %0d: got %0d, expected %0d", l, vgroup.vsum[l], want.vsum[l]);
              end
            end
          end
        end
        v_seen <= v_seen + 1;
      end
      if (hgroup_valid && hgroup_ready) begin
        if (expected_h.size() == 0) begin
          errors++;
          $error("MISMATCH: unexpected horizontal group");
        end else begin
          tmk_hgroup_t want;
          want = expected_h.pop_front();
          if (hgroup !== want) begin
            errors++;
            $error(
                "MISMATCH: horizontal group at (%0d, %0d) group %0d: got (%0d, %0d) group %0d, Wt %0d/%0d",
                want.x, want.y, want.group, hgroup.x, hgroup.y, hgroup.group, hgroup.total_weight,
                want.total_weight);
            for (int l = 0; l < LaneCount; l++) begin
              if (hgroup.hsum[l] !== want.hsum[l]) begin
                $display("  lane %0d: got %0d, expected %0d", l, hgroup.hsum[l], want.hsum[l]);
              end
            end
          end
        end
        if (h_seen == 0) h_first_cycle <= cycle;
        h_last_cycle <= cycle;
        h_seen <= h_seen + 1;
      end
      if (errors >= MaxErrors) $fatal(1, "MISMATCH: too many errors");
    end
  end

  // One frame from frame start to its last horizontal group
  // At an offset the delay takes a read and a write slot per step, so one
  // group per step takes two cycles a step
  task automatic run_frame(string name, int width, int height, int ndisp, int points, int gap,
                           int stall, bit check_rate, int search_offset = 0);
    int h_total;
    int start_cycle;
    int period;
    offset = search_offset;
    period = (search_offset != 0 && ndisp == LaneCount) ? 2 : 1;
    build_frame(width, height, ndisp, points);
    h_total = expected_h.size();
    @(posedge clk);
    cfg <= '0;
    cfg.width <= coord_t'(width);
    cfg.height <= coord_t'(height);
    cfg.ndisp <= (DispWidth + 1)'(ndisp);
    cfg.census_count <= CostWidth'(points);
    cfg.sgm_enable <= sgm;
    cfg.search_offset <= SearchOffsetWidth'(search_offset);
    in_gap_percent <= gap;
    stall_percent <= stall;
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    driving <= 1'b1;
    start_cycle = cycle;
    while (expected_h.size() != 0 || expected_v.size() != 0) begin
      @(posedge clk);
      if (cycle - start_cycle > WatchdogCycles) begin
        $fatal(1, "WATCHDOG: frame %s stuck with %0d vertical and %0d horizontal groups left",
               name, expected_v.size(), expected_h.size());
      end
    end
    driving <= 1'b0;
    repeat (20) @(posedge clk);
    if (check_rate && h_last_cycle - h_first_cycle + 1 > period * h_total) begin
      errors++;
      $error("MISMATCH: frame %s took %0d cycles for %0d groups", name,
             h_last_cycle - h_first_cycle + 1, h_total);
    end
    $display(
        "frame %s: %0dx%0d, %0d levels, offset %0d, %0d points, %0d horizontal groups in %0d cycles",
        name, width, height, ndisp, search_offset, points, h_total,
        h_last_cycle - h_first_cycle + 1);
  endtask

  // A frame cut by an abort after a number of packets
  task automatic abort_frame(int width, int height, int ndisp, int points, int packets_before,
                             int search_offset = 0);
    offset = search_offset;
    build_frame(width, height, ndisp, points);
    @(posedge clk);
    cfg <= '0;
    cfg.width <= coord_t'(width);
    cfg.height <= coord_t'(height);
    cfg.ndisp <= (DispWidth + 1)'(ndisp);
    cfg.census_count <= CostWidth'(points);
    cfg.sgm_enable <= sgm;
    cfg.search_offset <= SearchOffsetWidth'(search_offset);
    in_gap_percent <= 10;
    stall_percent <= 30;
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    driving <= 1'b1;
    while (sent < packets_before) @(posedge clk);
    frame_abort <= 1'b1;
    driving <= 1'b0;
    @(posedge clk);
    expected_v.delete();
    expected_h.delete();
    repeat (4) @(posedge clk);
    frame_abort <= 1'b0;
    repeat (4) @(posedge clk);
    $display("frame aborted after %0d packets", packets_before);
  endtask

  // A frame cut by the start of the next one after a number of packets. The
  // flush drops every output of the cut frame, and the next frame follows.
  task automatic restart_frame(int width, int height, int ndisp, int points, int packets_before,
                               int search_offset);
    offset = search_offset;
    build_frame(width, height, ndisp, points);
    @(posedge clk);
    cfg <= '0;
    cfg.width <= coord_t'(width);
    cfg.height <= coord_t'(height);
    cfg.ndisp <= (DispWidth + 1)'(ndisp);
    cfg.census_count <= CostWidth'(points);
    cfg.sgm_enable <= sgm;
    cfg.search_offset <= SearchOffsetWidth'(search_offset);
    in_gap_percent <= 10;
    stall_percent <= 30;
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    driving <= 1'b1;
    while (sent < packets_before) @(posedge clk);
    frame_start <= 1'b1;
    driving <= 1'b0;
    @(posedge clk);
    frame_start <= 1'b0;
    expected_v.delete();
    expected_h.delete();
    $display("frame restarted after %0d packets", packets_before);
  endtask

  // Largest offset that leaves the window inside the range
  function automatic int random_offset(int ndisp);
    int top = SearchRange - ndisp;
    case ($urandom_range(
        3
    ))
      0: return 0;
      1: return top;
      default: return $urandom_range(top);
    endcase
  endfunction

  int offset_list[] = '{0, 1, 2, 15, 16, 17, 127, 128};

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("tb_seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    frame_start = 1'b0;
    frame_abort = 1'b0;
    cfg = '0;
    in_gap_percent = 0;
    stall_percent = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Full rate at 128 levels, wider than the right window
    run_frame("full_rate", 144, 2, 128, 24, 0, 0, 1'b1);

    // Full rate at 16 levels, one group per step
    run_frame("full_rate_16", 64, 2, 16, 9, 0, 0, 1'b1);

    // Stalls on both sides
    run_frame("stalls", 160, 2, 128, 24, 30, 30, 1'b0);

    // Narrow frame, so the horizontal window spans rows
    run_frame("narrow", 16, 3, 16, 6, 20, 20, 1'b0);

    // Abort in the middle of a row, then a clean frame
    abort_frame(48, 2, 64, 12, 70);
    run_frame("after_abort", 48, 2, 64, 12, 10, 10, 1'b0);

    // Random shapes
    for (int n = 0; n < 12; n++) begin
      int width;
      int ndisp;
      int points;
      width  = 16 * $urandom_range(12, 1);
      ndisp  = 16 * $urandom_range(8, 1);
      points = $urandom_range(24, 1);
      run_frame($sformatf("random%0d", n), width, $urandom_range(3, 1), ndisp, points,
                $urandom_range(40), $urandom_range(40), 1'b0);
    end

    // SGM mode: full rate, stalls, a narrow frame, an abort and random shapes
    sgm = 1'b1;
    run_frame("sgm_full_rate", 144, 2, 128, 24, 0, 0, 1'b1);
    run_frame("sgm_stalls", 96, 2, 64, 24, 30, 30, 1'b0);
    run_frame("sgm_narrow", 16, 3, 16, 6, 20, 20, 1'b0);
    abort_frame(48, 2, 64, 12, 70);
    run_frame("sgm_after_abort", 48, 2, 64, 12, 10, 10, 1'b0);
    for (int n = 0; n < 4; n++) begin
      run_frame($sformatf("sgm_random%0d", n), 16 * $urandom_range(12, 1), $urandom_range(3, 1),
                16 * $urandom_range(8, 1), $urandom_range(24, 1), $urandom_range(40),
                $urandom_range(40), 1'b0);
    end

    // Back to ASW mode
    sgm = 1'b0;
    run_frame("asw_after_sgm", 64, 2, 32, 12, 10, 10, 1'b0);

    // Search offset at full rate, one group a cycle at G = 8 and one group in
    // two cycles at G = 1
    run_frame("offset_full_rate", 160, 2, 128, 24, 0, 0, 1'b1, 17);
    run_frame("offset_full_rate_top", 272, 2, 128, 24, 0, 0, 1'b1, 128);
    run_frame("offset_full_rate_16", 64, 2, 16, 9, 0, 0, 1'b1, 1);

    // Offsets around the lane, slot and window boundaries at G = 8 and G = 1,
    // with output backpressure
    foreach (offset_list[n]) begin
      run_frame($sformatf("offset%0d_g8", offset_list[n]), 16 * ((offset_list[n] + 159) / 16), 2,
                128, 24, 20, 30, 1'b0, offset_list[n]);
      run_frame($sformatf("offset%0d_g1", offset_list[n]), 16 * ((offset_list[n] + 47) / 16), 2, 16,
                24, 20, 30, 1'b0, offset_list[n]);
    end

    // Top of the range at 16 and 64 levels
    run_frame("offset240_16", 288, 2, 16, 20, 20, 30, 1'b0, 240);
    run_frame("offset160_64", 256, 2, 64, 20, 20, 30, 1'b0, 160);

    // Frames no wider than the offset, where no column has a candidate
    run_frame("offset_width_equal", 64, 2, 128, 24, 10, 30, 1'b0, 64);
    run_frame("offset_width_below", 32, 3, 16, 24, 10, 30, 1'b0, 200);

    // Restart and abort in mid-frame with an offset, each followed by a
    // frame at another offset
    restart_frame(160, 2, 128, 24, 200, 33);
    run_frame("after_restart", 160, 2, 128, 24, 10, 20, 1'b0, 2);
    restart_frame(96, 2, 16, 12, 120, 2);
    run_frame("after_restart_16", 96, 2, 16, 12, 10, 20, 1'b0, 17);
    abort_frame(160, 2, 128, 24, 150, 100);
    run_frame("after_offset_abort", 160, 2, 128, 24, 10, 20, 1'b0, 16);
    abort_frame(64, 2, 16, 12, 70, 15);
    run_frame("after_offset_abort_16", 64, 2, 16, 12, 10, 20, 1'b0, 0);

    // SGM mode with an offset
    sgm = 1'b1;
    run_frame("sgm_offset", 160, 2, 64, 24, 20, 30, 1'b0, 17);
    run_frame("sgm_offset_top", 272, 2, 128, 24, 0, 30, 1'b0, 128);
    sgm = 1'b0;

    // Random shapes at random offsets
    for (int n = 0; n < 8; n++) begin
      int width;
      int ndisp;
      width = 16 * $urandom_range(20, 1);
      ndisp = 16 * $urandom_range(8, 1);
      run_frame($sformatf("offset_random%0d", n), width, $urandom_range(3, 1), ndisp,
                $urandom_range(24, 1), $urandom_range(40), $urandom_range(40), 1'b0, random_offset(
                ndisp));
    end

    if (errors != 0) $fatal(1, "MISMATCH: %0d errors", errors);
    $display("PASS tb_agg seed %0d", seed);
    $finish;
  end

endmodule
