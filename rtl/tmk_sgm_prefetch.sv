// Read side of an upper path memory: walks the row above in raster order and
// keeps a short queue of path words (with the column minimum on word 0).
//
// Every word read here is written by the row above in the same order, so the
// read with index n may go once write n has gone. We count writes minus reads
// and hold a read of word k until every word of its column from k on is written,
// which also covers the minimum written with the column's last word.
module tmk_sgm_prefetch
  import tmk_pkg::*;
#(
    parameter  tmk_cfg_t    Cfg            = TmkDefaultCfg,
    parameter  int unsigned Path           = 2,
    parameter  int unsigned Depth          = 3,
    localparam int unsigned Lanes          = LaneCount,
    localparam int unsigned ColumnWords    = Cfg.MaxDisp / (2 * LaneCount),
    localparam int unsigned WordIndexWidth = (ColumnWords > 1) ? $clog2(ColumnWords) : 1,
    localparam int unsigned CountWidth     = $clog2(Depth + 1)
) (
    input  logic                                      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in disable iff, which is not a synchronous use
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                      start_i,
    input  logic                                      flush_i,
    input  logic                                      enable_i,
    input  coord_t                                    column_max_i,
    input  coord_t                                    row_max_i,
    input  logic      [WordIndexWidth-1:0]            word_max_i,
    input  logic                                      read_slot_i,
    input  logic                                      write_done_i,
    // Read request and its data one cycle later
    output logic                                      read_o,
    output coord_t                                    read_column_o,
    output logic      [WordIndexWidth-1:0]            read_word_o,
    input  sgm_path_t [               1:0][Lanes-1:0] read_data_i,
    input  sgm_path_t                                 read_minimum_i,
    // Queue head and lane 0 of the entry behind it
    input  logic                                      pop_i,
    output sgm_path_t [               1:0][Lanes-1:0] head_data_o,
    output sgm_path_t                                 head_minimum_o,
    output sgm_path_t                                 next_lane_o,
    output logic      [    CountWidth-1:0]            count_o
);

  localparam int unsigned CreditWidth = $clog2(Cfg.MaxWidth * ColumnWords + 1);

  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [CreditWidth-1:0] credit_t;

  typedef struct packed {
    sgm_path_t [1:0][Lanes-1:0] data;
    sgm_path_t                  minimum;
  } entry_t;

  if (Path < 1 || Path > 3 || Depth < 2) begin : gen_parameter_check
    $error("tmk_sgm_prefetch: Path must be 1 to 3 and Depth at least 2");
  end

  // Columns read in each row
  localparam coord_t FirstColumn = (Path == 3) ? coord_t'(1) : coord_t'(0);

  coord_t column_last;
  assign column_last = (Path == 1) ? column_max_i - 1'b1 : column_max_i;

  // Read position in the row above
  coord_t read_row_q;
  coord_t read_column_q;
  word_index_t read_word_q;
  logic done_q;
  credit_t credit_q;
  logic [CountWidth-1:0] count_q;
  logic credit_ok;
  logic read;

  assign credit_ok = credit_q > credit_t'(word_max_i) - credit_t'(read_word_q);
  assign read = enable_i && read_slot_i && !flush_i && !done_q && credit_ok &&
      count_q < CountWidth'(Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q    <= '0;
      read_column_q <= FirstColumn;
      read_word_q   <= '0;
      done_q        <= 1'b1;
    end else if (flush_i) begin
      read_row_q    <= '0;
      read_column_q <= FirstColumn;
      read_word_q   <= '0;
      done_q        <= !start_i;
    end else if (read) begin
      if (read_word_q != word_max_i) begin
        read_word_q <= read_word_q + 1'b1;
      end else begin
        read_word_q <= '0;
        if (read_column_q != column_last) begin
          read_column_q <= read_column_q + 1'b1;
        end else begin
          read_column_q <= FirstColumn;
          read_row_q    <= read_row_q + 1'b1;
          // Row H-2 is the last one read
          if (read_row_q == row_max_i - 1'b1) begin
            done_q <= 1'b1;
          end
        end
      end
    end
  end

  assign read_o        = read;
  assign read_column_o = read_column_q;
  assign read_word_o   = read_word_q;

  // Words written minus words read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (flush_i) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + credit_t'(write_done_i) - credit_t'(read);
    end
  end

  // Read data lands in the queue one cycle after its request
  logic pending_q;
  logic push;
  logic pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= read;
    end
  end

  assign push = pending_q && !flush_i;
  assign pop  = pop_i && !flush_i;

  // Shift queue, the head always in entry 0
  entry_t [Depth-1:0] entry_q;
  entry_t incoming;

  assign incoming.data    = read_data_i;
  assign incoming.minimum = read_minimum_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : gen_entry
    logic load_shift;
    logic load_incoming;

    assign load_incoming = push && (pop ? count_q == CountWidth'(i + 1) : count_q == CountWidth'(i));
    if (i + 1 < Depth) begin : gen_shift
      assign load_shift = pop && !load_incoming;
    end else begin : gen_last
      assign load_shift = 1'b0;
    end

    always_ff @(posedge clk_i) begin
      if (load_incoming) begin
        entry_q[i] <= incoming;
      end else if (load_shift) begin
        entry_q[i] <= entry_q[(i+1)%Depth];
      end
    end
  end

  assign head_data_o    = entry_q[0].data;
  assign head_minimum_o = entry_q[0].minimum;
  assign next_lane_o    = entry_q[1].data[0][0];
  assign count_o        = count_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("tmk_sgm_prefetch: pop from an empty queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> count_q < CountWidth'(Depth) || pop)
  else $error("tmk_sgm_prefetch: push into a full queue");

  if (2 ** CountWidth - 1 > Depth) begin : gen_count_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth))
    else $error("tmk_sgm_prefetch: %0d entries in a queue of %0d", count_q, Depth);
  end

  // Slots alternate, so a read slot never meets data still on its way
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_slot_i |-> !pending_q)
  else $error("tmk_sgm_prefetch: read slot while the last read data is due");

  // A write is only counted for a word that a later read takes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(credit_q == '0 && read) && !(credit_q == '1 && write_done_i))
  else $error("tmk_sgm_prefetch: credit out of range");

  cover property (@(posedge clk_i) disable iff (!rst_ni) count_q == CountWidth'(Depth));
`endif

endmodule
