// Proof harness of the line-buffer ring at 3x5 pixels on 4 banks
module tmk_lbuf_ring_proof
  import tmk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic frame_start_i,
    input logic word_valid_i,
    input logic step_ready_i
);

  localparam int unsigned Banks = 4;
  localparam int unsigned Reach = 1;
  localparam int unsigned Width = 3;
  localparam int unsigned Height = 5;
  localparam int unsigned ColumnWidth = 2;
  localparam int unsigned RowBits = 3;

  function automatic tmk_cfg_t proof_cfg();
    tmk_cfg_t cfg = TmkDefaultCfg;
    cfg.MaxWidth = 4;
    return cfg;
  endfunction

  localparam tmk_cfg_t ProofCfg = proof_cfg();

  typedef struct packed {
    logic [RowBits-1:0]     row;
    logic [ColumnWidth-1:0] column;
  } tag_t;

  // Phase for the reset and start constraints: reset, start, then run
  logic [1:0] phase_q = 2'd0;

  always_ff @(posedge clk_i) begin
    if (phase_q != 2'd2) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Every word carries its own row and column, so a step that finds a wrong
  // word in its window has read a column not yet written or already overwritten
  logic [    RowBits-1:0] in_row_q;
  logic [ColumnWidth-1:0] in_column_q;
  logic                   word_ready;
  tag_t                   word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_row_q    <= '0;
      in_column_q <= '0;
    end else if (frame_start_i) begin
      in_row_q    <= '0;
      in_column_q <= '0;
    end else if (word_valid_i && word_ready) begin
      if (in_column_q == ColumnWidth'(Width - 1)) begin
        in_column_q <= '0;
        in_row_q    <= in_row_q + 1'b1;
      end else begin
        in_column_q <= in_column_q + 1'b1;
      end
    end
  end

  assign word.row    = in_row_q;
  assign word.column = in_column_q;

  // Ring under proof
  tag_t   [Banks-1:0] rdata;
  coord_t             step_row;
  coord_t             step_col;
  logic               step_pad;
  logic               step_last;
  logic               step_valid;

  tmk_lbuf_ring #(
      .Cfg     (ProofCfg),
      .Banks   (Banks),
      .Reach   (Reach),
      .RowPad  (1),
      .FramePad(2),
      .word_t  (tag_t)
  ) u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .width_i      (coord_t'(Width)),
      .height_i     (coord_t'(Height)),
      .period_i     (4'd2),
      .frame_start_i(frame_start_i),
      .frame_abort_i(1'b0),
      .word_i       (word),
      .word_valid_i (word_valid_i),
      .word_ready_o (word_ready),
      .rdata_o      (rdata),
      .step_row_o   (step_row),
      .step_col_o   (step_col),
      .step_pad_o   (step_pad),
      .step_last_o  (step_last),
      .step_valid_o (step_valid),
      .step_ready_i (step_ready_i)
  );

  // Window rows of the current step, clamped into the frame
  logic [2*Reach:0] window_ok;

  for (genvar j = 0; j <= 2 * Reach; j++) begin : gen_window
    logic [RowBits:0] row;
    tag_t             want;

    always_comb begin
      if (step_row + j < Reach) begin
        row = '0;
      end else if (step_row + j - Reach > Height - 1) begin
        row = (RowBits + 1)'(Height - 1);
      end else begin
        row = (RowBits + 1)'(step_row + j - Reach);
      end
    end

    assign want.row = RowBits'(row);
    assign want.column = ColumnWidth'(step_col);
    assign window_ok[j] = (rdata[row[1:0]] == want);
  end

  // Steps seen, for the frame-end check
  logic [5:0] steps_q;
  logic       done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_q <= '0;
      done_q  <= 1'b0;
    end else if (frame_start_i) begin
      steps_q <= '0;
      done_q  <= 1'b0;
    end else if (step_valid && step_ready_i) begin
      steps_q <= steps_q + 1'b1;
      done_q  <= done_q || step_last;
    end
  end

`ifdef FORMAL
  // Reset in the first cycle, one frame start right after it
  always_comb begin
    if (phase_q == 2'd0) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (frame_start_i == (phase_q == 2'd1));
  end

`ifdef FULL_RATE
  // Words always offered and steps always taken, so a short run reaches the frame end
  always_comb begin
    assume (word_valid_i);
    assume (step_ready_i);
  end
`endif

  // Every real step reads its whole window from the right rows and column
  always_comb begin
    if (rst_ni && step_valid && !step_pad) begin
      assert (&window_ok);
    end
  end

  // Exactly one step per column, pad and phantom, the last one flagged
  always_comb begin
    if (rst_ni && step_valid) begin
      assert (step_last == (steps_q == 6'(Height * (Width + 1) + 1)));
      assert (!done_q);
    end
  end

`ifdef FULL_RATE
  // At full rate the whole frame passes within FrameCycles of its start
  localparam int unsigned FrameCycles = 43;

  logic [6:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (run_q != 7'h7f) begin
      run_q <= run_q + 1'b1;
    end
  end

  always_comb begin
    if (run_q >= 7'(FrameCycles)) begin
      assert (done_q);
    end
  end
`endif

  cover property (@(posedge clk_i) done_q);
`endif

endmodule
