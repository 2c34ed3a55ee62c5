// Testbench wrapper of tmk_top with flat ports for the C++ harness
module tmk_tb
  import tmk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB requester
    input  logic [RegAddrWidth-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [    RegWidth-1:0] pwdata_i,
    input  logic [  RegWidth/8-1:0] pstrb_i,
    output logic                    pready_o,
    output logic [    RegWidth-1:0] prdata_o,
    output logic                    pslverr_o,

    // AXI write address
    output logic                 aw_valid_o,
    input  logic                 aw_ready_i,
    output logic [  IdWidth-1:0] aw_id_o,
    output logic [AddrWidth-1:0] aw_addr_o,
    output logic [          7:0] aw_len_o,
    output logic [          2:0] aw_size_o,
    output logic [          1:0] aw_burst_o,
    output logic                 aw_lock_o,
    output logic [          3:0] aw_cache_o,
    output logic [          2:0] aw_prot_o,
    output logic [          3:0] aw_qos_o,
    output logic [          3:0] aw_region_o,

    // AXI write data
    output logic                 w_valid_o,
    input  logic                 w_ready_i,
    output logic [DataWidth-1:0] w_data_o,
    output logic [StrbWidth-1:0] w_strb_o,
    output logic                 w_last_o,

    // AXI write response
    input  logic               b_valid_i,
    output logic               b_ready_o,
    input  logic [IdWidth-1:0] b_id_i,
    input  logic [        1:0] b_resp_i,

    // AXI read address
    output logic                 ar_valid_o,
    input  logic                 ar_ready_i,
    output logic [  IdWidth-1:0] ar_id_o,
    output logic [AddrWidth-1:0] ar_addr_o,
    output logic [          7:0] ar_len_o,
    output logic [          2:0] ar_size_o,
    output logic [          1:0] ar_burst_o,
    output logic                 ar_lock_o,
    output logic [          3:0] ar_cache_o,
    output logic [          2:0] ar_prot_o,
    output logic [          3:0] ar_qos_o,
    output logic [          3:0] ar_region_o,

    // AXI read data
    input  logic                 r_valid_i,
    output logic                 r_ready_o,
    input  logic [  IdWidth-1:0] r_id_i,
    input  logic [DataWidth-1:0] r_data_i,
    input  logic [          1:0] r_resp_i,
    input  logic                 r_last_i,

    output logic irq_o
);

  tmk_apb_req_t apb_req;
  tmk_apb_rsp_t apb_rsp;
  tmk_axi_req_t axi_req;
  tmk_axi_rsp_t axi_rsp;

  // APB packing
  always_comb begin
    apb_req         = '0;
    apb_req.paddr   = paddr_i;
    apb_req.psel    = psel_i;
    apb_req.penable = penable_i;
    apb_req.pwrite  = pwrite_i;
    apb_req.pwdata  = pwdata_i;
    apb_req.pstrb   = pstrb_i;
  end

  assign pready_o  = apb_rsp.pready;
  assign prdata_o  = apb_rsp.prdata;
  assign pslverr_o = apb_rsp.pslverr;

  // AXI response packing
  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready  = w_ready_i;
    axi_rsp.b_valid  = b_valid_i;
    axi_rsp.b.id     = b_id_i;
    axi_rsp.b.resp   = b_resp_i;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.r_valid  = r_valid_i;
    axi_rsp.r.id     = r_id_i;
    axi_rsp.r.data   = r_data_i;
    axi_rsp.r.resp   = r_resp_i;
    axi_rsp.r.last   = r_last_i;
  end

  // AXI request unpacking
  assign aw_valid_o  = axi_req.aw_valid;
  assign aw_id_o     = axi_req.aw.id;
  assign aw_addr_o   = axi_req.aw.addr;
  assign aw_len_o    = axi_req.aw.len;
  assign aw_size_o   = axi_req.aw.size;
  assign aw_burst_o  = axi_req.aw.burst;
  assign aw_lock_o   = axi_req.aw.lock;
  assign aw_cache_o  = axi_req.aw.cache;
  assign aw_prot_o   = axi_req.aw.prot;
  assign aw_qos_o    = axi_req.aw.qos;
  assign aw_region_o = axi_req.aw.region;

  assign w_valid_o   = axi_req.w_valid;
  assign w_data_o    = axi_req.w.data;
  assign w_strb_o    = axi_req.w.strb;
  assign w_last_o    = axi_req.w.last;

  assign b_ready_o   = axi_req.b_ready;

  assign ar_valid_o  = axi_req.ar_valid;
  assign ar_id_o     = axi_req.ar.id;
  assign ar_addr_o   = axi_req.ar.addr;
  assign ar_len_o    = axi_req.ar.len;
  assign ar_size_o   = axi_req.ar.size;
  assign ar_burst_o  = axi_req.ar.burst;
  assign ar_lock_o   = axi_req.ar.lock;
  assign ar_cache_o  = axi_req.ar.cache;
  assign ar_prot_o   = axi_req.ar.prot;
  assign ar_qos_o    = axi_req.ar.qos;
  assign ar_region_o = axi_req.ar.region;

  assign r_ready_o   = axi_req.r_ready;

  tmk_top u_top (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o    (irq_o)
  );

  // Assertions
  // The C++ harness checks the same rules with context; these catch a slip that
  // happens between two harness samples, for example in a port reset.
  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(axi_req.aw))
  else $error("tmk_tb: AW dropped or changed before AWREADY");

  assert property (w_valid_o && !w_ready_i |=> w_valid_o && $stable(axi_req.w))
  else $error("tmk_tb: W dropped or changed before WREADY");

  assert property (ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(axi_req.ar))
  else $error("tmk_tb: AR dropped or changed before ARREADY");

  // Read as for PREADY: high from the first clock edge after reset
  assert property ($past(rst_ni) |-> r_ready_o && b_ready_o)
  else $error("tmk_tb: R or B ready low out of reset");

  assert property (w_valid_o |-> &w_strb_o)
  else $error("tmk_tb: W beat with a strobe cleared");

  assert property (ar_valid_o |-> ar_burst_o == AxiBurstIncr && ar_size_o == AxiSize16)
  else $error("tmk_tb: AR not INCR of 16-byte beats");

  assert property (aw_valid_o |-> aw_burst_o == AxiBurstIncr && aw_size_o == AxiSize16)
  else $error("tmk_tb: AW not INCR of 16-byte beats");

  // Outputs in reset, sampled on the clock while rst_ni is low
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      assert (!ar_valid_o && !aw_valid_o && !w_valid_o && !r_ready_o && !b_ready_o && !pready_o
              && !irq_o)
      else $error("tmk_tb: a valid, ready or irq output is high in reset");
    end
  end

endmodule
