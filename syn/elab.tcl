# Elaboration check of the synthesis build, run by make elab
yosys read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --empty-blackboxes \
  -f syn/tmk_syn.f syn/asap7/fakeram7_bb.sv --top tmk_top
yosys hierarchy -check -top tmk_top
yosys proc
yosys check -nolatches
yosys memory_collect
yosys write_json $::env(ELAB_JSON)

# Loops and drivers that cross module boundaries
yosys flatten
yosys check -nolatches
yosys stat
