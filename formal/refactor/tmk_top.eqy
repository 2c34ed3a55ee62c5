# tmk_top after its read request skids, line-count strobes, column packet
# skid and frame flush moved into tmk_top_read_skid and tmk_top_packet_skid
# (gate), against tmk_top at REFACTOR_BASE (gold), at the shipping
# configuration. Both are read with SYNTHESIS defined, so the assertion block
# at the end of tmk_top is left out.
#
# Every unit is a black box in both designs: tmk_regs, tmk_rd, tmk_mesh,
# tmk_tcache, tmk_remap, tmk_lbuf, tmk_cwgt, tmk_vagg, tmk_hagg, tmk_sel and
# tmk_post. read_slang cannot black-box a module with a type parameter, so
# the design is read with its hierarchy and the units are emptied after.
# What moved lies outside them, and the units have equivalence proofs or
# unchanged sources of their own. Each unit instance is then a cut
# point whose inputs are proved equal and whose outputs are taken as equal, so
# the proof covers the skids, the flush, the strobes and every wire between the
# units and the ports.
[gold]
read_slang -DSYNTHESIS --keep-hierarchy -y @GOLD@/rtl @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_top.sv --top tmk_top
blackbox tmk_regs$* tmk_rd$* tmk_mesh$* tmk_tcache$* tmk_remap$* tmk_lbuf$* tmk_cwgt$* tmk_vagg$* tmk_hagg$* tmk_sel$* tmk_post$*
hierarchy -top tmk_top
prep -flatten -top tmk_top

[gate]
read_slang -DSYNTHESIS --keep-hierarchy -y @GATE@/rtl @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_top.sv --top tmk_top
blackbox tmk_regs$* tmk_rd$* tmk_mesh$* tmk_tcache$* tmk_remap$* tmk_lbuf$* tmk_cwgt$* tmk_vagg$* tmk_hagg$* tmk_sel$* tmk_post$*
hierarchy -top tmk_top
prep -flatten -top tmk_top

# Port aliases of the flattened modules would otherwise give a unit input two
# names in the gate, which the partitioner takes for conflicting matches
[options]
insbuf off

# The skid registers keep their names below the new instances. Only the
# registers are matched, so that a changed connection of a skid shows as a
# failed partition and not as a conflicting match.
[match tmk_top]
gold-match /gen_rd_skid\[(\d+)\]\.u_rd_skid\.(\w+_q)/ /u_read_skid\.gen_skid\[\1\]\.u_skid\.\2/
gold-match u_pkt_skid.*_q u_packet_skid.u_skid.\1_q

# The payload bits of the packet skid form one partition, because one
# partition for each of its 266 bit groups spends minutes starting solvers
[partition tmk_top]
name packet_data u_pkt_skid.data_q
name packet_data u_pkt_skid.spare_q

[strategy sat]
use sat
depth 2
