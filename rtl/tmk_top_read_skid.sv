// Read request skid buffers between the read clients and tmk_rd
//
// A client lowers its request valid on its flush, and the arbiter of tmk_rd
// grants from the valids of all clients, so without a register between them a
// combinational path would run through two units to the other clients. tmk_rd
// itself stops only on an abort, so only the abort empties the skids. The
// line-count strobes of the frame record are taken on the tmk_rd side.
module tmk_top_read_skid
  import tmk_pkg::*;
(
    input  logic                        clk_i,
    // The assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        frame_abort_i,
    input  tmk_rd_req_t [RdClients-1:0] req_i,
    input  logic        [RdClients-1:0] req_valid_i,
    output logic        [RdClients-1:0] req_ready_o,
    output tmk_rd_req_t [RdClients-1:0] req_o,
    output logic        [RdClients-1:0] req_valid_o,
    input  logic        [RdClients-1:0] req_ready_i,
    output logic                        miss_left_o,
    output logic                        miss_right_o
);

  // One skid per client
  for (genvar c = 0; c < RdClients; c++) begin : gen_skid
    tmk_skid #(
        .data_t(tmk_rd_req_t)
    ) u_skid (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(frame_abort_i),
        .data_i (req_i[c]),
        .valid_i(req_valid_i[c]),
        .ready_o(req_ready_o[c]),
        .data_o (req_o[c]),
        .valid_o(req_valid_o[c]),
        .ready_i(req_ready_i[c])
    );
  end

  // Line counts. We count a line when tmk_rd takes its request, because tmk_rd
  // holds every request it takes until AR accepts it, while a request still in
  // a cache or a skid is dropped by an abort.
  assign miss_left_o  = req_valid_o[RdClientLeft] && req_ready_i[RdClientLeft];
  assign miss_right_o = req_valid_o[RdClientRight] && req_ready_i[RdClientRight];

  // Assertions
`ifndef SYNTHESIS
  for (genvar c = 0; c < RdClients; c++) begin : gen_client_check
    assert property (@(posedge clk_i) disable iff (!rst_ni || frame_abort_i)
        req_valid_i[c] && !req_ready_o[c] |=> req_valid_i[c] && $stable(
        req_i[c]
    ))
    else $error("tmk_top_read_skid: request of client %0d changed before ready", c);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_abort_i |=> req_valid_o == '0)
  else $error("tmk_top_read_skid: request left in a skid after an abort");
`endif

endmodule
