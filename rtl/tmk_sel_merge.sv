// Merge of two sorted (cost, disparity) lists, keeping the lowest entries
//
// Every entry of list a has a lower disparity than every entry of list b, so
// a wins a tie. Each entry's place follows from one row of comparisons, so
// the depth is one comparator plus a small count and select.
module tmk_sel_merge #(
    parameter int unsigned InLength  = 4,
    parameter int unsigned OutLength = 4,
    parameter int unsigned KeyWidth  = 28,
    parameter int unsigned IdxWidth  = 7
) (
    input  logic [ InLength-1:0][KeyWidth-1:0] a_key_i,
    input  logic [ InLength-1:0][IdxWidth-1:0] a_idx_i,
    input  logic [ InLength-1:0][KeyWidth-1:0] b_key_i,
    input  logic [ InLength-1:0][IdxWidth-1:0] b_idx_i,
    output logic [OutLength-1:0][KeyWidth-1:0] key_o,
    output logic [OutLength-1:0][IdxWidth-1:0] idx_o
);

  localparam int unsigned RankWidth = $clog2(2 * InLength);

  typedef logic [RankWidth-1:0] rank_t;

  // Pairwise order, a_first[i][j] when a[i] comes before b[j]
  logic [InLength-1:0][InLength-1:0] a_first;
  rank_t [InLength-1:0] a_rank;
  rank_t [InLength-1:0] b_rank;

  always_comb begin
    for (int i = 0; i < InLength; i++) begin
      for (int j = 0; j < InLength; j++) begin
        a_first[i][j] = a_key_i[i] <= b_key_i[j];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < InLength; i++) begin
      a_rank[i] = rank_t'(i);
      for (int j = 0; j < InLength; j++) begin
        a_rank[i] = a_rank[i] + rank_t'(!a_first[i][j]);
      end
    end
    for (int j = 0; j < InLength; j++) begin
      b_rank[j] = rank_t'(j);
      for (int i = 0; i < InLength; i++) begin
        b_rank[j] = b_rank[j] + rank_t'(a_first[i][j]);
      end
    end
  end

  // Select by rank
  always_comb begin
    for (int k = 0; k < OutLength; k++) begin
      key_o[k] = '0;
      idx_o[k] = '0;
      for (int i = 0; i < InLength; i++) begin
        if (a_rank[i] == rank_t'(k)) begin
          key_o[k] = key_o[k] | a_key_i[i];
          idx_o[k] = idx_o[k] | a_idx_i[i];
        end
        if (b_rank[i] == rank_t'(k)) begin
          key_o[k] = key_o[k] | b_key_i[i];
          idx_o[k] = idx_o[k] | b_idx_i[i];
        end
      end
    end
  end

endmodule
