# m069 (row limit of tmk_burst_beats in tmk_pkg widened from < to <=) on the
# function alone, over every page beat and every count of beats left. The
# function has no state, so equal outputs for every input also make
# tmk_post_plane and tmk_mesh_fetch, which call it, unchanged.
[gold]
read_slang rtl/tmk_pkg.sv formal/equiv/tmk_burst_beats_env.sv --top tmk_burst_beats_env
prep -top tmk_burst_beats_env

[gate]
read_slang build/formal/equiv/m069/tmk_pkg.sv formal/equiv/tmk_burst_beats_env.sv --top tmk_burst_beats_env
prep -top tmk_burst_beats_env

# One combinational partition, proved by SAT
[strategy sat]
use sat
depth 1
