// Temuka-SDE shared configuration and unit-boundary types
package tmk_pkg;

  // Build-time configuration, one struct for the whole block
  typedef struct packed {
    int unsigned MaxWidth;
    int unsigned MaxHeight;
    int unsigned MaxDisp;
    int unsigned Lanes;
    int unsigned Window;
    int unsigned CensusPoints;
    int unsigned CensusWindow;
    int unsigned CensusRingRows;
    int unsigned AggRingRows;
    int unsigned CacheBytes;
    int unsigned CacheWays;
    int unsigned LineBytes;
    int unsigned LeftFifoDepth;
    int unsigned RightFifoDepth;
    int unsigned MeshRowBuffers;
    int unsigned ReadIds;
    int unsigned HistoryDepth;
    int unsigned AxiAddrWidth;
    int unsigned AxiDataWidth;
    int unsigned AxiIdWidth;
    int unsigned ApbAddrWidth;
  } tmk_cfg_t;

  localparam tmk_cfg_t TmkDefaultCfg = '{
      MaxWidth: 1280,
      MaxHeight: 800,
      MaxDisp: 128,
      Lanes: 16,
      Window: 31,
      CensusPoints: 24,
      CensusWindow: 7,
      CensusRingRows: 8,
      AggRingRows: 32,
      CacheBytes: 16384,
      CacheWays: 4,
      LineBytes: 64,
      LeftFifoDepth: 64,
      RightFifoDepth: 32,
      MeshRowBuffers: 3,
      ReadIds: 16,
      HistoryDepth: 256,
      AxiAddrWidth: 32,
      AxiDataWidth: 128,
      AxiIdWidth: 4,
      ApbAddrWidth: 12
  };

  // Field widths of the types below, sized for the default configuration
  localparam int unsigned CoordWidth = 11;
  localparam int unsigned AddrWidth = TmkDefaultCfg.AxiAddrWidth;
  localparam int unsigned DataWidth = TmkDefaultCfg.AxiDataWidth;
  localparam int unsigned IdWidth = TmkDefaultCfg.AxiIdWidth;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned LaneCount = TmkDefaultCfg.Lanes;
  localparam int unsigned WindowSize = TmkDefaultCfg.Window;
  localparam int unsigned HalfWindowSize = WindowSize / 2;
  localparam int unsigned CensusPointCount = TmkDefaultCfg.CensusPoints;
  localparam int unsigned CensusWindowSize = TmkDefaultCfg.CensusWindow;
  localparam int unsigned CodeWidth = CensusPointCount;
  localparam int unsigned CostWidth = $clog2(CensusPointCount + 1);
  localparam int unsigned WeightCodeWidth = 3;
  localparam int unsigned WeightTableSize = 30;
  localparam int unsigned DispWidth = $clog2(TmkDefaultCfg.MaxDisp);
  localparam int unsigned GroupWidth = $clog2(TmkDefaultCfg.MaxDisp / LaneCount);
  localparam int unsigned LaneWidth = $clog2(LaneCount);
  localparam int unsigned VSumWidth = 16;
  localparam int unsigned HSumWidth = 27;
  localparam int unsigned ColWeightWidth = 11;
  localparam int unsigned TotalWeightWidth = 22;
  localparam int unsigned NormCostWidth = 14;
  localparam int unsigned UniquenessWidth = 8;
  localparam int unsigned MarginFloorWidth = 8;
  localparam int unsigned OutDispWidth = 16;
  localparam int unsigned ConfWidth = 8;
  localparam int unsigned ConfGainWidth = 3;
  localparam int unsigned FracWidth = 6;
  localparam int unsigned RdTagWidth = 8;
  localparam int unsigned BeatWidth = 4;
  localparam int unsigned RegAddrWidth = TmkDefaultCfg.ApbAddrWidth;
  localparam int unsigned RegWidth = 32;
  localparam int unsigned SgmPenaltyWidth = 7;

  // Search offset: the window of MaxDisp levels starts anywhere below SearchRange
  localparam int unsigned SearchRange = 2 * TmkDefaultCfg.MaxDisp;
  localparam int unsigned FullDispWidth = $clog2(SearchRange);
  localparam int unsigned SearchOffsetWidth = FullDispWidth;

  // Pipeline stages of the vertical pass lanes, from a group issue to V
  localparam int unsigned VaggStages = 4;

  // Bounds of the aggregation sums, asserted in the units
  localparam int unsigned VSumBound = CensusPointCount * 64 * WindowSize;
  localparam int unsigned HSumBound = VSumBound * 64 * WindowSize;
  localparam int unsigned ColWeightBound = 64 * WindowSize;
  localparam int unsigned TotalWeightBound = ColWeightBound * 64 * WindowSize;
  localparam int unsigned NormCostBound = CensusPointCount * 512;

  localparam logic [OutDispWidth-1:0] DispInvalid = '1;

  typedef logic [CoordWidth-1:0] coord_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [WeightCodeWidth-1:0] wcode_t;
  typedef logic [VSumWidth-1:0] vsum_t;
  typedef logic [HSumWidth-1:0] hsum_t;

  // ---------------------------------------------------------------------------
  // AXI4 and APB4 channel types, the defaults of the top's type parameters
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
    logic [3:0]           region;
  } tmk_axi_ax_t;

  typedef tmk_axi_ax_t tmk_axi_ar_t;
  typedef tmk_axi_ax_t tmk_axi_aw_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    logic                 last;
  } tmk_axi_w_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0]         resp;
  } tmk_axi_b_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [1:0]           resp;
    logic                 last;
  } tmk_axi_r_t;

  typedef struct packed {
    tmk_axi_aw_t aw;
    logic        aw_valid;
    tmk_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    tmk_axi_ar_t ar;
    logic        ar_valid;
    logic        r_ready;
  } tmk_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       ar_ready;
    logic       w_ready;
    logic       b_valid;
    tmk_axi_b_t b;
    logic       r_valid;
    tmk_axi_r_t r;
  } tmk_axi_rsp_t;

  typedef struct packed {
    logic [RegAddrWidth-1:0] paddr;
    logic [2:0]              pprot;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [RegWidth-1:0]     pwdata;
    logic [RegWidth/8-1:0]   pstrb;
  } tmk_apb_req_t;

  typedef struct packed {
    logic                pready;
    logic [RegWidth-1:0] prdata;
    logic                pslverr;
  } tmk_apb_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;

  // ---------------------------------------------------------------------------
  // Frame configuration, the shadow copy taken at frame start
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic signed [2:0] dx;
    logic signed [2:0] dy;
  } tmk_census_point_t;

  typedef struct packed {
    coord_t                                   width;
    coord_t                                   height;
    logic [DispWidth:0]                       ndisp;
    logic                                     outside_invalid;
    addr_t                                    ly_base;
    addr_t                                    ly_stride;
    addr_t                                    luv_base;
    addr_t                                    luv_stride;
    addr_t                                    ry_base;
    addr_t                                    ry_stride;
    addr_t                                    mesh_l_base;
    addr_t                                    mesh_l_stride;
    addr_t                                    mesh_r_base;
    addr_t                                    mesh_r_stride;
    addr_t                                    disp_base;
    addr_t                                    disp_stride;
    addr_t                                    conf_base;
    addr_t                                    conf_stride;
    logic [$clog2(CensusPointCount+1)-1:0]    census_count;
    tmk_census_point_t [CensusPointCount-1:0] census_point;
    logic [2:0]                               weight_shift;
    wcode_t [WeightTableSize-1:0]             weight_table;
    logic [UniquenessWidth-1:0]               uniqueness;
    logic [MarginFloorWidth-1:0]              margin_floor;
    logic                                     lr_enable;
    logic [DispWidth-1:0]                     lr_threshold;
    logic                                     median_enable;
    logic                                     refine_enable;
    logic [ConfGainWidth-1:0]                 conf_gain;
    logic                                     sgm_enable;
    logic [SgmPenaltyWidth-1:0]               sgm_p1;
    logic [SgmPenaltyWidth-1:0]               sgm_p2;
    logic [SearchOffsetWidth-1:0]             search_offset;
  } tmk_frame_cfg_t;

  // Error events and per-frame counter increments, one-cycle pulses
  typedef struct packed {
    logic rd_slverr;
    logic rd_decerr;
    logic wr_slverr;
    logic wr_decerr;
  } tmk_err_t;

  typedef struct packed {
    logic rd_burst;
    logic wr_burst;
    logic miss_left;
    logic miss_right;
    logic invalid_pixel;
  } tmk_count_t;

  // ---------------------------------------------------------------------------
  // Read manager clients
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RdClientMesh  = 2'd0,
    RdClientLeft  = 2'd1,
    RdClientRight = 2'd2
  } tmk_rd_client_e;

  localparam int unsigned RdClients = 3;

  typedef struct packed {
    addr_t                 addr;
    logic [BeatWidth-1:0]  len;
    logic [RdTagWidth-1:0] tag;
  } tmk_rd_req_t;

  typedef struct packed {
    logic [DataWidth-1:0]  data;
    logic [RdTagWidth-1:0] tag;
    logic [BeatWidth-1:0]  beat;
    logic                  last;
    logic                  err;
  } tmk_rd_beat_t;

  // ---------------------------------------------------------------------------
  // Front end: sample requests, texel quads, rectified pixels
  // ---------------------------------------------------------------------------

  // Taps are already clamped into the plane; x in texels of the plane
  typedef struct packed {
    logic                 chroma;
    coord_t               x0;
    coord_t               x1;
    coord_t               y0;
    coord_t               y1;
    logic [FracWidth-1:0] frac_x;
    logic [FracWidth-1:0] frac_y;
    logic                 outside;
  } tmk_sample_t;

  // Texel order: 0 = (x0, y0), 1 = (x1, y0), 2 = (x0, y1), 3 = (x1, y1).
  // Luma uses bits 7:0; chroma carries U in 7:0 and V in 15:8.
  typedef struct packed {
    logic                 chroma;
    logic [3:0][15:0]     texel;
    logic [FracWidth-1:0] frac_x;
    logic [FracWidth-1:0] frac_y;
    logic                 outside;
  } tmk_quad_t;

  typedef struct packed {
    logic [7:0] y_left;
    logic [7:0] u_left;
    logic [7:0] v_left;
    logic [7:0] y_right;
    logic       inv_left;
    logic       inv_right;
  } tmk_rect_px_t;

  // ---------------------------------------------------------------------------
  // Tile cache stages (tmk_tcache_tag, tmk_tcache_miss, tmk_tcache_data)
  // ---------------------------------------------------------------------------

  // Line geometry of the shipping cache, asserted in tmk_tcache
  localparam int unsigned CacheBanks = 4;
  localparam int unsigned CacheLines = TmkDefaultCfg.CacheBytes / TmkDefaultCfg.LineBytes;
  localparam int unsigned CacheSetsPerBank = CacheLines / (CacheBanks * TmkDefaultCfg.CacheWays);
  localparam int unsigned CacheSetWidth = $clog2(CacheSetsPerBank);
  localparam int unsigned CacheWayWidth = $clog2(TmkDefaultCfg.CacheWays);
  localparam int unsigned CacheLineWidth = $clog2(CacheLines);
  localparam int unsigned CacheOffsetWidth = $clog2(TmkDefaultCfg.LineBytes);
  localparam int unsigned CacheColWidth = CoordWidth + 1 - CacheOffsetWidth;

  typedef struct packed {
    logic                     used;
    logic [CacheSetWidth-1:0] set;
    logic [CacheWayWidth-1:0] way;
  } tmk_tcache_line_ref_t;

  // One sample between the stages, lines indexed by bank {row parity, column parity}
  typedef struct packed {
    tmk_tcache_line_ref_t [CacheBanks-1:0] line;
    logic                                  row0_odd;
    logic                                  row1_odd;
    logic                                  col0_odd;
    logic                                  col1_odd;
    logic [CacheOffsetWidth-1:0]           offset0;
    logic [CacheOffsetWidth-1:0]           offset1;
    logic                                  chroma;
    logic [FracWidth-1:0]                  frac_x;
    logic [FracWidth-1:0]                  frac_y;
    logic                                  outside;
  } tmk_tcache_entry_t;

  // One line fill request, line index {bank, set, way}
  typedef struct packed {
    logic [CacheLineWidth-1:0] line;
    logic                      plane;
    coord_t                    row;
    logic [CacheColWidth-1:0]  col;
  } tmk_tcache_miss_t;

  // ---------------------------------------------------------------------------
  // Line buffers and census (tmk_lbuf <-> tmk_cwgt)
  // ---------------------------------------------------------------------------

  // One 7-row column of the census ring, rows y-3 to y+3 clamped into the
  // frame (index 0 is y-3). Column 0 of a row carries first, and three pad
  // steps after column W-1 repeat the edge column without a ring read.
  typedef struct packed {
    tmk_rect_px_t [CensusWindowSize-1:0] px;
    logic                                first;
    logic                                pad;
  } tmk_census_col_t;

  typedef struct packed {
    logic [7:0] y_left;
    logic [7:0] u_left;
    logic [7:0] v_left;
    code_t      code_left;
    code_t      code_right;
    logic       inv_left;
    logic       inv_right;
  } tmk_agg_word_t;

  // One 31-row column of the aggregation ring for centre row y (index 0 is y-15)
  typedef struct packed {
    tmk_agg_word_t [WindowSize-1:0] word;
    logic [WindowSize-1:0]          row_valid;
    coord_t                         xc;
    coord_t                         y;
    logic                           phantom;
    logic                           frame_last;
  } tmk_agg_col_t;

  // Centre pixel of one aggregation column, the input of the horizontal
  // weight window (tmk_cwgt_hweight)
  typedef struct packed {
    logic [7:0] y_left;
    logic [7:0] u_left;
    logic [7:0] v_left;
    logic       inv_left;
    logic       inv_right;
    coord_t     xc;
    coord_t     y;
    logic       phantom;
    logic       frame_last;
  } tmk_centre_pixel_t;

  // ---------------------------------------------------------------------------
  // Aggregation streams
  // ---------------------------------------------------------------------------

  // Horizontal side information for output pixel (out_x, out_y); out_valid is
  // low for the steps that would form an output of row -1
  typedef struct packed {
    wcode_t [WindowSize-1:0] wh;
    coord_t                  out_x;
    coord_t                  out_y;
    logic                    out_valid;
    logic                    inv_left;
    logic                    inv_right;
    logic                    frame_last;
  } tmk_hside_t;

  // One column step: 31 left and right codes at column xc, vertical weights
  typedef struct packed {
    code_t [WindowSize-1:0]  code_left;
    code_t [WindowSize-1:0]  code_right;
    wcode_t [WindowSize-1:0] wv;
    coord_t                  xc;
    coord_t                  y;
    logic                    phantom;
    tmk_hside_t              side;
  } tmk_col_pkt_t;

  // The fields of tmk_col_pkt_t ahead of its side information, as the
  // vertical weights (tmk_cwgt_vweight) produce them
  typedef struct packed {
    code_t [WindowSize-1:0]  code_left;
    code_t [WindowSize-1:0]  code_right;
    wcode_t [WindowSize-1:0] wv;
    coord_t                  xc;
    coord_t                  y;
    logic                    phantom;
  } tmk_vstep_t;

  // One disparity group of vertical sums, lanes in disparity order
  // col_weight is the column's vertical weight sum Sv, the same in every group
  typedef struct packed {
    vsum_t [LaneCount-1:0]     vsum;
    logic [ColWeightWidth-1:0] col_weight;
    logic [GroupWidth-1:0]     group;
    logic                      group_last;
    tmk_hside_t                side;
  } tmk_vgroup_t;

  // One disparity group of horizontal sums for output pixel (x, y)
  // total_weight is the pixel's total support weight Wt, the same in every group
  typedef struct packed {
    hsum_t [LaneCount-1:0]       hsum;
    logic [TotalWeightWidth-1:0] total_weight;
    logic [GroupWidth-1:0]       group;
    logic                        group_last;
    coord_t                      x;
    coord_t                      y;
    logic                        inv_left;
    logic                        inv_right;
    logic                        frame_last;
  } tmk_hgroup_t;

  // ---------------------------------------------------------------------------
  // Selection results
  // ---------------------------------------------------------------------------

  // d1 and the right disparity are whole disparities, search offset included
  typedef struct packed {
    logic [OutDispWidth-1:0]  disp;
    logic [FullDispWidth-1:0] d1;
    logic [ConfWidth-1:0]     conf;
    logic                     invalid;
    coord_t                   x;
    coord_t                   y;
    logic                     frame_last;
  } tmk_left_res_t;

  typedef struct packed {
    logic [FullDispWidth-1:0] disp;
    logic                     inv_right;
    coord_t                   x;
    coord_t                   y;
    logic                     frame_last;
  } tmk_right_res_t;

  // Output planes of tmk_post, the index of each plane's packer
  localparam int unsigned PlaneCount = 2;
  localparam int unsigned DispPlane = 0;
  localparam int unsigned ConfPlane = 1;

  // ---------------------------------------------------------------------------
  // Shared functions
  // ---------------------------------------------------------------------------

  localparam int unsigned MaxBurstBeats = 16;

  // Beats of the next burst of 16-byte beats: at most 16, no more than the row
  // has left, and never across a 4 KB boundary. page_beat is address bits 11:4.
  function automatic logic [4:0] tmk_burst_beats(input logic [7:0] page_beat,
                                                 input coord_t beats_left);
    logic [8:0] page_left;
    logic [4:0] beats;
    page_left = 9'd256 - {1'b0, page_beat};
    beats = 5'(MaxBurstBeats);
    if (beats_left < coord_t'(beats)) begin
      beats = 5'(beats_left);
    end
    if (page_left < 9'(beats)) begin
      beats = 5'(page_left);
    end
    return beats;
  endfunction

  // Colour distance and weight lookup of the support weights
  localparam int unsigned ColourDistanceBound = 3 * 255;
  localparam int unsigned ColourDistanceWidth = $clog2(ColourDistanceBound + 1);
  localparam int unsigned WeightIndexWidth = $clog2(WeightTableSize);

  typedef logic [ColourDistanceWidth-1:0] colour_distance_t;

  typedef struct packed {
    logic [7:0] y;
    logic [7:0] u;
    logic [7:0] v;
  } tmk_colour_t;

  function automatic tmk_colour_t tmk_colour(input logic [7:0] y, input logic [7:0] u,
                                             input logic [7:0] v);
    tmk_colour_t colour;
    colour.y = y;
    colour.u = u;
    colour.v = v;
    return colour;
  endfunction

  // Absolute difference of two samples, widened to the distance sum
  function automatic colour_distance_t tmk_absolute_difference(input logic [7:0] a,
                                                               input logic [7:0] b);
    logic [7:0] difference;
    difference = (a > b) ? a - b : b - a;
    return colour_distance_t'(difference);
  endfunction

  // Manhattan distance in YUV
  function automatic colour_distance_t tmk_colour_distance(input tmk_colour_t a,
                                                           input tmk_colour_t b);
    return tmk_absolute_difference(a.y, b.y) + tmk_absolute_difference(a.u, b.u) +
        tmk_absolute_difference(a.v, b.v);
  endfunction

  // Weight code of a shifted distance, 0 past the end of the table
  function automatic wcode_t tmk_weight_code(input colour_distance_t sum, input logic [2:0] shift,
                                             input wcode_t [WeightTableSize-1:0] table_codes);
    colour_distance_t distance;
    distance = sum >> shift;
    if (distance < colour_distance_t'(WeightTableSize)) begin
      return table_codes[WeightIndexWidth'(distance)];
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Semi-global mode (tmk_sgm and its path modules)
  // ---------------------------------------------------------------------------

  localparam int unsigned SgmPaths = 4;
  localparam int unsigned SgmPathBound = CensusPointCount + (2 ** SgmPenaltyWidth - 1);
  localparam int unsigned SgmPathWidth = $clog2(SgmPathBound + 1);
  localparam int unsigned SgmSumBound = SgmPaths * SgmPathBound;
  localparam int unsigned SgmSumWidth = $clog2(SgmSumBound + 1);

  // Total weight of every pixel in SGM mode, so that tmk_sel normalizes S to itself
  localparam int unsigned SgmTotalWeight = 512;

  // Cycles from a group taken by tmk_sgm to the path costs of every path at
  // the sum, and from a group taken to L_0 of the left path (T)
  localparam int unsigned SgmPathLatency = 8;
  localparam int unsigned SgmLeftDelay = 6;

  // Weight codes of SGM mode in both passes: the centre row or column alone, at weight 1
  localparam wcode_t [WindowSize-1:0] SgmCentreWeight = (WindowSize * WeightCodeWidth)'(1)
      << (HalfWindowSize * WeightCodeWidth);

  typedef logic [CostWidth-1:0] sgm_cost_t;
  typedef logic [SgmPathWidth-1:0] sgm_path_t;
  typedef logic [SgmSumWidth-1:0] sgm_sum_t;

  // One disparity group of pixel costs C, from tmk_sgm to its path modules
  typedef struct packed {
    sgm_cost_t [LaneCount-1:0] cost;
    logic [GroupWidth-1:0]     group;
    logic                      group_last;
    coord_t                    x;
    coord_t                    y;
  } tmk_sgm_group_t;

endpackage
