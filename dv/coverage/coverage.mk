# Line and branch coverage of the top-level tests, included from the repository
# Makefile after dv/harness/harness.mk, whose source lists it reuses

COVERAGE_DIR        ?= $(BUILD)/coverage
COVERAGE_BIN        := $(COVERAGE_DIR)/tmk_harness
COVERAGE_LIMIT      := 90
COVERAGE_JOBS       ?= $(or $(TEST_JOBS),2)
COVERAGE_BUILD_JOBS ?= $(or $(HARNESS_BUILD_JOBS),2)
COVERAGE_EXCLUDE    := dv/coverage/exclusions.txt
COVERAGE_FEATURES   ?= dv/tests/features.txt
COVERAGE_BINS       := dv/coverage/cover_bins.txt

# The 1280x96 throughput strips run about eight minutes each under coverage, so
# they are left out to keep the stage near ten minutes. The first four reached
# no point that the rest of the list misses. The two at offset 128 repeat the
# offset of offset_128_d128 and offset_base128_scenes at full width.
# COVERAGE_SKIP= runs the whole list.
COVERAGE_SKIP       ?= path_throughput_identity mesh_throughput_vertical \
                       sgm_throughput_identity sgm_throughput_vertical \
                       offset_throughput_identity offset_throughput_vertical
COVERAGE_ONLY       := $(shell sed -e 's/\#.*//' dv/tests/list | awk 'NF >= 2 {print $$1}' \
                         | grep -vxF $(patsubst %,-e %,$(or $(COVERAGE_SKIP),-)) | paste -sd, -)

# The harness build of make harness with line coverage (branch points
# included), the cover groups of dv/harness/tmk_tb_cover.sv and no toggle
# coverage. The bound writer saves each test's counters at the end of the run.
COVERAGE_VFLAGS := $(subst --build -j $(HARNESS_BUILD_JOBS) ,--build -j $(COVERAGE_BUILD_JOBS) ,$(HARNESS_VFLAGS)) \
	--coverage-line --coverage-user --output-split 4000

COVERAGE_SV  := dv/coverage/tmk_coverage_dump.sv
COVERAGE_CPP := dv/coverage/tmk_coverage_dump.cpp

.PHONY: coverage coverage-build

coverage-build: $(COVERAGE_BIN)

$(COVERAGE_BIN): $(HARNESS_RTL_FILES) $(HARNESS_CPP) $(HARNESS_HDR) $(MODEL_CPP) $(MODEL_HDR) \
		$(COVERAGE_SV) $(COVERAGE_CPP) dv/coverage/coverage.mk
	@mkdir -p $(COVERAGE_DIR)
	$(VERILATOR) $(COVERAGE_VFLAGS) --Mdir $(COVERAGE_DIR)/obj -o $(abspath $(COVERAGE_BIN)) \
		$(HARNESS_RTL) $(HARNESS_SV) $(COVERAGE_SV) \
		$(addprefix $(CURDIR)/,$(HARNESS_CPP) $(MODEL_CPP) $(COVERAGE_CPP)) \
		> $(COVERAGE_DIR)/build.log 2>&1 \
		|| { tail -40 $(COVERAGE_DIR)/build.log; echo "coverage: FAIL, harness build"; exit 1; }

# Every step runs and prints, and the target fails at the end if the list or
# the report failed
coverage: $(COVERAGE_BIN)
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat
	@mkdir -p $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs
	@echo "coverage: tests of dv/tests/list left out: $(or $(COVERAGE_SKIP),none)"
	@TMK_COVERAGE_DIR=$(COVERAGE_DIR)/data $(COVERAGE_BIN) --list dv/tests/list \
		--features $(COVERAGE_FEATURES) --known dv/tests/known_issues.txt \
		--logs $(COVERAGE_DIR)/logs --jobs $(COVERAGE_JOBS) --only $(COVERAGE_ONLY) --first $(HARNESS_FIRST) \
		| tee $(COVERAGE_DIR)/tests.out; tests=$${PIPESTATUS[0]}; \
	merged=1; verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat \
		&& verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
		$(COVERAGE_DIR)/merged.dat > /dev/null && merged=0; \
	python3 tools/coverage_report.py --data $(COVERAGE_DIR)/merged.dat \
		--exclude $(COVERAGE_EXCLUDE) --limit $(COVERAGE_LIMIT) \
		--tests $(COVERAGE_DIR)/tests.out --parts $(COVERAGE_DIR)/data \
		--logs $(COVERAGE_DIR)/logs --bins $(COVERAGE_BINS); report=$$?; \
	[ $$tests -eq 0 ] || echo "coverage: FAIL, the test list failed under the coverage build"; \
	[ $$merged -eq 0 ] || echo "coverage: FAIL, verilator_coverage could not merge or annotate"; \
	[ $$tests -eq 0 ] && [ $$merged -eq 0 ] && [ $$report -eq 0 ]
