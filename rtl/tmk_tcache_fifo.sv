// Sample FIFOs of the tile cache
//
// Samples from the mesh enter a two-entry skid, so that the ready seen by the
// mesh comes from a flop and not from the tag stage. The tag stage pushes each
// sample it has looked up into the in-order FIFO, and the data stage pops it
// once its lines are filled. A frame start or abort empties both FIFOs and is
// handed on as the flush of the other parts.
module tmk_tcache_fifo
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t    Cfg       = TmkDefaultCfg,
    parameter int unsigned FifoDepth = Cfg.LeftFifoDepth
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              frame_start_i,
    input  logic              frame_abort_i,
    output logic              flush_o,
    // Samples from the mesh
    input  tmk_sample_t       sample_i,
    input  logic              sample_valid_i,
    output logic              sample_ready_o,
    // Skid head to the tag stage
    output tmk_sample_t       input_sample_o,
    output logic              input_valid_o,
    input  logic              input_pop_i,
    // In-order entries from the tag stage to the data stage
    input  tmk_tcache_entry_t entry_i,
    input  logic              entry_push_i,
    output logic              entry_full_o,
    output tmk_tcache_entry_t entry_o,
    output logic              entry_valid_o,
    input  logic              entry_pop_i
);

  localparam int unsigned InputDepth = 2;

  logic input_full;

  // Occupancy of these two FIFOs is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(InputDepth+1)-1:0] input_count;
  logic [$clog2(FifoDepth+1)-1:0] entry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flush_o = frame_start_i || frame_abort_i;

  // Input skid
  tmk_fifo #(
      .Depth  (InputDepth),
      .entry_t(tmk_sample_t)
  ) u_input (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_o),
      .push_i (sample_valid_i && !input_full),
      .data_i (sample_i),
      .full_o (input_full),
      .pop_i  (input_pop_i),
      .valid_o(input_valid_o),
      .data_o (input_sample_o),
      .count_o(input_count)
  );

  assign sample_ready_o = !input_full;

  // Samples in order between the stages
  tmk_fifo #(
      .Depth  (FifoDepth),
      .entry_t(tmk_tcache_entry_t)
  ) u_entry (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_o),
      .push_i (entry_push_i),
      .data_i (entry_i),
      .full_o (entry_full_o),
      .pop_i  (entry_pop_i),
      .valid_o(entry_valid_o),
      .data_o (entry_o),
      .count_o(entry_count)
  );

  // Assertions
`ifndef SYNTHESIS
  // Sample handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_valid_i && !sample_ready_o && !flush_o |=>
      flush_o || (sample_valid_i && $stable(
      sample_i
  )));

  // In-order FIFO bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_push_i |-> !entry_full_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_pop_i |-> entry_valid_o);
`endif

endmodule
