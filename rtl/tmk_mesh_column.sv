// Vertical node interpolation of one camera
//
// For every output row y and node column n this stage reads node n of node
// rows m = y >> 4 and m + 1 from the row buffer RAM, one after the other, and
// forms the column value V = (16 - fy) A + fy C = 16 A + fy (C - A) for x and
// y, exact in 36 bits. Beat writes from the fetcher own the RAM port in any
// cycle they need it, so reads wait for a free cycle. The values go in raster
// order into a FIFO, and a node is only started while the FIFO has room for
// everything in flight.
module tmk_mesh_column
  import tmk_pkg::*;
#(
    parameter tmk_cfg_t Cfg = TmkDefaultCfg,
    localparam int unsigned NodeBeats = (Cfg.MaxWidth / 2 + 8 + 15) / 16,
    localparam int unsigned RamAddrWidth = $clog2(Cfg.MeshRowBuffers * NodeBeats),
    localparam int unsigned NodeRowWidth = $clog2(Cfg.MaxHeight / 16 + 2),
    localparam int unsigned Buffers = Cfg.MeshRowBuffers,
    localparam int unsigned BufferWidth = $clog2(Buffers),
    localparam int unsigned NodeWidth = 32,
    localparam int unsigned ColumnWidth = NodeWidth + 4
) (
    input  logic                                       clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                       frame_start_i,
    input  logic                                       frame_abort_i,
    input  coord_t                                     width_i,
    input  coord_t                                     height_i,
    input  logic   [NodeRowWidth-1:0]                  rows_started_i,
    input  logic   [     Buffers-1:0]                  buffer_full_i,
    output logic   [NodeRowWidth-1:0]                  node_row_o,
    input  logic                                       write_i,
    output logic                                       read_o,
    output logic   [RamAddrWidth-1:0]                  read_addr_o,
    input  logic   [   DataWidth-1:0]                  read_data_i,
    output logic   [             1:0][ColumnWidth-1:0] column_o,
    output logic                                       column_valid_o,
    input  logic                                       column_pop_i
);

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned PendingWidth = $clog2(FifoDepth + 1);
  localparam int unsigned NodeIndexWidth = CoordWidth - 4 + 1;
  localparam int unsigned DiffWidth = NodeWidth + 1;
  localparam int unsigned LowWidth = DiffWidth + 2;
  localparam int unsigned HighWidth = DiffWidth + 4;

  typedef logic [NodeIndexWidth-1:0] node_index_t;
  typedef logic [NodeRowWidth-1:0] node_row_t;
  typedef logic [BufferWidth-1:0] buffer_t;
  typedef logic signed [NodeWidth-1:0] node_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [LowWidth-1:0] low_t;
  typedef logic signed [HighWidth-1:0] high_t;
  typedef logic signed [ColumnWidth-1:0] column_t;

  logic clear;
  assign clear = frame_start_i || frame_abort_i;

  function automatic buffer_t next_buffer(input buffer_t buffer);
    return (buffer == buffer_t'(Buffers - 1)) ? '0 : buffer + 1'b1;
  endfunction

  // Position of the next node
  logic                           active_q;
  coord_t                         row_q;
  node_index_t                    node_q;
  buffer_t                        top_q;
  buffer_t                        bottom_q;
  logic                           bottom_phase_q;
  logic        [PendingWidth-1:0] pending_q;

  node_row_t                      node_row;
  node_index_t                    last_node;
  coord_t                         last_row;
  logic                           rows_ready;
  logic                           issue;
  logic                           finish;

  assign node_row = node_row_t'(row_q >> 4);
  assign last_node = node_index_t'(width_i >> 4);
  assign last_row = height_i - 1'b1;
  assign rows_ready = ({1'b0, rows_started_i} > ({1'b0, node_row} + 1'b1)) &&
      buffer_full_i[top_q] && buffer_full_i[bottom_q];

  // A node takes two reads, the top row first and then the bottom row
  assign issue = active_q && !bottom_phase_q && rows_ready &&
      (pending_q < PendingWidth'(FifoDepth)) && !write_i && !clear;
  assign finish = bottom_phase_q && !write_i && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      row_q          <= '0;
      node_q         <= '0;
      top_q          <= '0;
      bottom_q       <= '0;
      bottom_phase_q <= 1'b0;
    end else if (clear) begin
      active_q       <= !frame_abort_i;
      row_q          <= '0;
      node_q         <= '0;
      top_q          <= '0;
      bottom_q       <= buffer_t'(1);
      bottom_phase_q <= 1'b0;
    end else if (issue) begin
      bottom_phase_q <= 1'b1;
    end else if (finish) begin
      bottom_phase_q <= 1'b0;
      if (node_q == last_node) begin
        node_q <= '0;
        if (row_q == last_row) begin
          active_q <= 1'b0;
        end else begin
          row_q <= row_q + 1'b1;
          if (row_q[3:0] == 4'hf) begin
            top_q    <= bottom_q;
            bottom_q <= next_buffer(bottom_q);
          end
        end
      end else begin
        node_q <= node_q + 1'b1;
      end
    end
  end

  // After the last row the node row reads past the end, which releases every
  // buffer, but the fetcher has already started every row by then
  assign node_row_o = active_q ? node_row : node_row_t'(height_i >> 4);

  // Buffer b holds the beats from RAM address b * NodeBeats
  function automatic logic [RamAddrWidth-1:0] buffer_base(input buffer_t buffer);
    return RamAddrWidth'(buffer) * RamAddrWidth'(NodeBeats);
  endfunction

  assign read_o = issue || finish;
  assign read_addr_o = buffer_base(bottom_phase_q ? bottom_q : top_q) + RamAddrWidth'(node_q >> 1);

  // Read stages: the RAM answers one cycle after each read
  logic       top_valid_q;
  logic       bottom_valid_q;
  logic       read_odd_q;
  logic [3:0] read_fy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_valid_q    <= 1'b0;
      bottom_valid_q <= 1'b0;
    end else begin
      top_valid_q    <= issue;
      bottom_valid_q <= finish;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_odd_q <= node_q[0];
      read_fy_q  <= row_q[3:0];
    end
  end

  // Node selection, a node is x then y in 64 bits
  logic [63:0] read_node;
  logic [63:0] top_node_q;

  assign read_node = read_odd_q ? read_data_i[127:64] : read_data_i[63:0];

  always_ff @(posedge clk_i) begin
    if (top_valid_q) begin
      top_node_q <= read_node;
    end
  end

  // Difference stage
  logic        diff_valid_q;
  logic  [3:0] diff_fy_q;
  node_t [1:0] diff_top_q;
  diff_t [1:0] diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= bottom_valid_q && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bottom_valid_q) begin
      diff_fy_q <= read_fy_q;
      for (int unsigned c = 0; c < 2; c++) begin
        diff_top_q[c] <= top_node_q[32*c+:32];
        diff_q[c] <= diff_t'(signed'(read_node[32*c+:32])) - diff_t'(signed'(top_node_q[32*c+:32]));
      end
    end
  end

  // Partial products of fy (C - A)
  logic        part_valid_q;
  node_t [1:0] part_top_q;
  low_t  [1:0] part_low_q;
  high_t [1:0] part_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= diff_valid_q && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (diff_valid_q) begin
      for (int unsigned c = 0; c < 2; c++) begin
        part_top_q[c] <= diff_top_q[c];
        part_low_q[c] <= (diff_fy_q[0] ? low_t'(diff_q[c]) : '0) +
            (diff_fy_q[1] ? low_t'(diff_q[c]) <<< 1 : '0);
        part_high_q[c] <= (diff_fy_q[2] ? high_t'(diff_q[c]) <<< 2 : '0) +
            (diff_fy_q[3] ? high_t'(diff_q[c]) <<< 3 : '0);
      end
    end
  end

  // Product stage
  logic          product_valid_q;
  column_t [1:0] product_base_q;
  high_t   [1:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= part_valid_q && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      for (int unsigned c = 0; c < 2; c++) begin
        product_base_q[c] <= column_t'(part_top_q[c]) <<< 4;
        product_q[c] <= high_t'(part_low_q[c]) + part_high_q[c];
      end
    end
  end

  // Column value, |V| <= 16 * 2^31 fits 36 bits signed
  logic signed [HighWidth:0] column_sum[2];
  column_t [1:0] column_value;

  for (genvar c = 0; c < 2; c++) begin : gen_sum
    assign column_sum[c]   = (HighWidth + 1)'(product_base_q[c]) + (HighWidth + 1)'(product_q[c]);
    assign column_value[c] = column_t'(column_sum[c]);
  end

  // Column FIFO
  logic column_fifo_valid;
  // The pending count keeps the FIFO from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic column_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(FifoDepth+1)-1:0] column_count;

  tmk_fifo #(
      .Depth  (FifoDepth),
      .entry_t(column_t[1:0])
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(clear),
      .push_i (product_valid_q && !clear),
      .data_i (column_value),
      .full_o (column_full),
      .pop_i  (column_pop_i && !clear),
      .valid_o(column_fifo_valid),
      .data_o (column_o),
      .count_o(column_count)
  );

  assign column_valid_o = column_fifo_valid && !frame_abort_i;

  // Reads in flight and values waiting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (clear) begin
      pending_q <= '0;
    end else if (issue && !column_pop_i) begin
      pending_q <= pending_q + 1'b1;
    end else if (column_pop_i && !issue) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) column_pop_i |-> column_valid_o)
  else $error("tmk_mesh_column: pop of an empty column FIFO");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= PendingWidth'(FifoDepth))
  else $error("tmk_mesh_column: more values pending than FIFO entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q >= PendingWidth'(column_count))
  else $error("tmk_mesh_column: pending count below FIFO count");

  // Node rows in use are never refetched: once both are ready they stay
  // ready until the stage moves to the next node row
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q && rows_ready && !clear &&
                   !(finish && (node_q == last_node) && (row_q[3:0] == 4'hf)) |=>
                   clear || rows_ready)
  else $error("tmk_mesh_column: row buffer overwritten while in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q && !clear |-> (node_q <= last_node) && (row_q < height_i))
  else $error("tmk_mesh_column: position beyond the frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_o |-> !write_i)
  else $error("tmk_mesh_column: read in a write cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bottom_phase_q && !clear |-> rows_ready)
  else $error("tmk_mesh_column: node rows released between the two reads");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> top_q != bottom_q)
  else $error("tmk_mesh_column: both node rows in one buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue |-> ({1'b0, node_row} + 1'b1) <= (NodeRowWidth + 1)'(height_i >> 4))
  else $error("tmk_mesh_column: read of a node row beyond the mesh");

  // Column value bounds
  for (genvar c = 0; c < 2; c++) begin : gen_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     product_valid_q |-> (column_sum[c] >= -(HighWidth + 1)'(64'sd1 <<< 35)) &&
                     (column_sum[c] < (HighWidth + 1)'(64'sd1 <<< 35)))
    else $error("tmk_mesh_column: column value beyond 36 bits");
  end
`endif

endmodule
