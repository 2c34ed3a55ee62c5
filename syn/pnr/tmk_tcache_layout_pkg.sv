// Stage types of tmk_tcache at the shipping configuration, for the layout of
// its parts. They must match the typedefs in tmk_tcache field for field.
package tmk_tcache_layout_pkg;
  import tmk_pkg::*;

  localparam tmk_cfg_t Cfg = TmkDefaultCfg;
  localparam int unsigned Banks = 4;
  localparam int unsigned Lines = Cfg.CacheBytes / Cfg.LineBytes;
  localparam int unsigned Ways = Cfg.CacheWays;
  localparam int unsigned SetsPerBank = Lines / (Banks * Ways);
  localparam int unsigned SetWidth = $clog2(SetsPerBank);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned LineWidth = $clog2(Lines);
  localparam int unsigned OffsetWidth = $clog2(Cfg.LineBytes);
  localparam int unsigned ColWidth = CoordWidth + 1 - OffsetWidth;

  typedef struct packed {
    logic                used;
    logic [SetWidth-1:0] set;
    logic [WayWidth-1:0] way;
  } line_ref_t;

  typedef struct packed {
    line_ref_t [Banks-1:0]  line;
    logic                   row0_odd;
    logic                   row1_odd;
    logic                   col0_odd;
    logic                   col1_odd;
    logic [OffsetWidth-1:0] offset0;
    logic [OffsetWidth-1:0] offset1;
    logic                   chroma;
    logic [FracWidth-1:0]   frac_x;
    logic [FracWidth-1:0]   frac_y;
    logic                   outside;
  } entry_t;

  typedef struct packed {
    logic [LineWidth-1:0] line;
    logic                 plane;
    coord_t               row;
    logic [ColWidth-1:0]  col;
  } miss_t;

endpackage
