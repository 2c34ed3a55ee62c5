// Census and aggregation line buffers
//
// The census ring takes rectified pixels and gives tmk_cwgt one 7-row column
// per pixel with the rows beyond the frame edges replicated, plus three pad
// steps at each row end. The aggregation ring takes the census words back and
// gives one 31-row column per pixel with a mask of the rows inside the frame,
// followed by the 15 phantom steps of the frame end. Both rings are banked by
// row on single-port RAMs and run under column-level flow control. Each
// column leaves through a register after its bank selection.
module tmk_lbuf
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the frame size and ndisp are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            frame_start_i,
    input  logic            frame_abort_i,
    input  tmk_rect_px_t    px_i,
    input  logic            px_valid_i,
    output logic            px_ready_o,
    output tmk_census_col_t census_col_o,
    output logic            census_col_valid_o,
    input  logic            census_col_ready_i,
    input  tmk_agg_word_t   agg_word_i,
    input  logic            agg_word_valid_i,
    output logic            agg_word_ready_o,
    output tmk_agg_col_t    agg_col_o,
    output logic            agg_col_valid_o,
    input  logic            agg_col_ready_i
);

  localparam int unsigned CensusBanks = Cfg.CensusRingRows;
  localparam int unsigned AggBanks = Cfg.AggRingRows;
  localparam int unsigned CensusReach = CensusWindowSize / 2;
  localparam int unsigned AggReach = HalfWindowSize;
  localparam int unsigned CensusBankWidth = $clog2(CensusBanks);
  localparam int unsigned AggBankWidth = $clog2(AggBanks);
  localparam int unsigned RowWidth = CoordWidth + 1;

  typedef logic [RowWidth-1:0] row_t;

  // Read spacing of each ring. The census ring always uses the shortest
  // period of 2 cycles, which still leaves every bank a write slot, so the
  // 18 rows ahead of the first packet fill faster than the engine drains them.
  // The aggregation ring follows the pixel period of the engine.
  localparam logic [3:0] CensusPeriod = 4'd2;

  logic [3:0] groups;
  logic [3:0] period;

  assign groups = 4'(cfg_i.ndisp >> LaneWidth);
  assign period = (groups < 4'd2) ? 4'd2 : groups;

  // Census ring
  tmk_rect_px_t    [     CensusBanks-1:0]                      census_rdata;
  coord_t                                                      census_row;
  coord_t                                                      census_col;
  logic                                                        census_pad;
  logic                                                        census_last;
  logic                                                        census_step_valid;
  logic                                                        census_step_ready;
  logic            [CensusWindowSize-1:0][CensusBankWidth-1:0] census_bank;
  tmk_census_col_t                                             census_step;

  tmk_lbuf_ring #(
      .Cfg     (Cfg),
      .Banks   (CensusBanks),
      .Reach   (CensusReach),
      .RowPad  (CensusReach),
      .FramePad(0),
      .word_t  (tmk_rect_px_t)
  ) u_census_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .width_i      (cfg_i.width),
      .height_i     (cfg_i.height),
      .period_i     (CensusPeriod),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .word_i       (px_i),
      .word_valid_i (px_valid_i),
      .word_ready_o (px_ready_o),
      .rdata_o      (census_rdata),
      .step_row_o   (census_row),
      .step_col_o   (census_col),
      .step_pad_o   (census_pad),
      .step_last_o  (census_last),
      .step_valid_o (census_step_valid),
      .step_ready_i (census_step_ready)
  );

  // Census rows clamped into the frame
  for (genvar j = 0; j < CensusWindowSize; j++) begin : gen_census_row
    row_t offset_row;

    assign offset_row = row_t'(census_row) + row_t'(j);

    always_comb begin
      if (offset_row < row_t'(CensusReach)) begin
        census_bank[j] = '0;
      end else if (offset_row > row_t'(cfg_i.height) + row_t'(CensusReach) - 1'b1) begin
        census_bank[j] = CensusBankWidth'(cfg_i.height - 1'b1);
      end else begin
        census_bank[j] = CensusBankWidth'(offset_row - row_t'(CensusReach));
      end
    end

    assign census_step.px[j] = census_rdata[census_bank[j]];
  end

  assign census_step.first = (census_col == '0);
  assign census_step.pad   = census_pad;

  // Census column register, loaded only when empty like the aggregation
  // column register below. The pad steps at each row end take two cycles
  // each instead of one.
  logic            census_load;
  logic            census_col_valid_q;
  tmk_census_col_t census_col_q;

  assign census_step_ready = !census_col_valid_q;
  assign census_load       = census_step_valid && !census_col_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      census_col_valid_q <= 1'b0;
    end else if (frame_abort_i || frame_start_i) begin
      census_col_valid_q <= 1'b0;
    end else if (census_load) begin
      census_col_valid_q <= 1'b1;
    end else if (census_col_ready_i) begin
      census_col_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      census_col_q <= '0;
    end else if (census_load) begin
      census_col_q <= census_step;
    end
  end

  assign census_col_o       = census_col_q;
  assign census_col_valid_o = census_col_valid_q;

  // Aggregation ring
  tmk_agg_word_t [AggBanks-1:0] agg_rdata;
  coord_t                       agg_row;
  coord_t                       agg_col;
  logic                         agg_phantom;
  logic                         agg_last;
  logic                         agg_step_valid;
  logic                         agg_step_ready;

  tmk_lbuf_ring #(
      .Cfg     (Cfg),
      .Banks   (AggBanks),
      .Reach   (AggReach),
      .RowPad  (0),
      .FramePad(HalfWindowSize),
      .word_t  (tmk_agg_word_t)
  ) u_agg_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .width_i      (cfg_i.width),
      .height_i     (cfg_i.height),
      .period_i     (period),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .word_i       (agg_word_i),
      .word_valid_i (agg_word_valid_i),
      .word_ready_o (agg_word_ready_o),
      .rdata_o      (agg_rdata),
      .step_row_o   (agg_row),
      .step_col_o   (agg_col),
      .step_pad_o   (agg_phantom),
      .step_last_o  (agg_last),
      .step_valid_o (agg_step_valid),
      .step_ready_i (agg_step_ready)
  );

  // Aggregation rows y-15 to y+15: the banks are rotated so that bank
  // (y - 15) mod Banks lands on index 0. A barrel rotator costs log2(Banks)
  // mux levels instead of one Banks-to-1 mux per index.
  logic [AggBankWidth-1:0] agg_rotation;
  tmk_agg_word_t [AggBankWidth:0][AggBanks-1:0] agg_rotated;

  assign agg_rotation   = AggBankWidth'(row_t'(agg_row) + row_t'(AggBanks - AggReach));
  assign agg_rotated[0] = agg_rdata;

  for (genvar level = 0; level < AggBankWidth; level++) begin : gen_agg_rotate
    for (genvar b = 0; b < AggBanks; b++) begin : gen_bank
      assign agg_rotated[level+1][b] = agg_rotation[level] ?
          agg_rotated[level][(b+2**level)%AggBanks] : agg_rotated[level][b];
    end
  end

  // Frame mask
  tmk_agg_col_t agg_step;

  for (genvar j = 0; j < WindowSize; j++) begin : gen_agg_row
    row_t offset_row;

    assign offset_row = row_t'(agg_row) + row_t'(j);
    assign agg_step.word[j] = agg_rotated[AggBankWidth][j];
    assign agg_step.row_valid[j] = !agg_phantom && (offset_row >= row_t'(AggReach)) &&
        (offset_row < row_t'(cfg_i.height) + row_t'(AggReach));
  end

  assign agg_step.xc         = agg_col;
  assign agg_step.y          = agg_row;
  assign agg_step.phantom    = agg_phantom;
  assign agg_step.frame_last = agg_last;

  // Output register of the aggregation column. The rotation select fans out
  // to every bank of the ring, which spans most of the unit once it is laid
  // out, so the rotated column is registered here rather than at a port.
  // A column only enters an empty register, so neither the load enable nor
  // the ring's ready depends on the consumer's ready. Reads of the ring are at
  // least two cycles apart anyway, and only the phantom steps of the frame end
  // go from one cycle to two each.
  logic         agg_load;
  logic         agg_col_valid_q;
  tmk_agg_col_t agg_col_q;

  assign agg_step_ready = !agg_col_valid_q;
  assign agg_load       = agg_step_valid && !agg_col_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agg_col_valid_q <= 1'b0;
    end else if (frame_abort_i || frame_start_i) begin
      agg_col_valid_q <= 1'b0;
    end else if (agg_load) begin
      agg_col_valid_q <= 1'b1;
    end else if (agg_col_ready_i) begin
      agg_col_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agg_col_q <= '0;
    end else if (agg_load) begin
      agg_col_q <= agg_step;
    end
  end

  assign agg_col_o       = agg_col_q;
  assign agg_col_valid_o = agg_col_valid_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (px_valid_i && !px_ready_o && !frame_abort_i |=>
                    frame_abort_i || (px_valid_i && $stable(
      px_i
  ))))
  else $error("tmk_lbuf: pixel changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (agg_word_valid_i && !agg_word_ready_o && !frame_abort_i |=>
                    frame_abort_i || (agg_word_valid_i && $stable(
      agg_word_i
  ))))
  else $error("tmk_lbuf: aggregation word changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (census_col_valid_o && !census_col_ready_i && !frame_abort_i |=>
                    census_col_valid_o && $stable(
      census_col_o
  )))
  else $error("tmk_lbuf: census column changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (agg_col_valid_o && !agg_col_ready_i && !frame_abort_i |=>
                    agg_col_valid_o && $stable(
      agg_col_o
  )))
  else $error("tmk_lbuf: aggregation column changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   census_step_valid |-> !census_last || census_pad)
  else $error("tmk_lbuf: census frame end without a pad step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   agg_col_valid_o && agg_col_o.phantom |-> agg_col_o.y == cfg_i.height - 1'b1)
  else $error("tmk_lbuf: phantom step off the last row");
`endif

endmodule
