# Read tracker proof at four IDs
FORMAL_TESTS += formal-rd

.PHONY: formal-rd
formal-rd:
	@mkdir -p build/formal
	cd formal/rd && sby -f -d $(CURDIR)/build/formal/rd_prove rd.sby prove
	cd formal/rd && sby -f -d $(CURDIR)/build/formal/rd_cover rd.sby cover
