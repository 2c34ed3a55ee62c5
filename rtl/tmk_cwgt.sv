// Census transform and weight generation between the line-buffer rings
module tmk_cwgt
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tmk_frame_cfg_t  cfg_i,
    input  logic            frame_start_i,
    input  logic            frame_abort_i,
    input  tmk_census_col_t census_col_i,
    input  logic            census_col_valid_i,
    output logic            census_col_ready_o,
    output tmk_agg_word_t   agg_word_o,
    output logic            agg_word_valid_o,
    input  logic            agg_word_ready_i,
    input  tmk_agg_col_t    agg_col_i,
    input  logic            agg_col_valid_i,
    output logic            agg_col_ready_o,
    output tmk_col_pkt_t    pkt_o,
    output logic            pkt_valid_o,
    input  logic            pkt_ready_i
);

  // Census ring side
  tmk_cwgt_census #(
      .Cfg(Cfg)
  ) u_census (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .col_i        (census_col_i),
      .col_valid_i  (census_col_valid_i),
      .col_ready_o  (census_col_ready_o),
      .word_o       (agg_word_o),
      .word_valid_o (agg_word_valid_o),
      .word_ready_i (agg_word_ready_i)
  );

  // Aggregation ring side
  tmk_cwgt_weight #(
      .Cfg(Cfg)
  ) u_weight (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_start_i(frame_start_i),
      .frame_abort_i(frame_abort_i),
      .col_i        (agg_col_i),
      .col_valid_i  (agg_col_valid_i),
      .col_ready_o  (agg_col_ready_o),
      .pkt_o        (pkt_o),
      .pkt_valid_o  (pkt_valid_o),
      .pkt_ready_i  (pkt_ready_i)
  );

endmodule
