# Read manager at four IDs: unbounded proof (abc pdr) and reachability covers
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
multiclock off

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL tmk_pkg.sv tmk_rd.sv tmk_rd_formal.sv --top tmk_rd_formal
prep -top tmk_rd_formal

[files]
../../rtl/tmk_pkg.sv
../../rtl/tmk_rd.sv
tmk_rd_formal.sv
