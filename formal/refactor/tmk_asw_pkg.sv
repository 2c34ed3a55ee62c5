// Frame configuration of release 1.0 mapped into that of this tree in ASW mode
package tmk_asw_pkg;
  import tmk_pkg::*;

  // The SGM fields close tmk_frame_cfg_t, so the fields of 1.0 are its upper bits
  localparam int unsigned SgmFieldsWidth = 1 + 2 * SgmPenaltyWidth;
  localparam int unsigned ReleaseCfgWidth = $bits(tmk_frame_cfg_t) - SgmFieldsWidth;

  // A field added anywhere else would shift the fields of 1.0
  localparam tmk_frame_cfg_t SgmFields = '{
      sgm_enable: 1'b1,
      sgm_p1: '1,
      sgm_p2: '1,
      default: '0
  };
  localparam bit SgmFieldsLast = SgmFields == tmk_frame_cfg_t'({SgmFieldsWidth{1'b1}});

  function automatic tmk_frame_cfg_t asw_cfg(logic [ReleaseCfgWidth-1:0] release_cfg);
    tmk_frame_cfg_t cfg;
    cfg            = tmk_frame_cfg_t'({release_cfg, SgmFieldsWidth'(0)});
    cfg.sgm_enable = 1'b0;
    cfg.sgm_p1     = '0;
    cfg.sgm_p2     = '0;
    return cfg;
  endfunction

endpackage
