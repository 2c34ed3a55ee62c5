// tmk_burst_beats of the package on free inputs, for a proof over every input
module tmk_burst_beats_env
  import tmk_pkg::*;
#(
    localparam int unsigned PageBeatWidth = 8,
    localparam int unsigned BeatsWidth    = $clog2(MaxBurstBeats + 1)
) (
    input  logic   [PageBeatWidth-1:0] page_beat_i,
    input  coord_t                     beats_left_i,
    output logic   [   BeatsWidth-1:0] beats_o
);

  assign beats_o = tmk_burst_beats(page_beat_i, beats_left_i);

endmodule
