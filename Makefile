SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

include tools/tools.mk

TOP   := gcr_top
RESET := rst
BUILD := build
NPROC := $(shell nproc)

VERILATOR ?= verilator
SLANG     ?= slang
CC        ?= cc

# build points
PARAMETERS     := NCORES L1_ENTRIES L2_ENTRIES L2_WAYS NWALKERS NDOMAINS SP_ENTRIES PWC_ENTRIES
POINTS         := min default max mixed
VALUES_min     := 2 8 512 4 2 2 16 8
VALUES_default := 8 32 2048 8 6 16 128 64
VALUES_max     := 16 64 8192 16 8 16 128 64
VALUES_mixed   := 3 12 1536 6 3 5 36 12
VALUES_layout  := $(VALUES_min)

point_parameters = $(join $(addsuffix =,$(PARAMETERS)),$(VALUES_$(1)))
point_overrides = $(addprefix -G,$(call point_parameters,$(1)))

RTL_LIST      := rtl/gcr.f
SIM_LIST      := rtl/gcr_sim.f
CHECKER_LIST  := dv/checkers.f
MACRO_MODELS  := $(sort $(wildcard rtl/macros/*.v))
DESIGN_FILES  := $(RTL_LIST) $(SIM_LIST) $(wildcard rtl/*.v rtl/include/*.vh) $(MACRO_MODELS)
CHECKER_FILES := $(CHECKER_LIST) $(wildcard dv/checkers/*.sv)
SDC           := syn/constraints/$(TOP).sdc

.PHONY: all versions lint test mutants elab synth model pnr clean FORCE
all: lint test elab

versions:
	@$(TOOL_VERSIONS)
	@$(VERILATOR) --version
	@$(SLANG) --version

# lint, RTL alone as Verilog-2005 and then with the bound checkers
lint: $(foreach p,$(POINTS),lint-rtl-$(p) lint-checkers-$(p) lint-slang-$(p))

lint-rtl-%: FORCE
	$(VERILATOR) --lint-only -Wall +1364-2005ext+v --top-module $(TOP) $(call point_overrides,$*) \
	  -F $(SIM_LIST)

lint-checkers-%: FORCE
	$(VERILATOR) --lint-only -Wall +1364-2005ext+v --top-module $(TOP) $(call point_overrides,$*) \
	  -F $(SIM_LIST) -F $(CHECKER_LIST)

lint-slang-%: FORCE
	$(SLANG) --quiet --std 1364-2005 -Wextra -Werror --top $(TOP) $(call point_overrides,$*) \
	  -F $(SIM_LIST)
	$(SLANG) --quiet -Wextra -Werror --top $(TOP) $(call point_overrides,$*) \
	  -F $(SIM_LIST) -F $(CHECKER_LIST)

# tests
#
# each test writes one line to its .result file (name, pass or fail, seconds, where to
# look) and never stops the run, so the summary sees them all. a known issue names a test
# or any leading part of its name (unit/ram covers every seed of that testbench).
TEST_DIR     := $(BUILD)/test
KNOWN_ISSUES ?= dv/known_issues.txt

# unit testbenches in the simulator
UNIT_SEEDS   ?= 1 2
UNIT_TESTS   := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
UNIT_RESULTS := $(foreach t,$(UNIT_TESTS),$(foreach s,$(UNIT_SEEDS),$(TEST_DIR)/unit/$(t)/seed$(s).result))

# top-level harness in Verilator, one build for each point and one run for each test
HARNESS_SRCS  ?= $(wildcard dv/tb/*.cpp) $(filter-out %/selftest.cpp,$(wildcard dv/refmodel/*.cpp))
HARNESS_DEPS  ?= $(wildcard dv/tb/*.h dv/refmodel/*.h)
HARNESS_FLAGS ?= -CFLAGS -I$(CURDIR)/dv/refmodel --x-initial unique --x-assign unique
HARNESS_TESTS ?= smoke idle_ports entropy_stall sv39_sizes sv48_sizes permissions malformed_ptes \
  bus_errors canonical bare_requests request_errors l1_hit hit_under_miss two_misses l1_quota \
  key_late perf_l2_latency perf_l2_throughput index_collision random_traffic random_init \
  reset_midtraffic same_page_mixed many_waiters rsp_hold walker_saturation fill_race \
  vs_sizes vs_faults vs_random
HARNESS_TESTS += fence_smoke
HARNESS_TESTS += fence_c1_held fence_c2_hit_a1 fence_c3_insert fence_c4_valid_s3 fence_c5_walk_cache \
  fence_c6_starve fence_restart_bound fence_r2_superpage_fill fence_r3_insert_a1 fence_r4_response_a1 \
  fence_last_read fence_r6_progress fence_r9_fractured fence_r10_all_cores fence_global fence_random \
  fence_random_guest fence_reset fence_handshake fence_latency
HARNESS_TESTS += csr_id_param csr_rw_reset csr_errors csr_first_cycle csr_reset_midaccess \
  csr_key_status fq_records fq_guest fq_overflow
HARNESS_TESTS += count_kinds count_four_lookups count_retry count_fence count_timing
HARNESS_TESTS += part_mask_zero part_quota_flush part_rekey part_disjoint
HARNESS_TESTS += ct_spread_single ct_spread_two_stage ct_fault ct_overrun ct_traffic ct_fence ct_release_collision
HARNESS_ARGS  ?= +seed=1
HARNESS_BIN   := V$(TOP)

# The model's evaluation code is optimized and its one-time setup code is not, which gave the
# shortest build and run together. Loops are kept as loops past four iterations, which makes the
# maximum point's model about a third as large to compile. HARNESS_JOBS compiles that many parts
# of one model at once. Line and branch coverage is collected at the default point only.
HARNESS_OPT     ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
HARNESS_UNROLL  ?= 4
HARNESS_JOBS    ?= 2
COVERAGE_POINTS ?= default

# The maximum point runs only these tests, because its model is slow to build and run. They
# cover the structures that grow with the parameters. Every test runs at the other points.
MAX_TESTS ?= smoke idle_ports sv48_sizes permissions request_errors l1_hit two_misses key_late \
  same_page_mixed many_waiters fill_race random_traffic

# runs shortened by cycles at one point, HARNESS_ARGS_<point>_<test>
HARNESS_ARGS_max_random_traffic ?= +count=60

point_tests = $(if $(filter max,$(1)),$(filter $(MAX_TESTS),$(HARNESS_TESTS)),$(HARNESS_TESTS))

TOP_RESULTS = $(if $(strip $(HARNESS_TESTS)), \
  $(foreach p,$(POINTS),$(foreach t,$(call point_tests,$(p)),$(TEST_DIR)/top/$(p)/$(t).result)), \
  $(TEST_DIR)/top/harness.result)

# result lines to PASS, FAIL and KNOWN lines, then the count of each
SUMMARIZE = awk -v known="$(KNOWN_ISSUES)" ' \
	  BEGIN { \
	    while ((getline line < known) > 0) { \
	      at = index(line, ": "); \
	      if (line !~ /^\#/ && at > 1) reason[substr(line, 1, at - 1)] = substr(line, at + 2); \
	    } \
	  } \
	  { \
	    detail = $$0; sub(/^[^ ]+ [^ ]+ [^ ]+ */, "", detail); \
	    why = ""; probe = $$1; \
	    while (probe != "") { \
	      if (probe in reason) { why = reason[probe]; break; } \
	      if (!sub(/\/[^\/]*$$/, "", probe)) probe = ""; \
	    } \
	    if (why != "") { known++; if ($$2 == "pass") passed++; \
	      printf "KNOWN %s (%s, %s s): %s\n", $$1, $$2, $$3, why; } \
	    else if ($$2 == "pass") { passed++; printf "PASS  %s (%s s)\n", $$1, $$3; } \
	    else { failed++; printf "FAIL  %s (%s s, %s)\n", $$1, $$3, detail; } \
	  } \
	  END { printf "%d known issues\n%d passed, %d failed\n", known, passed, failed; exit (failed > 0); }'

# the top-level results are expanded a second time, so that HARNESS_TESTS lines anywhere in
# this file count
.SECONDEXPANSION:
# with -j the harness builds are listed first, the largest first, because they take longest
HARNESS_BUILDS = $(if $(strip $(HARNESS_TESTS)),$(foreach p,max default mixed min,$(TEST_DIR)/top/$(p)/build.status))

test: $$(HARNESS_BUILDS) $(TEST_DIR)/refmodel.result $(UNIT_RESULTS) $$(TOP_RESULTS) $(TEST_DIR)/spike.result \
    $(TEST_DIR)/coverage.result
	@cat $(TEST_DIR)/coverage.txt 2>/dev/null || true
	@cat $(filter %.result,$^) | $(SUMMARIZE)

$(TEST_DIR)/unit/%.result: FORCE
	@mkdir -p $(TEST_DIR)/unit/$*
	@cd $(TEST_DIR)/unit/$* && \
	  if $(call SIM_RUN,$(CURDIR)/dv/unit/$(*D)/tb.f,tb_$(*D),$(patsubst seed%,%,$(*F))) > log 2>&1 \
	    && grep -q "TEST PASSED" log; then status=pass; else status=fail; fi; \
	  echo "unit/$* $$status $$SECONDS $(TEST_DIR)/unit/$*/log" > $(CURDIR)/$@

$(TEST_DIR)/top/harness.result: FORCE
	@mkdir -p $(@D)
	@echo "top/harness fail 0 no top-level tests are listed in HARNESS_TESTS" > $@

$(TEST_DIR)/top/%/build.status: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory $(@D)/obj/$(HARNESS_BIN) > $(@D)/build.log 2>&1; \
	  then echo pass $$SECONDS; else echo fail $$SECONDS; fi > $@

# a test passes if the harness exits 0 and reports PASS for it
$(TEST_DIR)/top/%.result: $$(@D)/build.status FORCE
	@mkdir -p $(TEST_DIR)/top/$*
	@if [ "$$(cut -d' ' -f1 $(@D)/build.status)" != pass ]; then \
	  echo "top/$* fail 0 $(@D)/build.log" > $@; \
	elif (cd $(TEST_DIR)/top/$* && $(CURDIR)/$(@D)/obj/$(HARNESS_BIN) +test=$(*F) $(HARNESS_ARGS) \
	    $(HARNESS_ARGS_$(subst /,_,$*))) \
	  > $(TEST_DIR)/top/$*/log 2>&1 && grep -q "^PASS $(*F) " $(TEST_DIR)/top/$*/log; then \
	  echo "top/$* pass $$SECONDS $(TEST_DIR)/top/$*/log" > $@; \
	else \
	  echo "top/$* fail $$SECONDS $(TEST_DIR)/top/$*/log" > $@; \
	fi

$(TEST_DIR)/top/%/obj/$(HARNESS_BIN): $(HARNESS_SRCS) $(HARNESS_DEPS) $(DESIGN_FILES) $(CHECKER_FILES)
	$(VERILATOR) --cc --exe --build -j $(HARNESS_JOBS) --unroll-count $(HARNESS_UNROLL) --assert $(if $(filter $(COVERAGE_POINTS),$*),--coverage-line --coverage-user) \
	  -MAKEFLAGS "$(HARNESS_OPT)" -Wno-fatal +1364-2005ext+v \
	  --top-module $(TOP) $(call point_overrides,$*) -Mdir $(@D) -o $(HARNESS_BIN) \
	  $(foreach p,$(call point_parameters,$*),-CFLAGS -DGCR_$(p)) \
	  $(HARNESS_FLAGS) -F $(SIM_LIST) -F $(CHECKER_LIST) $(abspath $(HARNESS_SRCS))

# line and branch coverage of the top-level tests, merged over the coverage points; measured,
# not yet gated
COVERAGE_RESULTS = $(filter $(addprefix $(TEST_DIR)/top/,$(addsuffix /%,$(COVERAGE_POINTS))),$(TOP_RESULTS))

$(TEST_DIR)/coverage.result: $$(COVERAGE_RESULTS)
	@if verilator_coverage --write $(TEST_DIR)/coverage.dat \
	    $(foreach p,$(COVERAGE_POINTS),$(TEST_DIR)/top/$(p)/*/coverage_*.dat) \
	    > $(TEST_DIR)/coverage.log 2>&1 && \
	  verilator_coverage --report summary $(TEST_DIR)/coverage.dat > $(TEST_DIR)/coverage.txt 2>&1 && \
	  grep -q "line *:" $(TEST_DIR)/coverage.txt; \
	  then echo "coverage/report pass $$SECONDS $(TEST_DIR)/coverage.txt"; \
	  else echo "coverage/report fail $$SECONDS $(TEST_DIR)/coverage.log"; fi > $@

# mutation run: every row of the mutant table is applied to a copy of the RTL and run on its
# unit testbench, which must fail. known issues apply as in make test.
MUTANT_SEEDS ?= $(UNIT_SEEDS)
MUTANT_JOBS  ?= 2
MUTANT_DIR   := $(BUILD)/mutants

mutants: FORCE
	@mkdir -p $(MUTANT_DIR)
	@rm -f $(MUTANT_DIR)/mutants.result
	@python3 dv/mutants/run.py --sim '$(call SIM_MUTANT_RUN,{filelist},{top},{seed})' \
	  --seeds '$(MUTANT_SEEDS)' --jobs $(MUTANT_JOBS) --work $(MUTANT_DIR) \
	  --results $(MUTANT_DIR)/mutants.result > $(MUTANT_DIR)/run.log 2>&1 || true
	@cat $(MUTANT_DIR)/run.log
	@test -s $(MUTANT_DIR)/mutants.result || \
	  echo "mutants/run fail 0 $(MUTANT_DIR)/run.log" > $(MUTANT_DIR)/mutants.result
	@$(SUMMARIZE) $(MUTANT_DIR)/mutants.result

# self-test of the reference model
$(TEST_DIR)/refmodel.result: FORCE
	@mkdir -p $(@D)
	@if $(CXX) -std=c++17 -O2 -Wall -Wextra -o $(@D)/refmodel_selftest $(wildcard dv/refmodel/*.cpp) \
	    > $(@D)/refmodel.log 2>&1 && $(@D)/refmodel_selftest >> $(@D)/refmodel.log 2>&1; \
	  then echo "refmodel/selftest pass $$SECONDS $(@D)/refmodel.log"; \
	  else echo "refmodel/selftest fail $$SECONDS $(@D)/refmodel.log"; fi > $@

# single-stage cross-check of the reference model on the Spike simulator
$(TEST_DIR)/spike.result: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory spike > $(@D)/spike.log 2>&1; \
	  then echo "spike/crosscheck pass $$SECONDS $(@D)/spike.log"; \
	  else echo "spike/crosscheck fail $$SECONDS $(@D)/spike.log"; fi > $@

SPIKE_DIR     := $(BUILD)/spike
SPIKE_VENV    := $(SPIKE_DIR)/venv
SPIKE_PYTHON  ?= python3.11
SPIKE_PACKAGE ?= spike==0.0.5.dev20
SPIKE         ?= $(SPIKE_VENV)/bin/spike
RISCV_PREFIX  ?= riscv64-unknown-elf-
SPIKE_MEMORY  := -m0x80000000:0x80000000,0xf0000000000000:0x10000000000

.PHONY: spike
spike: $(SPIKE_DIR)/spike_check $(SPIKE_DIR)/probe.elf | $(SPIKE_VENV)/bin/spike
	rm -f $(SPIKE_DIR)/commit.log
	$(SPIKE) --isa=rv64gc $(SPIKE_MEMORY) --instructions=20000000 -l --log-commits \
	  --log=$(SPIKE_DIR)/commit.log $(SPIKE_DIR)/probe.elf || echo "spike: simulator exited with $$?"
	$(SPIKE_DIR)/spike_check compare $(SPIKE_DIR)/expected.txt $(SPIKE_DIR)/probe.sym \
	  $(SPIKE_DIR)/commit.log

$(SPIKE_VENV)/bin/spike:
	$(SPIKE_PYTHON) -m venv $(SPIKE_VENV)
	$(SPIKE_VENV)/bin/pip install --no-cache-dir --disable-pip-version-check $(SPIKE_PACKAGE)

$(SPIKE_DIR)/spike_check: dv/spike/spike_check.cpp dv/refmodel/translate.cpp \
    dv/refmodel/page_tables.cpp $(wildcard dv/refmodel/*.h)
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/refmodel -o $@ $(filter %.cpp,$^)

$(SPIKE_DIR)/cases.S $(SPIKE_DIR)/expected.txt &: $(SPIKE_DIR)/spike_check
	$(SPIKE_DIR)/spike_check generate $(SPIKE_DIR)/cases.S $(SPIKE_DIR)/expected.txt

$(SPIKE_DIR)/probe.elf: dv/spike/probe.S dv/spike/link.ld $(SPIKE_DIR)/cases.S
	$(RISCV_PREFIX)gcc -march=rv64gc -mabi=lp64d -nostdlib -static -Wl,--no-warn-rwx-segments \
	  -T dv/spike/link.ld -o $@ dv/spike/probe.S $(SPIKE_DIR)/cases.S
	$(RISCV_PREFIX)nm $@ > $(SPIKE_DIR)/probe.sym

# structural checks of the whole design at the default point
elab:
	$(call SYNTH_LINT,$(TOP),$(call point_parameters,default),$(RTL_LIST),$(MACRO_MODELS))

# synthesis on the slow corner of the platform, the macros' Liberty last
SYNTH_POINTS := default layout
PLATFORM_DIR  = $(FLOW_HOME)/platforms/asap7
SLOW_LIBS     = $(addprefix $(PLATFORM_DIR)/lib/NLDM/, \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS    = $(patsubst rtl/macros/%.v,$(PLATFORM_DIR)/lib/NLDM/%.lib,$(MACRO_MODELS))
DONT_USE      := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth: $(foreach p,$(SYNTH_POINTS),$(BUILD)/synth/$(p)/report.txt)

$(BUILD)/synth/%/report.txt: $(DESIGN_FILES) $(SDC) tools/synth.tcl
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts' flow folder"; exit 1; }
	@mkdir -p $(@D)
	$(call SYNTH_RUN,$(TOP),$(RESET),$(call point_parameters,$*),$(RTL_LIST),$(SDC),$(SLOW_LIBS) $(MACRO_LIBS),$(DONT_USE),$(@D)) \
	  2>&1 | tee $(@D)/synth.log

# model checking of the fence and walk race, outside CI
model:
	sh dv/model/check.sh $(BUILD)/model

# place and route of the layout point with the stock flow, then its sign-off figures
PNR_DIR     := $(BUILD)/pnr
PNR_METRICS := $(PNR_DIR)/logs/asap7/$(TOP)/base

pnr: $(BUILD)/synth/layout/report.txt
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts' flow folder"; exit 1; }
	@mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/synth/layout/$(TOP).v \
	  NUM_CORES=$(NPROC) $(ROUTER_FLOW_VARS) finish 2>&1 | tee flow.log
	@cat $(PNR_METRICS)/5_2_route.json $(PNR_METRICS)/6_report.json | awk -F': ' ' \
	  { key = $$1; gsub(/[\t "]/, "", key); value = $$2 + 0; } \
	  key ~ /^finish__timing__(setup|hold)__ws$$/ { print key, value; if (value < 0) failed = 1; } \
	  key == "detailedroute__route__drc_errors" { print key, value; if (value > 0) failed = 1; } \
	  key == "finish__design__instance__count__stdcell" { print key, value; } \
	  END { exit failed; }'

clean:
	rm -rf $(BUILD)

FORCE:
