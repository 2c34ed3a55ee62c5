// Layout top of the two sample FIFOs of the left tile cache, input and in-order
module tmk_tcache_fifo_layout
  import tmk_pkg::*;
#(
    parameter int unsigned InputDepth = 2,
    parameter int unsigned FifoDepth  = TmkDefaultCfg.LeftFifoDepth
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         flush_i,
    input  logic                                         input_push_i,
    input  tmk_sample_t                                  input_data_i,
    output logic                                         input_full_o,
    input  logic                                         input_pop_i,
    output logic                                         input_valid_o,
    output tmk_sample_t                                  input_data_o,
    output logic              [$clog2(InputDepth+1)-1:0] input_count_o,
    input  logic                                         entry_push_i,
    input  tmk_tcache_entry_t                            entry_i,
    output logic                                         entry_full_o,
    input  logic                                         entry_pop_i,
    output logic                                         entry_valid_o,
    output tmk_tcache_entry_t                            entry_o,
    output logic              [ $clog2(FifoDepth+1)-1:0] entry_count_o
);

  tmk_fifo #(
      .Depth  (InputDepth),
      .entry_t(tmk_sample_t)
  ) u_input (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (input_push_i),
      .data_i (input_data_i),
      .full_o (input_full_o),
      .pop_i  (input_pop_i),
      .valid_o(input_valid_o),
      .data_o (input_data_o),
      .count_o(input_count_o)
  );

  tmk_fifo #(
      .Depth  (FifoDepth),
      .entry_t(tmk_tcache_entry_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (entry_push_i),
      .data_i (entry_i),
      .full_o (entry_full_o),
      .pop_i  (entry_pop_i),
      .valid_o(entry_valid_o),
      .data_o (entry_o),
      .count_o(entry_count_o)
  );

endmodule
