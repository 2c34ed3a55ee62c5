# Elaboration check of the synthesis build, run by make elab
set top $::env(ELAB_TOP)
set json $::env(ELAB_JSON)
set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --empty-blackboxes \
  -f $::env(ELAB_FILELIST) syn/asap7/fakeram7_bb.sv]
if {$top ne ""} {
  lappend slang_args --top $top
}

yosys read_slang {*}$slang_args
if {$top ne ""} {
  yosys hierarchy -check -top $top
} else {
  # Keep every module that the frontend elaborated as a top
  yosys setattr -mod -unset top
  yosys hierarchy -check
}
yosys proc
yosys check -nolatches
yosys memory_collect
yosys write_json $json

# Loops and drivers that cross module boundaries
yosys flatten
yosys check -nolatches
yosys stat
