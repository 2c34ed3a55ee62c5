// Horizontal pass lane: keeps the vertical sums of the last 30 steps for each
// group it holds and adds them with the current one under the horizontal weights.
//
// The 30 past steps sit in a column-cyclic buffer. A step writes its sum in
// place at slot_i, over the step 30 back, and nothing else moves. The weight
// codes arrive already rotated to slot order, so weight_i[k] belongs to slot k
// and weight_i[30] to the current sum. Stage 1 holds pairs of weighted terms,
// and each following stage halves the count, so the sum leaves after 5 stages.
module tmk_hagg_lane
  import tmk_pkg::*;
#(
    parameter  tmk_cfg_t    Cfg        = TmkDefaultCfg,
    parameter  int unsigned Stages     = 5,
    parameter  int unsigned Groups     = Cfg.MaxDisp / Cfg.Lanes,
    localparam int unsigned Columns    = WindowSize - 1,
    localparam int unsigned SlotWidth  = $clog2(Columns),
    localparam int unsigned GroupIndex = (Groups > 1) ? $clog2(Groups) : 1
) (
    input  logic                    clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    write_i,
    input  logic   [ SlotWidth-1:0] slot_i,
    input  logic   [GroupIndex-1:0] group_i,
    input  vsum_t                   vsum_i,
    input  wcode_t [WindowSize-1:0] weight_i,
    input  logic   [    Stages-1:0] stage_valid_i,
    output hsum_t                   sum_o
);

  localparam int unsigned TermWidth = VSumWidth + 6;
  localparam int unsigned Terms = 32;
  localparam int unsigned TermBound = VSumBound * 64;

  if (Groups < 1 || Groups > 2 ** GroupWidth || Cfg.Window != WindowSize || Terms < WindowSize ||
      Stages != 5 || TermWidth + 5 != HSumWidth) begin : gen_config_check
    $error("tmk_hagg_lane: configuration does not match the package widths");
  end

  // Column-cyclic window, one row of slots per group
  vsum_t [Groups-1:0][Columns-1:0] window_q;
  vsum_t [Columns-1:0] column;

  for (genvar g = 0; g < Groups; g++) begin : gen_group
    for (genvar k = 0; k < Columns; k++) begin : gen_slot
      always_ff @(posedge clk_i) begin
        if (write_i && group_i == GroupIndex'(g) && slot_i == SlotWidth'(k)) begin
          window_q[g][k] <= vsum_i;
        end
      end
    end
  end

  if (Groups > 1) begin : gen_group_read
    assign column = window_q[group_i];
  end else begin : gen_single_read
    assign column = window_q[0];
  end

  // Stage 1: weighted terms, added in pairs
  logic [  Terms-1:0][TermWidth-1:0] term;
  logic [Terms/2-1:0][  TermWidth:0] pair_d;
  logic [Terms/2-1:0][  TermWidth:0] pair_q;

  function automatic logic [TermWidth-1:0] weigh(vsum_t value, wcode_t code);
    return (code == '0) ? '0 : TermWidth'(value) << (code - 3'd1);
  endfunction

  always_comb begin
    term = '0;
    for (int k = 0; k < Columns; k++) begin
      term[k] = weigh(column[k], weight_i[k]);
    end
    term[Columns] = weigh(vsum_i, weight_i[Columns]);
    for (int k = 0; k < Terms / 2; k++) begin
      pair_d[k] = (TermWidth + 1)'(term[2*k]) + (TermWidth + 1)'(term[2*k+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    pair_q <= pair_d;
  end

  // Stages 2 to 5: adder tree
  logic [Terms/4-1:0][TermWidth+1:0] four_q;
  logic [Terms/8-1:0][TermWidth+2:0] eight_q;
  logic [Terms/16-1:0][TermWidth+3:0] sixteen_q;
  hsum_t sum_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Terms / 4; k++) begin
      four_q[k] <= (TermWidth + 2)'(pair_q[2*k]) + (TermWidth + 2)'(pair_q[2*k+1]);
    end
    for (int k = 0; k < Terms / 8; k++) begin
      eight_q[k] <= (TermWidth + 3)'(four_q[2*k]) + (TermWidth + 3)'(four_q[2*k+1]);
    end
    for (int k = 0; k < Terms / 16; k++) begin
      sixteen_q[k] <= (TermWidth + 4)'(eight_q[2*k]) + (TermWidth + 4)'(eight_q[2*k+1]);
    end
    sum_q <= HSumWidth'(sixteen_q[0]) + HSumWidth'(sixteen_q[1]);
  end

  assign sum_o = sum_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_i |-> vsum_i <= VSumWidth'(VSumBound));

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> slot_i < SlotWidth'(Columns));

  for (genvar k = 0; k < Terms / 2; k++) begin : gen_pair_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i[0] |-> pair_q[k] <= (TermWidth + 1)'(2 * TermBound));
  end

  for (genvar k = 0; k < Terms / 4; k++) begin : gen_four_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i[1] |-> four_q[k] <= (TermWidth + 2)'(4 * TermBound));
  end

  for (genvar k = 0; k < Terms / 8; k++) begin : gen_eight_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i[2] |-> eight_q[k] <= (TermWidth + 3)'(8 * TermBound));
  end

  for (genvar k = 0; k < Terms / 16; k++) begin : gen_sixteen_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i[3] |-> sixteen_q[k] <= (TermWidth + 4)'(16 * TermBound));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_i[4] |-> sum_q <= HSumWidth'(HSumBound))
  else $error("tmk_hagg_lane: H = %0d beyond its bound", sum_q);
`endif

endmodule
