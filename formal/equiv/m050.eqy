# m050 (reset value of the beat counts in tmk_mesh_fetch) at the shipping
# configuration and camera 0, for widths up to the specified 1280
[gold]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv rtl/tmk_mesh_fetch.sv formal/equiv/tmk_mesh_fetch_env.sv --top tmk_mesh_fetch_env
prep -top tmk_mesh_fetch_env

[gate]
read_slang -DSYNTHESIS -y rtl rtl/tmk_pkg.sv build/formal/equiv/m050/tmk_mesh_fetch.sv formal/equiv/tmk_mesh_fetch_env.sv --top tmk_mesh_fetch_env
prep -top tmk_mesh_fetch_env

# The counts keep their reset values until the first frame start or abort,
# while the fetcher is idle, so they are no match point
[match *]
gold-nomatch u_fetch.count_q

# One partition. It needs the invariant that the counts differ only while the
# fetcher is idle, which no induction depth finds and pdr does.
[partition *]
name all *

[strategy pdr]
use sby
engine abc pdr
