// Miter of tmk_post_lr against its m014 mutant, instantiated as tmk_post does,
// at the shipping history and delay depth unless Depth is set
module tmk_post_lr_equiv
  import tmk_pkg::*;
#(
    parameter int unsigned Depth = TmkDefaultCfg.HistoryDepth
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   frame_start_i,
    input logic                                   frame_abort_i,
    input coord_t                                 width_i,
    input coord_t                                 height_i,
    input logic           [          DispWidth:0] ndisp_i,
    input logic           [SearchOffsetWidth-1:0] offset_i,
    input logic                                   lr_enable_i,
    input logic           [        DispWidth-1:0] lr_threshold_i,
    input tmk_left_res_t                          left_i,
    input logic                                   left_valid_i,
    input tmk_right_res_t                         right_i,
    input logic                                   right_valid_i,
    input logic                                   ready_i
);

  typedef struct packed {
    logic                    left_ready;
    logic                    right_ready;
    logic [OutDispWidth-1:0] disp;
    logic [ConfWidth-1:0]    conf;
    coord_t                  x;
    coord_t                  y;
    logic                    last;
    logic                    valid;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  tmk_post_lr #(
      .HistoryDepth(Depth),
      .DelayDepth  (Depth)
  ) u_original (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (frame_start_i),
      .drop_i        (frame_abort_i),
      .width_i       (width_i),
      .height_i      (height_i),
      .ndisp_i       (ndisp_i),
      .offset_i      (offset_i),
      .lr_enable_i   (lr_enable_i),
      .lr_threshold_i(lr_threshold_i),
      .left_i        (left_i),
      .left_valid_i  (left_valid_i),
      .left_ready_o  (original.left_ready),
      .right_i       (right_i),
      .right_valid_i (right_valid_i),
      .right_ready_o (original.right_ready),
      .disp_o        (original.disp),
      .conf_o        (original.conf),
      .x_o           (original.x),
      .y_o           (original.y),
      .last_o        (original.last),
      .valid_o       (original.valid),
      .ready_i       (ready_i)
  );

  tmk_post_lr_mutant #(
      .HistoryDepth(Depth),
      .DelayDepth  (Depth)
  ) u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (frame_start_i),
      .drop_i        (frame_abort_i),
      .width_i       (width_i),
      .height_i      (height_i),
      .ndisp_i       (ndisp_i),
      .offset_i      (offset_i),
      .lr_enable_i   (lr_enable_i),
      .lr_threshold_i(lr_threshold_i),
      .left_i        (left_i),
      .left_valid_i  (left_valid_i),
      .left_ready_o  (mutant.left_ready),
      .right_i       (right_i),
      .right_valid_i (right_valid_i),
      .right_ready_o (mutant.right_ready),
      .disp_o        (mutant.disp),
      .conf_o        (mutant.conf),
      .x_o           (mutant.x),
      .y_o           (mutant.y),
      .last_o        (mutant.last),
      .valid_o       (mutant.valid),
      .ready_i       (ready_i)
  );

  // Frame start or abort seen since reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= started_q || frame_start_i || frame_abort_i;
    end
  end

  // Reset in the first cycle, and no left result before the first frame
  // start or abort: every result belongs to a frame, and a frame runs only
  // from its launch, where frame_start clears the units. Right results and
  // every other input are free.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!started_q && !frame_start_i && !frame_abort_i) begin
      assume (!left_valid_i);
    end
  end

  // The history, the delay RAM, the FIFO entries and the output registers
  // have no reset. Both copies start with the same contents there, as one
  // chip with or without the fault would. With separate contents a left
  // result whose disparity reaches before the frame start would read an
  // entry that no right result of the frame wrote, and the copies would part
  // for a reason that has nothing to do with the fault.
  always_comb begin
    if (first_q) begin
      assume (u_original.history_q == u_mutant.history_q);
      assume (u_original.u_delay.u_in.entry_q == u_mutant.u_delay.u_in.entry_q);
      assume (u_original.u_delay.u_out.entry_q == u_mutant.u_delay.u_out.entry_q);
      assume (u_original.u_delay.u_ram.rdata_q == u_mutant.u_delay.u_ram.rdata_q);
      for (int unsigned i = 0; i < Depth; i++) begin
        assume (u_original.u_delay.u_ram.memory_q[i] == u_mutant.u_delay.u_ram.memory_q[i]);
      end
      assume (original.disp == mutant.disp);
      assume (original.conf == mutant.conf);
      assume (original.x == mutant.x);
      assume (original.y == mutant.y);
      assume (original.last == mutant.last);
    end
  end

  // Induction invariant: every register and entry agrees in the two copies,
  // except x_q, which keeps its reset value until the first frame start or
  // abort. Until then the delay FIFO is empty, so no result advances. The
  // checks hold in reset too, so they carry no condition, which lets the
  // solver use each equality of one step in the next.
  always_comb begin
    assert (u_original.history_q == u_mutant.history_q);
    assert (u_original.u_delay.u_in.entry_q == u_mutant.u_delay.u_in.entry_q);
    assert (u_original.u_delay.u_out.entry_q == u_mutant.u_delay.u_out.entry_q);
    assert (u_original.u_delay.u_ram.rdata_q == u_mutant.u_delay.u_ram.rdata_q);
    for (int unsigned i = 0; i < Depth; i++) begin
      assert (u_original.u_delay.u_ram.memory_q[i] == u_mutant.u_delay.u_ram.memory_q[i]);
    end
    assert (u_original.right_count_q == u_mutant.right_count_q);
    assert (u_original.left_count_q == u_mutant.left_count_q);
    assert (u_original.base_q == u_mutant.base_q);
    assert (u_original.right_x_q == u_mutant.right_x_q);
    assert (u_original.y_q == u_mutant.y_q);
    assert (u_original.out_valid_q == u_mutant.out_valid_q);
    assert (u_original.u_delay.write_q == u_mutant.u_delay.write_q);
    assert (u_original.u_delay.read_q == u_mutant.u_delay.read_q);
    assert (u_original.u_delay.read_pending_q == u_mutant.u_delay.read_pending_q);
    assert (u_original.u_delay.u_in.write_q == u_mutant.u_delay.u_in.write_q);
    assert (u_original.u_delay.u_in.read_q == u_mutant.u_delay.u_in.read_q);
    assert (u_original.u_delay.u_in.count_q == u_mutant.u_delay.u_in.count_q);
    assert (u_original.u_delay.u_out.write_q == u_mutant.u_delay.u_out.write_q);
    assert (u_original.u_delay.u_out.read_q == u_mutant.u_delay.u_out.read_q);
    assert (u_original.u_delay.u_out.count_q == u_mutant.u_delay.u_out.count_q);
    if (started_q) begin
      assert (u_original.x_q == u_mutant.x_q);
    end else begin
      assert (u_original.x_q == '0);
      assert (u_mutant.x_q == '1);
      assert (u_original.u_delay.u_in.count_q == '0);
      assert (u_original.u_delay.write_q == u_original.u_delay.read_q);
      assert (!u_original.u_delay.read_pending_q);
      assert (u_original.u_delay.u_out.count_q == '0);
    end
  end

  // Outputs, every payload in every cycle
  always_comb begin
    assert (original == mutant);
  end

endmodule
