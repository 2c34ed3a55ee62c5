# Line-buffer ring flow control: bounded SymbiYosys checks at a small size (depths in lbuf.sby)
FORMAL_TESTS += formal-lbuf

.PHONY: formal-lbuf
formal-lbuf:
	mkdir -p build/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d ../../build/formal/lbuf_full lbuf.sby full
	cd formal/lbuf && TMPDIR=/tmp sby -f -d ../../build/formal/lbuf_bmc lbuf.sby bmc
