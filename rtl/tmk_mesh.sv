// Rectification mesh and sample prefetch
//
// Each camera fetches its mesh node rows through read client 0 and keeps three
// of them, interpolates the nodes exactly to every output pixel and sends the
// clamped 2x2 tap positions as samples in raster order (left luma, left
// chroma, right luma). The two cameras run independently and share the read
// port through a round-robin arbiter, and the camera bit of the tag routes the
// returning beats.
module tmk_mesh
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg
) (
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the frame size and the mesh planes are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tmk_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           frame_start_i,
    input  logic           frame_abort_i,
    output tmk_rd_req_t    rd_req_o,
    output logic           rd_req_valid_o,
    input  logic           rd_req_ready_i,
    input  tmk_rd_beat_t   rd_beat_i,
    input  logic           rd_beat_valid_i,
    output tmk_sample_t    sample_left_o,
    output logic           sample_left_valid_o,
    input  logic           sample_left_ready_i,
    output tmk_sample_t    sample_right_o,
    output logic           sample_right_valid_o,
    input  logic           sample_right_ready_i
);

  localparam int unsigned Cameras = 2;

  tmk_rd_req_t [Cameras-1:0] req;
  logic        [Cameras-1:0] req_valid;
  logic        [Cameras-1:0] req_ready;
  logic        [Cameras-1:0] beat_valid;
  tmk_sample_t [Cameras-1:0] sample;
  logic        [Cameras-1:0] sample_valid;
  logic        [Cameras-1:0] sample_ready;
  addr_t       [Cameras-1:0] base;
  addr_t       [Cameras-1:0] stride;

  assign base[0]   = cfg_i.mesh_l_base;
  assign stride[0] = cfg_i.mesh_l_stride;
  assign base[1]   = cfg_i.mesh_r_base;
  assign stride[1] = cfg_i.mesh_r_stride;

  // Cameras
  for (genvar c = 0; c < Cameras; c++) begin : gen_camera
    assign beat_valid[c] = rd_beat_valid_i && (rd_beat_i.tag[RdTagWidth-1] == 1'(c));

    tmk_mesh_camera #(
        .Cfg   (Cfg),
        .Camera(1'(c)),
        .Chroma(c == 0)
    ) u_camera (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .frame_start_i (frame_start_i),
        .frame_abort_i (frame_abort_i),
        .width_i       (cfg_i.width),
        .height_i      (cfg_i.height),
        .base_i        (base[c]),
        .stride_i      (stride[c]),
        .req_o         (req[c]),
        .req_valid_o   (req_valid[c]),
        .req_ready_i   (req_ready[c]),
        .beat_i        (rd_beat_i),
        .beat_valid_i  (beat_valid[c]),
        .sample_o      (sample[c]),
        .sample_valid_o(sample_valid[c]),
        .sample_ready_i(sample_ready[c])
    );
  end

  assign sample_left_o        = sample[0];
  assign sample_left_valid_o  = sample_valid[0];
  assign sample_ready[0]      = sample_left_ready_i;
  assign sample_right_o       = sample[1];
  assign sample_right_valid_o = sample_valid[1];
  assign sample_ready[1]      = sample_right_ready_i;

  // Request arbitration. A request that waits for ready keeps the grant, so
  // the request port stays stable until it is accepted.
  logic grant_q;
  logic hold_q;
  logic grant;

  always_comb begin
    if (hold_q) begin
      grant = grant_q;
    end else if (&req_valid) begin
      grant = !grant_q;
    end else begin
      grant = req_valid[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b1;
      hold_q  <= 1'b0;
    end else begin
      if (rd_req_valid_o) begin
        grant_q <= grant;
      end
      hold_q <= rd_req_valid_o && !rd_req_ready_i && !frame_abort_i;
    end
  end

  assign rd_req_o       = req[grant];
  assign rd_req_valid_o = req_valid[grant];
  assign req_ready[0]   = rd_req_ready_i && !grant;
  assign req_ready[1]   = rd_req_ready_i && grant;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i && !frame_abort_i |=>
                   frame_abort_i || (rd_req_valid_o && $stable(
      rd_req_o
  )))
  else $error("tmk_mesh: read request dropped or changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sample_left_valid_o && !sample_left_ready_i && !frame_abort_i |=>
                   frame_abort_i || (sample_left_valid_o && $stable(
      sample_left_o
  )))
  else $error("tmk_mesh: left sample dropped or changed before ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sample_right_valid_o && !sample_right_ready_i && !frame_abort_i |=>
                   frame_abort_i || (sample_right_valid_o && $stable(
      sample_right_o
  )))
  else $error("tmk_mesh: right sample dropped or changed before ready");

  // Round robin once a request is accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (&req_valid) && rd_req_ready_i && !frame_abort_i |=>
                   !(&req_valid) || frame_abort_i || (grant != $past(
      grant
  )))
  else $error("tmk_mesh: one camera granted twice while the other waits");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_abort_i |-> !rd_req_valid_o && !sample_left_valid_o && !sample_right_valid_o)
  else $error("tmk_mesh: valid output while aborting");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sample_right_valid_o |-> !sample_right_o.chroma)
  else $error("tmk_mesh: chroma sample for the right camera");
`endif

endmodule
