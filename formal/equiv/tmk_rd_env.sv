// tmk_rd as its clients see it, with the beat payload only under its valid
module tmk_rd_env
  import tmk_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         frame_abort_i,
    input  tmk_rd_req_t  [RdClients-1:0] req_i,
    input  logic         [RdClients-1:0] req_valid_i,
    output logic         [RdClients-1:0] req_ready_o,
    output tmk_rd_beat_t                 beat_o,
    output logic         [RdClients-1:0] beat_valid_o,
    output tmk_axi_ar_t                  axi_ar_o,
    output logic                         axi_ar_valid_o,
    input  logic                         axi_ar_ready_i,
    input  tmk_axi_r_t                   axi_r_i,
    input  logic                         axi_r_valid_i,
    output logic                         axi_r_ready_o,
    output logic                         idle_o,
    output tmk_err_t                     err_o,
    output logic                         burst_o
);

  tmk_rd_beat_t beat;

  tmk_rd u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_abort_i (frame_abort_i),
      .req_i         (req_i),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready_o),
      .beat_o        (beat),
      .beat_valid_o  (beat_valid_o),
      .axi_ar_o      (axi_ar_o),
      .axi_ar_valid_o(axi_ar_valid_o),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_r_i       (axi_r_i),
      .axi_r_valid_i (axi_r_valid_i),
      .axi_r_ready_o (axi_r_ready_o),
      .idle_o        (idle_o),
      .err_o         (err_o),
      .burst_o       (burst_o)
  );

  assign beat_o = (beat_valid_o != '0) ? beat : '0;

endmodule
