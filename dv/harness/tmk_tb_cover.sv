// Functional cover points of the top-level tests, bound into tmk_tb
module tmk_tb_cover
  import tmk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [RegAddrWidth-1:0] paddr_i,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic                    pready_o,
    input logic [    RegWidth-1:0] prdata_o,

    input logic       aw_valid_o,
    input logic       aw_ready_i,
    input logic       b_valid_i,
    input logic       b_ready_o,
    input logic [1:0] b_resp_i,
    input logic       ar_valid_o,
    input logic       ar_ready_i,
    input logic       r_valid_i,
    input logic       r_ready_o,
    input logic [1:0] r_resp_i,
    input logic       r_last_i
);

  localparam logic [RegAddrWidth-1:0] StatusOffset = RegAddrWidth'('h008);
  localparam logic [RegAddrWidth-1:0] IntStatusOffset = RegAddrWidth'('h00C);
  localparam int StatusBusy = 0;
  localparam int StatusPending = 2;
  localparam int StatusHold = 4;
  localparam int IntOverrun = 2;
  localparam int CountWidth = 16;
  localparam int ErrorKindFirst = int'(AxiRespExOkay);
  localparam int ErrorKindLast = int'(AxiRespDecErr);

  // Port events
  logic apb_read;
  logic read_beat;
  logic write_response;

  assign apb_read       = psel_i && penable_i && pready_o && !pwrite_i;
  assign read_beat      = r_valid_i && r_ready_o;
  assign write_response = b_valid_i && b_ready_o;

  // Bursts outstanding at the port
  logic [CountWidth-1:0] reads_open = '0;
  logic [CountWidth-1:0] writes_open = '0;

  // Event counts. The frame sample compares them with the counts at the last
  // correct frame, so the counters have one writer each. Errors are counted
  // by response code, so that EXOKAY, SLVERR and DECERR recoveries are told apart.
  logic [CountWidth-1:0] read_errors[ErrorKindFirst:ErrorKindLast] = '{default: '0};
  logic [CountWidth-1:0] write_errors[ErrorKindFirst:ErrorKindLast] = '{default: '0};
  logic [CountWidth-1:0] mid_frame_resets = '0;
  logic [CountWidth-1:0] read_errors_before[ErrorKindFirst:ErrorKindLast] = '{default: '0};
  logic [CountWidth-1:0] write_errors_before[ErrorKindFirst:ErrorKindLast] = '{default: '0};
  logic [CountWidth-1:0] mid_frame_resets_before = '0;

  // A reset counts as mid-frame when it meets bursts that the port still owes
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (reads_open != '0 || writes_open != '0) begin
        mid_frame_resets <= mid_frame_resets + 1'b1;
      end
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open <= reads_open + CountWidth'(ar_valid_o && ar_ready_i)
          - CountWidth'(r_valid_i && r_ready_o && r_last_i);
      writes_open <= writes_open + CountWidth'(aw_valid_o && aw_ready_i)
          - CountWidth'(b_valid_i && b_ready_o);
      for (int kind = ErrorKindFirst; kind <= ErrorKindLast; kind++) begin
        read_errors[kind] <= read_errors[kind] + CountWidth'(read_beat && r_resp_i == 2'(kind));
        write_errors[kind] <= write_errors[kind] + CountWidth'(write_response && b_resp_i == 2'(kind));
      end
    end
  end

  // Frame sequencing, from APB reads of STATUS and INT_STATUS
  logic pending_in_frame;
  logic held_launch;
  logic overrun;

  assign pending_in_frame = apb_read && paddr_i == StatusOffset && prdata_o[StatusBusy]
      && prdata_o[StatusPending];
  assign held_launch = apb_read && paddr_i == StatusOffset && prdata_o[StatusHold];
  assign overrun = apb_read && paddr_i == IntStatusOffset && prdata_o[IntOverrun];

  covergroup sequencing_cover;
    pending_start: coverpoint pending_in_frame {bins seen = {1};}
    held_start: coverpoint held_launch {bins seen = {1};}
    start_overrun: coverpoint overrun {bins seen = {1};}
  endgroup

  sequencing_cover sequencing = new;

  always @(posedge clk_i) begin
    if (rst_ni && apb_read) begin
      sequencing.sample();
    end
  end

  // Facts of a correct frame. The harness computes those that only the block
  // could see from the reference model and passes them in.
  int levels;
  logic lr_on;
  logic median_on;
  logic refine_zero;
  logic refine_top;
  logic left_edge_win;
  logic gray_uniform;
  logic outside_seen;
  logic outside_invalid;
  logic unique_tie;
  logic margin_only;
  logic disparity_split;
  logic confidence_split;
  int window_end;
  logic offset_on;
  // Error responses since the last correct frame, one bit per response code
  logic [ErrorKindLast:ErrorKindFirst] after_read_error;
  logic [ErrorKindLast:ErrorKindFirst] after_write_error;
  logic after_reset;

  covergroup frame_cover;
    level_class: coverpoint levels {
      bins d16 = {16}; bins d32_to_d112 = {[32 : 112]}; bins d128 = {128};
    }
    left_right: coverpoint lr_on {bins off = {0}; bins on = {1};}
    median: coverpoint median_on {bins off = {0}; bins on = {1};}
    left_right_median: cross left_right, median;
    refine_at_zero: coverpoint refine_zero {bins seen = {1};}
    refine_at_top: coverpoint refine_top {bins seen = {1};}
    left_of_column_zero: coverpoint left_edge_win {bins would_win = {1};}
    gray: coverpoint gray_uniform {bins uniform = {1};}
    outside: coverpoint outside_seen {bins seen = {1};}
    outside_policy: coverpoint outside_invalid {bins replicate = {0}; bins invalid = {1};}
    outside_by_policy: cross outside, outside_policy;
    uniqueness_tie: coverpoint unique_tie {bins failed = {1};}
    margin_over_ratio: coverpoint margin_only {bins failed = {1};}
    disparity_page_split: coverpoint disparity_split {bins seen = {1};}
    confidence_page_split: coverpoint confidence_split {bins seen = {1};}
    search_offset: coverpoint offset_on {bins zero = {0}; bins shifted = {1};}
    search_window_end: coverpoint window_end {bins top_of_range = {SearchRange};}
    read_error_recovery: coverpoint after_read_error {
      wildcard bins exokay = {3'b??1};
      wildcard bins slverr = {3'b?1?};
      wildcard bins decerr = {3'b1??};
    }
    write_error_recovery: coverpoint after_write_error {
      wildcard bins exokay = {3'b??1};
      wildcard bins slverr = {3'b?1?};
      wildcard bins decerr = {3'b1??};
    }
    reset_recovery: coverpoint after_reset {bins seen = {1};}
  endgroup

  frame_cover frame = new;

  export "DPI-C" function tmk_cover_frame;

  function automatic void tmk_cover_frame(
      input int frame_levels, input int lr, input int median, input int refine_low,
      input int refine_high, input int left_edge, input int gray, input int outside,
      input int outside_policy, input int tie_fail, input int margin_fail, input int disparity_page,
      input int confidence_page, input int window_offset);
    levels           = frame_levels;
    lr_on            = lr != 0;
    median_on        = median != 0;
    refine_zero      = refine_low != 0;
    refine_top       = refine_high != 0;
    left_edge_win    = left_edge != 0;
    gray_uniform     = gray != 0;
    outside_seen     = outside != 0;
    outside_invalid  = outside_policy != 0;
    unique_tie       = tie_fail != 0;
    margin_only      = margin_fail != 0;
    disparity_split  = disparity_page != 0;
    confidence_split = confidence_page != 0;
    window_end       = window_offset + frame_levels;
    offset_on        = window_offset != 0;
    for (int kind = ErrorKindFirst; kind <= ErrorKindLast; kind++) begin
      after_read_error[kind]  = read_errors[kind] != read_errors_before[kind];
      after_write_error[kind] = write_errors[kind] != write_errors_before[kind];
    end
    after_reset = mid_frame_resets != mid_frame_resets_before;
    frame.sample();
    read_errors_before      = read_errors;
    write_errors_before     = write_errors;
    mid_frame_resets_before = mid_frame_resets;
  endfunction

  // SGM mode, read from the signals of u_sgm and its path modules. A frame
  // counts in its mode when its last group leaves the unit. The queue bins are
  // taken when a queue becomes full, one bit per upper path.
  localparam int unsigned FrameEndNone = 0;
  localparam int unsigned FrameEndAsw = 1;
  localparam int unsigned FrameEndSgm = 2;

  logic sgm_mode;
  logic sgm_take;
  tmk_sgm_group_t sgm_group;
  logic sgm_frame_end;
  logic [1:0] frame_end_mode;
  logic sgm_pixel_first;
  logic column_first;
  logic column_last;
  logic row_first;
  logic last_taken_q;
  logic back_to_back;
  logic [SgmPaths-1:1] prefetch_full;
  logic [SgmPaths-1:1] write_full;
  logic [SgmPaths-1:1] prefetch_full_q;
  logic [SgmPaths-1:1] write_full_q;
  logic [SgmPaths-1:1] prefetch_filled;
  logic [SgmPaths-1:1] write_filled;

  assign sgm_mode = tmk_tb.u_top.u_sgm.u_in.sgm_mode;
  assign sgm_take = tmk_tb.u_top.u_sgm.u_in.take;
  assign sgm_group = tmk_tb.u_top.u_sgm.u_in.in_q;
  assign sgm_frame_end = tmk_tb.u_top.u_sgm.group_valid_o && tmk_tb.u_top.u_sgm.group_ready_i &&
      tmk_tb.u_top.u_sgm.group_o.frame_last && tmk_tb.u_top.u_sgm.group_o.group_last;
  assign frame_end_mode = !sgm_frame_end ? 2'(FrameEndNone) :
      sgm_mode ? 2'(FrameEndSgm) : 2'(FrameEndAsw);

  assign sgm_pixel_first = sgm_take && sgm_group.group == '0;
  assign column_first = sgm_pixel_first && sgm_group.x == '0;
  assign column_last = sgm_pixel_first && sgm_group.x == tmk_tb.u_top.u_sgm.cfg_i.width - 1'b1;
  assign row_first = sgm_pixel_first && sgm_group.y == '0;
  assign back_to_back = sgm_pixel_first && sgm_group.x != '0 && last_taken_q;

  assign prefetch_full[1] = int'(tmk_tb.u_top.u_sgm.gen_path[1].u_path.prefetch_count) ==
      tmk_tb.u_top.u_sgm.gen_path[1].u_path.PrefetchDepth;
  assign prefetch_full[2] = int'(tmk_tb.u_top.u_sgm.gen_path[2].u_path.prefetch_count) ==
      tmk_tb.u_top.u_sgm.gen_path[2].u_path.PrefetchDepth;
  assign prefetch_full[3] = int'(tmk_tb.u_top.u_sgm.gen_path[3].u_path.prefetch_count) ==
      tmk_tb.u_top.u_sgm.gen_path[3].u_path.PrefetchDepth;
  assign write_full[1] = tmk_tb.u_top.u_sgm.gen_path[1].u_path.write_full;
  assign write_full[2] = tmk_tb.u_top.u_sgm.gen_path[2].u_path.write_full;
  assign write_full[3] = tmk_tb.u_top.u_sgm.gen_path[3].u_path.write_full;
  assign prefetch_filled = prefetch_full & ~prefetch_full_q;
  assign write_filled = write_full & ~write_full_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      last_taken_q    <= 1'b0;
      prefetch_full_q <= '0;
      write_full_q    <= '0;
    end else begin
      last_taken_q    <= sgm_take && sgm_group.group_last;
      prefetch_full_q <= prefetch_full;
      write_full_q    <= write_full;
    end
  end

  covergroup sgm_cover;
    frame_mode: coverpoint frame_end_mode {bins asw = {FrameEndAsw}; bins sgm = {FrameEndSgm};}
    start_column_first: coverpoint column_first {bins seen = {1};}
    start_column_last: coverpoint column_last {bins seen = {1};}
    start_row_first: coverpoint row_first {bins seen = {1};}
    left_back_to_back: coverpoint back_to_back {bins seen = {1};}
    prefetch_queue_full: coverpoint prefetch_filled {
      wildcard bins path1 = {3'b??1};
      wildcard bins path2 = {3'b?1?};
      wildcard bins path3 = {3'b1??};
    }
    write_queue_full: coverpoint write_filled {
      wildcard bins path1 = {3'b??1};
      wildcard bins path2 = {3'b?1?};
      wildcard bins path3 = {3'b1??};
    }
  endgroup

  sgm_cover sgm = new;

  always @(posedge clk_i) begin
    if (rst_ni && (sgm_frame_end || sgm_pixel_first || prefetch_filled != '0 ||
                   write_filled != '0)) begin
      sgm.sample();
    end
  end

  // Search offset, read from the units that act on it. The delay bins are
  // taken when the aggregation takes a column step, the candidate bins when a
  // pixel without a candidate leaves tmk_sel or tmk_post, the row-end bins for
  // each right result that no left pixel reaches, and the flag bin when the
  // centre of the weight window takes IR from its delay.
  logic delay_bypass;
  logic delay_used;
  logic [1:0] delay_step;
  logic [1:0] no_candidate_pixel;
  logic [1:0] unreached_result;
  logic sel_no_candidate;
  logic post_no_candidate;
  logic sel_unreached_right;
  logic post_unreached_right;
  logic right_flag_delayed;

  assign delay_bypass = tmk_tb.u_top.u_vagg.u_delay.step_i && tmk_tb.u_top.u_vagg.u_delay.bypass;
  assign delay_used = tmk_tb.u_top.u_vagg.u_delay.step_i && !tmk_tb.u_top.u_vagg.u_delay.bypass;
  assign sel_no_candidate = tmk_tb.u_top.u_sel.u_head.advance && tmk_tb.u_top.u_sel.u_head.none_q;
  assign post_no_candidate = tmk_tb.u_top.u_post.u_lr.advance &&
      tmk_tb.u_top.u_post.u_lr.no_candidate;
  assign sel_unreached_right = tmk_tb.u_top.u_sel.u_ring.drain_push &&
      tmk_tb.u_top.u_sel.u_ring.drain_unreached;
  assign post_unreached_right = tmk_tb.u_top.u_post.u_lr.right_take &&
      tmk_tb.u_top.u_post.u_lr.right_tail;
  assign right_flag_delayed = tmk_tb.u_top.u_cwgt.u_hweight.enable &&
      tmk_tb.u_top.u_cwgt.u_hweight.entry_valid_q[HalfWindowSize] &&
      !tmk_tb.u_top.u_cwgt.u_hweight.delay_bypass && tmk_tb.u_top.u_cwgt.u_hweight.partner_inside &&
      tmk_tb.u_top.u_cwgt.u_hweight.centre_inv_right;
  assign delay_step = {delay_used, delay_bypass};
  assign no_candidate_pixel = {post_no_candidate, sel_no_candidate};
  assign unreached_result = {post_unreached_right, sel_unreached_right};

  covergroup offset_cover;
    right_column_delay: coverpoint delay_step {
      wildcard bins bypass = {2'b?1}; wildcard bins used = {2'b1?};
    }
    no_candidate: coverpoint no_candidate_pixel {
      wildcard bins sel = {2'b?1}; wildcard bins post = {2'b1?};
    }
    unreached_right: coverpoint unreached_result {
      wildcard bins sel = {2'b?1}; wildcard bins post = {2'b1?};
    }
    right_flag_from_delay: coverpoint right_flag_delayed {bins seen = {1};}
  endgroup

  offset_cover search = new;

  always @(posedge clk_i) begin
    if (rst_ni && (delay_bypass || delay_used || sel_no_candidate || post_no_candidate ||
                   sel_unreached_right || post_unreached_right || right_flag_delayed)) begin
      search.sample();
    end
  end

endmodule

bind tmk_tb tmk_tb_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .paddr_i   (paddr_i),
    .psel_i    (psel_i),
    .penable_i (penable_i),
    .pwrite_i  (pwrite_i),
    .pready_o  (pready_o),
    .prdata_o  (prdata_o),
    .aw_valid_o(aw_valid_o),
    .aw_ready_i(aw_ready_i),
    .b_valid_i (b_valid_i),
    .b_ready_o (b_ready_o),
    .b_resp_i  (b_resp_i),
    .ar_valid_o(ar_valid_o),
    .ar_ready_i(ar_ready_i),
    .r_valid_i (r_valid_i),
    .r_ready_o (r_ready_o),
    .r_resp_i  (r_resp_i),
    .r_last_i  (r_last_i)
);
