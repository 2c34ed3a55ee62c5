# m010 (reset value of row_q in tmk_mesh_column) at the shipping configuration
[gold]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv rtl/tmk_mesh_column.sv formal/equiv/tmk_mesh_column_env.sv --top tmk_mesh_column_env
prep -top tmk_mesh_column_env

[gate]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv build/formal/equiv/m010/tmk_mesh_column.sv formal/equiv/tmk_mesh_column_env.sv --top tmk_mesh_column_env
prep -top tmk_mesh_column_env

# row_q keeps its reset value until the first frame start or abort, while the
# stage is idle, so neither it nor the nets computed from it are match points
[match *]
gold-nomatch u_column.row_q
gold-nomatch u_column.node_row
gold-nomatch u_column.rows_ready

# Everything that reads row_q goes into one partition with the idle state
[partition *]
name row node_row_o
name row u_column.active_q
name row u_column.bottom_phase_q
name row u_column.issue
name row u_column.finish
name row u_column.read_fy_q
name row u_column.top_q
name row u_column.bottom_q

[strategy induction]
use sat
depth 1

# The row partition needs the invariant that row_q differs only while the
# stage is idle, which no induction depth finds and pdr does
[strategy pdr]
pin tmk_mesh_column_env.row
use sby
engine abc pdr
