# Line-buffer ring at 3x5 pixels on 4 banks: unbounded proof and covers
FORMAL_TESTS += formal-lbuf

.PHONY: formal-lbuf
formal-lbuf:
	@mkdir -p build/formal
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(CURDIR)/build/formal/lbuf_prove lbuf.sby prove
	cd formal/lbuf && TMPDIR=/tmp sby -f -d $(CURDIR)/build/formal/lbuf_cover lbuf.sby cover
