// APB4 register file and frame sequencer
//
// Software writes the working configuration registers and CTRL.START. A start
// stays pending until no frame runs and the record it will write is free, and
// is then launched: the working registers are checked, a legal set is copied
// into the shadow that drives every unit, and frame_start pulses. The frame
// ends on frame_done with the reads idle, or after an error or abort once
// nothing is outstanding, and then fills its record and raises DONE.
module tmk_regs
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg       = TmkDefaultCfg,
    parameter type      apb_req_t = tmk_apb_req_t,
    parameter type      apb_rsp_t = tmk_apb_rsp_t
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  apb_req_t       apb_req_i,
    output apb_rsp_t       apb_rsp_o,
    output tmk_frame_cfg_t cfg_o,
    output logic           frame_start_o,
    output logic           frame_abort_o,
    input  logic           frame_done_i,
    input  logic           rd_idle_i,
    input  logic           wr_idle_i,
    input  tmk_err_t       rd_err_i,
    input  tmk_err_t       wr_err_i,
    input  tmk_count_t     count_i,
    output logic           irq_o
);

  // Identifier TMK and version 1.2
  localparam logic [31:0] BlockId = {24'h544D4B, 4'd1, 4'd2};

  // Working registers 0x020 to 0x094, then the census points 0x100 to 0x15C
  localparam int unsigned ConfigMain = 30;
  localparam int unsigned ConfigCount = ConfigMain + CensusPointCount;
  localparam int unsigned ConfigIndexWidth = $clog2(ConfigCount);
  localparam int unsigned RecordWords = 9;
  localparam int unsigned RecordIndexWidth = $clog2(RecordWords);
  localparam int unsigned CounterCount = 6;
  localparam int unsigned CheckCount = 13;
  localparam int unsigned CauseWidth = 6;

  // Working register indices
  localparam int unsigned RegFrameWidth = 0;
  localparam int unsigned RegFrameHeight = 1;
  localparam int unsigned RegNdisp = 2;
  localparam int unsigned RegOutside = 3;
  localparam int unsigned RegPlaneFirst = 4;
  localparam int unsigned RegSrcLyStride = 5;
  localparam int unsigned RegSrcLuvStride = 7;
  localparam int unsigned RegSrcRyStride = 9;
  localparam int unsigned RegMeshLeftStride = 11;
  localparam int unsigned RegMeshRightStride = 13;
  localparam int unsigned RegOutDispStride = 15;
  localparam int unsigned RegOutConfStride = 17;
  localparam int unsigned RegCensusCount = 18;
  localparam int unsigned RegWeightShift = 19;
  localparam int unsigned RegWeightTable = 20;
  localparam int unsigned RegUniqueness = 24;
  localparam int unsigned RegLrCtrl = 25;
  localparam int unsigned RegPostCtrl = 26;
  localparam int unsigned RegConfCtrl = 27;
  localparam int unsigned RegSgmCtrl = 28;
  localparam int unsigned RegSearchOffset = 29;

  // Record words
  localparam int unsigned RecSeq = 0;
  localparam int unsigned RecCause = 1;
  localparam int unsigned RecCfgErr = 2;
  localparam int unsigned RecCounterFirst = 3;

  // Counters, in record order from REC_CYCLES
  localparam int unsigned CountCycles = 0;
  localparam int unsigned CountRdBursts = 1;
  localparam int unsigned CountWrBursts = 2;
  localparam int unsigned CountMissLeft = 3;
  localparam int unsigned CountMissRight = 4;
  localparam int unsigned CountInvalid = 5;

  // Cause bits
  localparam int unsigned CauseConfig = 0;
  localparam int unsigned CauseAbort = 1;
  localparam int unsigned CauseRdSlvErr = 2;
  localparam int unsigned CauseRdDecErr = 3;
  localparam int unsigned CauseWrSlvErr = 4;
  localparam int unsigned CauseWrDecErr = 5;

  // Interrupt bits
  localparam int unsigned IntDone = 0;
  localparam int unsigned IntError = 1;
  localparam int unsigned IntOverrun = 2;

  typedef enum logic [1:0] {
    StIdle  = 2'd0,
    StRun   = 2'd1,
    StAbort = 2'd2,
    StEnd   = 2'd3
  } state_e;

  typedef logic [31:0] word_t;
  typedef logic [ConfigCount-1:0][31:0] config_words_t;
  typedef logic [RecordWords-1:0][31:0] record_t;

  // Reset values of the working registers, strides for the maximum width
  localparam word_t PlaneStrideReset = word_t'(Cfg.MaxWidth);
  localparam word_t MeshStrideReset = word_t'(((8 * (Cfg.MaxWidth / 16 + 1) + 63) / 64) * 64);
  localparam word_t DispStrideReset = word_t'(2 * Cfg.MaxWidth);
  localparam word_t OutsideReset = 32'd1;
  localparam word_t CensusCountReset = 32'd6;
  localparam word_t WeightShiftReset = 32'd1;
  localparam int unsigned WeightTableWords = 4;
  localparam word_t WeightTableReset[WeightTableWords] = '{
      32'h5556_6667,
      32'h3444_4455,
      32'h2222_3333,
      32'h0011_1112
  };
  localparam logic [UniquenessWidth-1:0] UniquenessRatioReset = UniquenessWidth'(16);
  localparam logic [MarginFloorWidth-1:0] MarginFloorReset = '0;
  localparam word_t UniquenessReset = word_t'({MarginFloorReset, UniquenessRatioReset});
  localparam word_t LrCtrlReset = 32'h0000_0101;
  localparam word_t PostCtrlReset = 32'h0000_0003;
  localparam word_t SgmCtrlReset = 32'h0002_0000;

  // Writable bits of the working registers
  localparam word_t FrameSizeMask = word_t'({CoordWidth{1'b1}});
  localparam word_t NdispMask = word_t'({(DispWidth + 1) {1'b1}});
  localparam word_t OutsideMask = 32'h0000_0001;
  localparam word_t PlaneMask = 32'hFFFF_FFFF;
  localparam word_t CensusCountMask = word_t'({$clog2(CensusPointCount + 1) {1'b1}});
  localparam word_t WeightShiftMask = 32'h0000_0007;
  localparam word_t WeightTableMask = 32'h7777_7777;
  localparam word_t WeightTableLastMask = 32'h0077_7777;
  localparam word_t UniquenessMask = word_t'({{MarginFloorWidth{1'b1}}, {UniquenessWidth{1'b1}}});
  localparam word_t LrCtrlMask = 32'h0000_7F01;
  localparam word_t PostCtrlMask = 32'h0000_0003;
  localparam word_t ConfCtrlMask = word_t'({ConfGainWidth{1'b1}});
  localparam word_t SgmCtrlMask = 32'h007F_7F01;
  localparam word_t SearchOffsetMask = word_t'({SearchOffsetWidth{1'b1}});
  localparam word_t CensusPointMask = 32'h0000_0F0F;

  // Default census pattern, DY in [11:8] and DX in [3:0], two's complement
  function automatic word_t census_point_reset(int unsigned point);
    case (point)
      0: return 32'h0000_0D0E;
      1: return 32'h0000_0D02;
      2: return 32'h0000_000D;
      3: return 32'h0000_0003;
      4: return 32'h0000_030E;
      5: return 32'h0000_0302;
      default: return '0;
    endcase
  endfunction

  function automatic word_t config_reset(int unsigned index);
    if (index >= ConfigMain) begin
      return census_point_reset(index - ConfigMain);
    end
    case (index)
      RegFrameWidth: return word_t'(Cfg.MaxWidth);
      RegFrameHeight: return word_t'(Cfg.MaxHeight);
      RegNdisp: return word_t'(Cfg.MaxDisp);
      RegOutside: return OutsideReset;
      RegSrcLyStride, RegSrcLuvStride, RegSrcRyStride, RegOutConfStride: return PlaneStrideReset;
      RegMeshLeftStride, RegMeshRightStride: return MeshStrideReset;
      RegOutDispStride: return DispStrideReset;
      RegCensusCount: return CensusCountReset;
      RegWeightShift: return WeightShiftReset;
      RegUniqueness: return UniquenessReset;
      RegWeightTable: return WeightTableReset[0];
      RegWeightTable + 1: return WeightTableReset[1];
      RegWeightTable + 2: return WeightTableReset[2];
      RegWeightTable + 3: return WeightTableReset[3];
      RegLrCtrl: return LrCtrlReset;
      RegPostCtrl: return PostCtrlReset;
      RegSgmCtrl: return SgmCtrlReset;
      default: return '0;
    endcase
  endfunction

  function automatic word_t config_mask(int unsigned index);
    if (index >= ConfigMain) begin
      return CensusPointMask;
    end
    case (index)
      RegFrameWidth, RegFrameHeight: return FrameSizeMask;
      RegNdisp: return NdispMask;
      RegUniqueness: return UniquenessMask;
      RegOutside: return OutsideMask;
      RegCensusCount: return CensusCountMask;
      RegWeightShift: return WeightShiftMask;
      RegWeightTable, RegWeightTable + 1, RegWeightTable + 2: return WeightTableMask;
      RegWeightTable + 3: return WeightTableLastMask;
      RegLrCtrl: return LrCtrlMask;
      RegPostCtrl: return PostCtrlMask;
      RegConfCtrl: return ConfCtrlMask;
      RegSgmCtrl: return SgmCtrlMask;
      RegSearchOffset: return SearchOffsetMask;
      default: return PlaneMask;
    endcase
  endfunction

  function automatic config_words_t config_reset_words();
    config_words_t words;
    for (int unsigned index = 0; index < ConfigCount; index++) begin
      words[index] = config_reset(index);
    end
    return words;
  endfunction

  // Shadow view of a set of working registers
  function automatic tmk_frame_cfg_t frame_cfg(config_words_t config_words);
    tmk_frame_cfg_t result;
    result.width           = coord_t'(config_words[RegFrameWidth]);
    result.height          = coord_t'(config_words[RegFrameHeight]);
    result.ndisp           = config_words[RegNdisp][DispWidth:0];
    result.outside_invalid = config_words[RegOutside][0];
    result.ly_base         = config_words[RegPlaneFirst];
    result.ly_stride       = config_words[RegPlaneFirst+1];
    result.luv_base        = config_words[RegPlaneFirst+2];
    result.luv_stride      = config_words[RegPlaneFirst+3];
    result.ry_base         = config_words[RegPlaneFirst+4];
    result.ry_stride       = config_words[RegPlaneFirst+5];
    result.mesh_l_base     = config_words[RegPlaneFirst+6];
    result.mesh_l_stride   = config_words[RegPlaneFirst+7];
    result.mesh_r_base     = config_words[RegPlaneFirst+8];
    result.mesh_r_stride   = config_words[RegPlaneFirst+9];
    result.disp_base       = config_words[RegPlaneFirst+10];
    result.disp_stride     = config_words[RegPlaneFirst+11];
    result.conf_base       = config_words[RegPlaneFirst+12];
    result.conf_stride     = config_words[RegPlaneFirst+13];
    result.census_count    = config_words[RegCensusCount][$bits(result.census_count)-1:0];
    for (int unsigned point = 0; point < CensusPointCount; point++) begin
      result.census_point[point].dx = config_words[ConfigMain+point][2:0];
      result.census_point[point].dy = config_words[ConfigMain+point][10:8];
    end
    result.weight_shift = config_words[RegWeightShift][2:0];
    for (int unsigned entry = 0; entry < WeightTableSize; entry++) begin
      result.weight_table[entry] = config_words[RegWeightTable+entry/8][4*(entry%8)+:3];
    end
    result.uniqueness    = config_words[RegUniqueness][UniquenessWidth-1:0];
    result.margin_floor  = config_words[RegUniqueness][UniquenessWidth+:MarginFloorWidth];
    result.lr_enable     = config_words[RegLrCtrl][0];
    result.lr_threshold  = config_words[RegLrCtrl][8+:DispWidth];
    result.median_enable = config_words[RegPostCtrl][0];
    result.refine_enable = config_words[RegPostCtrl][1];
    result.conf_gain     = config_words[RegConfCtrl][ConfGainWidth-1:0];
    result.sgm_enable    = config_words[RegSgmCtrl][0];
    result.sgm_p1        = config_words[RegSgmCtrl][8+:SgmPenaltyWidth];
    result.sgm_p2        = config_words[RegSgmCtrl][16+:SgmPenaltyWidth];
    result.search_offset = config_words[RegSearchOffset][SearchOffsetWidth-1:0];
    return result;
  endfunction

  // Registers
  logic                                        pready_q;
  word_t                                       prdata_q;
  logic                                        pslverr_q;
  config_words_t                               config_q;
  tmk_frame_cfg_t                              shadow_q;
  state_e                                      state_q;
  logic                                        pending_q;
  logic                                        done_seen_q;
  logic                                        frame_start_q;
  logic                                        frame_abort_q;
  word_t                                       seq_q;
  word_t                                       frame_seq_q;
  logic           [      CauseWidth-1:0]       cause_q;
  logic           [      CheckCount-1:0]       cfg_err_q;
  logic           [    CounterCount-1:0][31:0] counter_q;
  record_t        [                 1:0]       record_q;
  logic           [                 1:0]       full_q;
  logic           [                 2:0]       int_status_q;
  logic           [                 2:0]       int_enable_q;
  logic                                        irq_q;

  // APB decode
  logic                                        access;
  logic                                        write;
  logic           [    RegAddrWidth-1:0]       address;
  word_t                                       byte_mask;
  logic                                        write_ctrl;
  logic                                        write_int_status;
  logic                                        write_int_enable;
  logic                                        write_rec_ack;
  logic                                        write_config;
  logic           [ConfigIndexWidth-1:0]       config_index;
  logic                                        config_hit;
  word_t                                       read_data;
  logic                                        read_error;

  assign access  = apb_req_i.psel && apb_req_i.penable && pready_q;
  assign write   = access && apb_req_i.pwrite;
  assign address = apb_req_i.paddr;
  for (genvar b = 0; b < 4; b++) begin : gen_byte_mask
    assign byte_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
  end

  always_comb begin
    config_hit   = 1'b0;
    config_index = '0;
    if (address[1:0] == 2'b00 && address >= 12'h020 && address <= 12'h094) begin
      config_hit   = 1'b1;
      config_index = ConfigIndexWidth'(address[7:2] - 6'd8);
    end else if (address[1:0] == 2'b00 && address >= 12'h100 && address <= 12'h15C) begin
      config_hit   = 1'b1;
      config_index = ConfigIndexWidth'(ConfigMain) + ConfigIndexWidth'(address[6:2]);
    end
  end

  assign write_ctrl       = write && address == 12'h004 && apb_req_i.pstrb[0];
  assign write_int_status = write && address == 12'h00C && apb_req_i.pstrb[0];
  assign write_int_enable = write && address == 12'h010 && apb_req_i.pstrb[0];
  assign write_rec_ack    = write && address == 12'h014 && apb_req_i.pstrb[0];
  assign write_config     = write && config_hit;

  // Commands
  logic start_command;
  logic abort_command;

  assign abort_command = write_ctrl && apb_req_i.pwdata[1];
  assign start_command = write_ctrl && apb_req_i.pwdata[0] && !apb_req_i.pwdata[1];

  // Configuration checks on the working registers
  logic [CheckCount-1:0] check_fail;
  logic [SearchOffsetWidth:0] search_end;

  function automatic logic offset_ok(logic [3:0] offset);
    return $signed(offset) >= -4'sd3 && $signed(offset) <= 4'sd3;
  endfunction

  // One past the top disparity of the search window, from both 8-bit fields
  assign search_end = (SearchOffsetWidth + 1)'(config_q[RegSearchOffset][SearchOffsetWidth-1:0])
      + (SearchOffsetWidth + 1)'(config_q[RegNdisp][DispWidth:0]);

  always_comb begin
    word_t width;
    word_t height;
    word_t ndisp;
    word_t count;
    word_t row_bytes[7];

    width = config_q[RegFrameWidth];
    height = config_q[RegFrameHeight];
    ndisp = config_q[RegNdisp];
    count = config_q[RegCensusCount];

    // Smallest stride per plane, in register order
    row_bytes[0] = width;
    row_bytes[1] = width;
    row_bytes[2] = width;
    row_bytes[3] = {21'd0, {1'b0, width[10:4]} + 8'd1, 3'd0};
    row_bytes[4] = row_bytes[3];
    row_bytes[5] = {width[30:0], 1'b0};
    row_bytes[6] = width;

    check_fail[0] = width[3:0] != '0 || width < 32'd16 || width > word_t'(Cfg.MaxWidth);
    check_fail[1] = height[3:0] != '0 || height < 32'd16 || height > word_t'(Cfg.MaxHeight);
    check_fail[2] = ndisp[3:0] != '0 || ndisp < 32'd16 || ndisp > word_t'(Cfg.MaxDisp);
    for (int unsigned plane = 0; plane < 7; plane++) begin
      check_fail[3+plane] = config_q[RegPlaneFirst+2*plane][5:0] != '0
          || config_q[RegPlaneFirst+2*plane+1][5:0] != '0
          || config_q[RegPlaneFirst+2*plane+1] < row_bytes[plane];
    end
    check_fail[10] = count == '0 || count > word_t'(CensusPointCount);
    check_fail[11] = 1'b0;
    for (int unsigned point = 0; point < CensusPointCount; point++) begin
      logic point_ok;
      point_ok = offset_ok(config_q[ConfigMain+point][3:0]) &&
          offset_ok(config_q[ConfigMain+point][11:8]);
      if (word_t'(point) < count && !point_ok) begin
        check_fail[11] = 1'b1;
      end
    end
    check_fail[12] = search_end > (SearchOffsetWidth + 1)'(SearchRange);
  end

  // Frame sequencer
  tmk_err_t                  errors;
  logic     [CauseWidth-1:0] error_cause;
  logic                      launch;
  logic                      launch_ok;
  logic                      frame_end;
  logic     [CauseWidth-1:0] end_cause;
  logic                      record_index;
  logic                      active;

  assign errors = rd_err_i | wr_err_i;
  always_comb begin
    error_cause                = '0;
    error_cause[CauseRdSlvErr] = errors.rd_slverr;
    error_cause[CauseRdDecErr] = errors.rd_decerr;
    error_cause[CauseWrSlvErr] = errors.wr_slverr;
    error_cause[CauseWrDecErr] = errors.wr_decerr;
  end

  assign active       = state_q != StIdle;
  assign launch       = state_q == StIdle && pending_q && !full_q[seq_q[0]] && !abort_command;
  assign launch_ok    = check_fail == '0;
  assign record_index = frame_seq_q[0];

  always_comb begin
    case (state_q)
      StRun:   frame_end = (done_seen_q || frame_done_i) && rd_idle_i;
      StAbort: frame_end = rd_idle_i && wr_idle_i;
      StEnd:   frame_end = 1'b1;
      default: frame_end = 1'b0;
    endcase
  end

  // Errors that arrive with the end still count, a software abort does not
  assign end_cause = cause_q | (active ? error_cause : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      pending_q     <= 1'b0;
      done_seen_q   <= 1'b0;
      frame_start_q <= 1'b0;
      frame_abort_q <= 1'b0;
      seq_q         <= '0;
      frame_seq_q   <= '0;
      cause_q       <= '0;
      cfg_err_q     <= '0;
    end else begin
      frame_start_q <= 1'b0;

      // Pending start
      if (abort_command) begin
        pending_q <= 1'b0;
      end else if (start_command) begin
        pending_q <= 1'b1;
      end else if (launch) begin
        pending_q <= 1'b0;
      end

      case (state_q)
        StIdle: begin
          if (launch) begin
            seq_q       <= seq_q + 32'd1;
            frame_seq_q <= seq_q;
            cfg_err_q   <= check_fail;
            done_seen_q <= 1'b0;
            if (launch_ok) begin
              state_q       <= StRun;
              cause_q       <= '0;
              frame_start_q <= 1'b1;
            end else begin
              state_q <= StEnd;
              cause_q <= CauseWidth'(1) << CauseConfig;
            end
          end
        end
        StRun: begin
          done_seen_q <= done_seen_q || frame_done_i;
          if (frame_end) begin
            state_q <= StIdle;
          end else if (error_cause != '0 || abort_command) begin
            state_q <= StAbort;
            frame_abort_q <= 1'b1;
            cause_q <= cause_q | error_cause | (abort_command ? CauseWidth'(1) << CauseAbort : '0);
          end
        end
        StAbort: begin
          cause_q <= cause_q | error_cause;
          if (frame_end) begin
            state_q       <= StIdle;
            frame_abort_q <= 1'b0;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Per-frame counters, saturating
  logic [CounterCount-1:0] count_event;
  logic [CounterCount-1:0][31:0] counter_next;

  assign count_event[CountCycles]    = 1'b1;
  assign count_event[CountRdBursts]  = count_i.rd_burst;
  assign count_event[CountWrBursts]  = count_i.wr_burst;
  assign count_event[CountMissLeft]  = count_i.miss_left;
  assign count_event[CountMissRight] = count_i.miss_right;
  assign count_event[CountInvalid]   = count_i.invalid_pixel;

  for (genvar c = 0; c < CounterCount; c++) begin : gen_counter
    assign counter_next[c] = (count_event[c] && counter_q[c] != '1) ? counter_q[c] + 32'd1
                                                                   : counter_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[c] <= '0;
      end else if (launch) begin
        counter_q[c] <= '0;
      end else if (active) begin
        counter_q[c] <= counter_next[c];
      end
    end
  end

  // Frame records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      full_q   <= '0;
    end else begin
      if (write_rec_ack) begin
        full_q <= full_q & ~apb_req_i.pwdata[1:0];
      end
      if (frame_end) begin
        full_q[record_index] <= 1'b1;
        record_q[record_index][RecSeq] <= frame_seq_q;
        record_q[record_index][RecCause] <= word_t'(end_cause);
        record_q[record_index][RecCfgErr] <= word_t'(cfg_err_q);
        for (int unsigned c = 0; c < CounterCount; c++) begin
          record_q[record_index][RecCounterFirst+c] <= counter_next[c];
        end
      end
    end
  end

  // Interrupt status and enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (write_int_status) begin
        int_status_q <= int_status_q & ~apb_req_i.pwdata[2:0];
      end
      if (frame_end) begin
        int_status_q[IntDone] <= 1'b1;
        if (end_cause != '0) begin
          int_status_q[IntError] <= 1'b1;
        end
      end
      if (start_command && pending_q && !launch) begin
        int_status_q[IntOverrun] <= 1'b1;
      end
      if (write_int_enable) begin
        int_enable_q <= apb_req_i.pwdata[2:0];
      end
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  // Working registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < ConfigCount; index++) begin
        config_q[index] <= config_reset(index);
      end
    end else if (write_config) begin
      config_q[config_index] <= (config_q[config_index] & ~byte_mask)
          | (apb_req_i.pwdata & byte_mask & config_mask(int'(config_index)));
    end
  end

  // Shadow, copied only from a legal set so that the units never see another
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= frame_cfg(config_reset_words());
    end else if (launch && launch_ok) begin
      shadow_q <= frame_cfg(config_q);
    end
  end

  // Read data
  word_t status;
  logic  hold;

  assign hold = state_q == StIdle && pending_q && full_q[seq_q[0]];
  assign status = {
    27'd0,
    hold,
    !active && !pending_q && rd_idle_i && wr_idle_i,
    pending_q,
    state_q == StAbort,
    active
  };

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    if (config_hit) begin
      read_data = config_q[config_index];
    end else if (address[1:0] != 2'b00) begin
      read_error = 1'b1;
    end else if (address[11:6] == 6'b0010_00 || address[11:6] == 6'b0010_01) begin
      if (address[5:2] < 4'(RecordWords)) begin
        read_data = record_q[address[6]][RecordIndexWidth'(address[5:2])];
      end else begin
        read_error = 1'b1;
      end
    end else begin
      case (address)
        12'h000: read_data = BlockId;
        12'h004: read_data = '0;
        12'h008: read_data = status;
        12'h00C: read_data = word_t'(int_status_q);
        12'h010: read_data = word_t'(int_enable_q);
        12'h014: read_data = word_t'(full_q);
        12'h018: read_data = seq_q;
        default: read_error = 1'b1;
      endcase
    end
  end

  // The response is taken one cycle ahead, in the setup phase or a wait state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      if (apb_req_i.psel) begin
        prdata_q  <= read_data;
        pslverr_q <= read_error;
      end
    end
  end

  // pprot is ignored
  logic unused_pprot;
  assign unused_pprot      = ^apb_req_i.pprot;

  assign apb_rsp_o.pready  = pready_q;
  assign apb_rsp_o.prdata  = prdata_q;
  assign apb_rsp_o.pslverr = pslverr_q;

  assign cfg_o             = shadow_q;
  assign frame_start_o     = frame_start_q;
  assign frame_abort_o     = frame_abort_q;
  assign irq_o             = irq_q;

  // Assertions
`ifndef SYNTHESIS
  // Checked from the second edge in reset, because a reset that is low from
  // time zero has no falling edge in simulation
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> !apb_rsp_o.pready)
  else $error("tmk_regs: pready high in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable)
  else $error("tmk_regs: APB setup phase not followed by an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !pready_q |=>
      $stable(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata, apb_req_i.pstrb}
  ))
  else $error("tmk_regs: APB request changed during a wait state");

  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel)
  else $error("tmk_regs: penable without psel");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_command |=> !pending_q && !frame_start_o && state_q != StEnd)
  else $error("tmk_regs: frame launched after an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frame_start_o |-> state_q == StRun && $past(
      state_q
  ) == StIdle)
  else $error("tmk_regs: frame start outside a launch");

  // The abort reaches every unit, so it leaves from its own flop
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_abort_o == (state_q == StAbort))
  else $error("tmk_regs: abort output out of step with the sequencer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start_o |=> !frame_start_o)
  else $error("tmk_regs: frame start longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_end |-> !full_q[record_index])
  else $error("tmk_regs: frame end would overwrite a full record");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StEnd |-> cause_q == CauseWidth'(1) << CauseConfig && cfg_err_q != '0)
  else $error("tmk_regs: configuration end without a failed check");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StIdle |-> errors == '0)
  else $error("tmk_regs: AXI error event while no frame runs");

  // Every launched frame has its search window inside the range
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRun |-> (SearchOffsetWidth + 1)'(shadow_q.search_offset)
      + (SearchOffsetWidth + 1)'(shadow_q.ndisp) <= (SearchOffsetWidth + 1)'(SearchRange))
  else $error("tmk_regs: search window of the shadow beyond the range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StAbort |-> cause_q != '0)
  else $error("tmk_regs: aborting without a cause");

  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == $past(
      |(int_status_q & int_enable_q)
  ))
  else $error("tmk_regs: interrupt does not follow its status");

  for (genvar c = 0; c < CounterCount; c++) begin : gen_counter_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !launch && counter_q[c] == '1 |=> counter_q[c] == '1)
    else $error("tmk_regs: counter %0d wrapped", c);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !launch |=> counter_q[c] - $past(
        counter_q[c]
    ) <= 32'd1)
    else $error("tmk_regs: counter %0d moved by more than one", c);
  end
`endif

endmodule
