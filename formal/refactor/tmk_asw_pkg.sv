// Frame configuration of release 1.0 mapped into that of this tree in ASW mode
package tmk_asw_pkg;
  import tmk_pkg::*;

  // The SGM fields and then the search offset close tmk_frame_cfg_t, so the
  // fields of 1.0 are its upper bits
  localparam int unsigned SgmFieldsWidth = 1 + 2 * SgmPenaltyWidth;
  localparam int unsigned LaterFieldsWidth = SgmFieldsWidth + SearchOffsetWidth;
  localparam int unsigned ReleaseCfgWidth = $bits(tmk_frame_cfg_t) - LaterFieldsWidth;

  // A field added anywhere else would shift the fields of 1.0
  localparam tmk_frame_cfg_t LaterFields = '{
      sgm_enable: 1'b1,
      sgm_p1: '1,
      sgm_p2: '1,
      search_offset: '1,
      default: '0
  };
  localparam bit LaterFieldsLast = LaterFields == tmk_frame_cfg_t'({LaterFieldsWidth{1'b1}});

  function automatic tmk_frame_cfg_t asw_cfg(logic [ReleaseCfgWidth-1:0] release_cfg);
    tmk_frame_cfg_t cfg;
    cfg               = tmk_frame_cfg_t'({release_cfg, LaterFieldsWidth'(0)});
    cfg.sgm_enable    = 1'b0;
    cfg.sgm_p1        = '0;
    cfg.sgm_p2        = '0;
    cfg.search_offset = '0;
    return cfg;
  endfunction

  // Selection results of 1.0, whose whole disparities are one bit narrower
  typedef struct packed {
    logic [OutDispWidth-1:0] disp;
    logic [DispWidth-1:0]    d1;
    logic [ConfWidth-1:0]    conf;
    logic                    invalid;
    coord_t                  x;
    coord_t                  y;
    logic                    frame_last;
  } tmk_release_left_res_t;

  typedef struct packed {
    logic [DispWidth-1:0] disp;
    logic                 inv_right;
    coord_t               x;
    coord_t               y;
    logic                 frame_last;
  } tmk_release_right_res_t;

  // Without an offset every whole disparity is below MaxDisp, so its top bit is dropped
  function automatic tmk_release_left_res_t release_left(tmk_left_res_t result);
    tmk_release_left_res_t narrow;
    narrow.disp       = result.disp;
    narrow.d1         = result.d1[DispWidth-1:0];
    narrow.conf       = result.conf;
    narrow.invalid    = result.invalid;
    narrow.x          = result.x;
    narrow.y          = result.y;
    narrow.frame_last = result.frame_last;
    return narrow;
  endfunction

  function automatic tmk_release_right_res_t release_right(tmk_right_res_t result);
    tmk_release_right_res_t narrow;
    narrow.disp       = result.disp[DispWidth-1:0];
    narrow.inv_right  = result.inv_right;
    narrow.x          = result.x;
    narrow.y          = result.y;
    narrow.frame_last = result.frame_last;
    return narrow;
  endfunction

endpackage
