# ASAP7 cell models of make netlist-test, written from the Liberty functions
#
# Verilator takes the UDP tables of the cell Verilog models, but turns every
# flop into a scheduled block of its own with a timing-check notifier, which
# makes the C++ about three times larger. The Liberty functions give plain
# assignments and flops that Verilator inlines into the part modules.
set lib_dir $::env(GLS_LIB_DIR)

foreach group {AO INVBUF OA SIMPLE} {
  yosys read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
# The clock gates have no function and are left out, so a netlist that used
# one would not elaborate. Synthesis never maps to them.
yosys read_liberty -ignore_miss_func $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
yosys write_verilog -noattr $::env(GLS_CELLS_OUT)
