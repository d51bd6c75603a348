SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

include tools/tools.mk

TOP   := gcr_top
RESET := rst
BUILD := build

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
COVER_LIST    := dv/covers.f
MACRO_MODELS  := $(sort $(wildcard rtl/macros/*.v))
DESIGN_FILES  := $(RTL_LIST) $(SIM_LIST) $(wildcard rtl/*.v rtl/include/*.vh) $(MACRO_MODELS)
CHECKER_FILES := $(CHECKER_LIST) $(COVER_LIST) $(wildcard dv/checkers/*.sv)
SDC           := syn/constraints/$(TOP).sdc

.PHONY: all versions lint test mutants mutant-proofs formal elab synth timing timing-lane model pnr clean FORCE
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
	  -F $(SIM_LIST) -F $(CHECKER_LIST) -F $(COVER_LIST)

lint-slang-%: FORCE
	$(SLANG) --quiet --std 1364-2005 -Wextra -Werror --top $(TOP) $(call point_overrides,$*) \
	  -F $(SIM_LIST)
	$(SLANG) --quiet -Wextra -Werror --top $(TOP) $(call point_overrides,$*) \
	  -F $(SIM_LIST) -F $(CHECKER_LIST) -F $(COVER_LIST)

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
  fence_random_guest fence_reset fence_handshake fence_latency fence_all_cores_worst
HARNESS_TESTS += csr_id_param csr_rw_reset csr_errors csr_first_cycle csr_reset_midaccess \
  csr_key_status fq_records fq_guest fq_overflow
HARNESS_TESTS += count_kinds count_four_lookups count_retry count_fence count_timing
HARNESS_TESTS += part_mask_zero part_quota_flush part_rekey part_disjoint
HARNESS_TESTS += gate_smoke
HARNESS_TESTS += ct_spread_single ct_spread_two_stage ct_fault ct_overrun ct_traffic ct_fence ct_release_collision ct_release_merge
# two releases of one L1 in consecutive cycles behind a response refused just before them
HARNESS_TESTS += ct_release_back_to_back
# releases beside a response of the other L1 taken in the cycle before, swept and at random
HARNESS_TESTS += ct_release_merge_held ct_release_merge_fetch ct_release_merge_random
HARNESS_TESTS += fence_fresh_fill count_timing_seven
HARNESS_TESTS += vs_fault_causes
HARNESS_TESTS += retry_storm retry_race retry_lapse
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
MAX_TESTS += retry_storm retry_race retry_lapse

# runs shortened by cycles at one point, HARNESS_ARGS_<point>_<test>
HARNESS_ARGS_max_random_traffic ?= +count=60
HARNESS_ARGS_max_retry_storm ?= +cycles=2000
HARNESS_ARGS_max_retry_race ?= +offsets=6

# domain tag isolation at every point
HARNESS_TESTS += dom_alias dom_flush dom_fence
MAX_TESTS     += dom_alias dom_flush dom_fence

# svnapot: L1 and L2 reach of 64 KiB pages, address fences of one page, and the targets
HARNESS_TESTS += napot_l1_reach napot_l2_reach napot_fence_page napot_n2 napot_perf
MAX_TESTS     += napot_l1_reach napot_fence_page napot_n2
HARNESS_ARGS_max_napot_fence_page ?= +slots=8

# Svnapot at every point; the maximum point runs three of them, shortened
HARNESS_TESTS += napot_sizes napot_two_stage napot_random napot_reserved napot_mixed ct_spread_napot \
  napot_g_tables
MAX_TESTS     += napot_reserved napot_mixed napot_random
HARNESS_ARGS_max_napot_mixed ?= +copies=1
HARNESS_ARGS_max_napot_random ?= +count=40

# hardware A/D update: every mode, coalescing, fills, retries, bus errors, fences, constant time and targets
HARNESS_TESTS += svadu_modes svadu_zero svadu_newest_fill svadu_napot svadu_bus_errors svadu_coalesce \
  svadu_retry svadu_fence_write svadu_ct svadu_perf
MAX_TESTS     += svadu_modes svadu_zero svadu_coalesce svadu_retry svadu_fence_write svadu_bus_errors
HARNESS_ARGS_max_svadu_coalesce ?= +rounds=4
HARNESS_ARGS_max_svadu_fence_write ?= +fences=8

# A/D updates of a level-0 leaf that another master turns from or into a NAPOT leaf, makes invalid
# or reserved before the exclusive read's data beat, or whose monitor is lost twice, at both stages
HARNESS_TESTS += svadu_napot_race_s_clear_n svadu_napot_race_s_clear_v svadu_napot_race_s_reserved \
  svadu_napot_race_s_lost_twice svadu_napot_race_s_to_napot svadu_napot_race_g_clear_n \
  svadu_napot_race_g_clear_v svadu_napot_race_g_reserved svadu_napot_race_g_lost_twice \
  svadu_napot_race_g_to_napot
MAX_TESTS     += svadu_napot_race_s_clear_n svadu_napot_race_s_clear_v svadu_napot_race_s_reserved \
  svadu_napot_race_s_lost_twice svadu_napot_race_s_to_napot svadu_napot_race_g_clear_n \
  svadu_napot_race_g_clear_v svadu_napot_race_g_reserved svadu_napot_race_g_lost_twice \
  svadu_napot_race_g_to_napot

# sv57 and sv57x4: every mode pair and leaf size, whole guest-page fault GPAs, VS tables under
# 256 TiB and 512 GiB G leaves, constant time and targets
HARNESS_TESTS += sv57_single sv57_two_stage sv57_svadu gpa_wide sv57_g_tables ct_spread_modes sv57_perf
MAX_TESTS     += sv57_single sv57_two_stage sv57_svadu gpa_wide sv57_g_tables
HARNESS_ARGS_max_sv57_two_stage ?= +requests=1
HARNESS_ARGS_max_sv57_single ?= +requests=2

# a translation answered by the L2 is in the L1 and the L2 afterwards, for every size, kind and domain
HARNESS_TESTS += l1_refill l2_refill
MAX_TESTS     += l1_refill l2_refill
HARNESS_ARGS_max_l1_refill ?= +domains=4
HARNESS_ARGS_max_l2_refill ?= +domains=4

# old contexts after a fence, random traffic over every mode pair, and fences around A/D writes
HARNESS_TESTS += detach_satp detach_vsatp detach_hgatp detach_random vs_random_modes svadu_fence_issue \
  fence_last_read_ad
# at eight cores the test's own VA allocator runs out of 1 GiB regions of its Sv39 guest space
# within 60 rounds
HARNESS_ARGS_default_detach_vsatp ?= +rounds=40

# svinval: every operation, type and filter, both fence slots, done order, reset and registers
HARNESS_TESTS += svinval_ops svinval_slots svinval_order svinval_reset svinval_csr
MAX_TESTS     += svinval_ops svinval_slots svinval_order svinval_reset svinval_csr
# every case of svinval_ops runs at the minimum point; the others run an evenly spaced share
HARNESS_ARGS_mixed_svinval_ops ?= +cases=68
HARNESS_ARGS_default_svinval_ops ?= +cases=34
HARNESS_ARGS_max_svinval_ops ?= +cases=12
HARNESS_ARGS_max_svinval_slots ?= +rounds=8
HARNESS_ARGS_max_svinval_order ?= +rounds=1 +short=1
HARNESS_ARGS_max_svinval_reset ?= +rounds=2
HARNESS_ARGS_max_svinval_csr ?= +batches=4

# svinval: figures of split fences, the design-review cases V1, V3, V4 and V5, and constant
# time beside batches of invalidations
HARNESS_TESTS += svinval_perf svinval_v1 svinval_v3 svinval_v4 svinval_v5 ct_spread_svinval
MAX_TESTS     += svinval_v3 svinval_v5
HARNESS_ARGS_max_svinval_v3 ?= +rounds=8
HARNESS_ARGS_max_svinval_v5 ?= +cycles=0 +lookups=12

# Svinval races: INVALs around walks, A/D writes, context switches and fills in the bank
# pipeline, and random batches
HARNESS_TESTS += svinval_walk_edge svinval_detach svinval_fill_sweep svinval_random
MAX_TESTS     += svinval_walk_edge svinval_detach svinval_fill_sweep svinval_random
HARNESS_ARGS_max_svinval_walk_edge ?= +last=3 +around=0 +variants=2
HARNESS_ARGS_max_svinval_detach ?= +rounds=4
HARNESS_ARGS_max_svinval_fill_sweep ?= +kinds=5
HARNESS_ARGS_max_svinval_random ?= +count=5 +pages=4

# walk results and lookups waiting at a bank while other cores keep wide scans running
HARNESS_TESTS += fill_wait_scans fill_wait_fences lookup_wait_scans
MAX_TESTS     += fill_wait_scans fill_wait_fences lookup_wait_scans
HARNESS_ARGS_max_fill_wait_scans ?= +walks=2
HARNESS_ARGS_max_fill_wait_fences ?= +walks=2
HARNESS_ARGS_max_lookup_wait_scans ?= +lookups=16

# constant time beside streams of wide fences: back-to-back FENCEs of every other core, and
# batches of wide INVALs and code 3 operations beside paced walks in every first-stage mode
HARNESS_TESTS += ct_spread_fence_stream ct_spread_wide_inval
MAX_TESTS     += ct_spread_fence_stream ct_spread_wide_inval
HARNESS_ARGS_max_ct_spread_fence_stream ?= +warm=4 +modes=1 +turns=1 +walks=1
HARNESS_ARGS_max_ct_spread_wide_inval ?= +warm=4 +modes=8 +turns=1 +walks=1
# ct_spread_svinval takes only +kinds, so at the maximum point it runs the wide kinds alone
MAX_TESTS     += ct_spread_svinval
HARNESS_ARGS_max_ct_spread_svinval ?= +kinds=0x31

# held responses beside fences: an operation waits only for the held responses that it
# matches, whichever core holds them
HARNESS_TESTS += fence_drain_other fence_drain_return fence_drain_own fence_drain_page \
  fence_drain_global fence_drain_bare fence_drain_inval fence_drain_match fence_drain_match_other \
  fence_drain_beside
MAX_TESTS     += fence_drain_other fence_drain_match_other

# a discard hold of a paced request ends in its release cycle, whether or not its core takes it
HARNESS_TESTS += discard_hold_rsp_held

# a paced request's discard hold ends in its release cycle whatever its core's response channel,
# a due release that its core has not taken drains for a matching operation, and only a release
# first offered after its cycle counts as an overrun
HARNESS_TESTS += discard_hold_port_busy fence_drain_release_due discard_hold_random ct_overrun_held_release

# fills of another core beside an operation that waits for a held response, after its
# check window
HARNESS_TESTS += fill_beside_held_drain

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

test: $$(HARNESS_BUILDS) $(TEST_DIR)/refmodel.result $(UNIT_RESULTS) $$(TOP_RESULTS) $(TEST_DIR)/spike.result
	@cat $(filter %.result,$^) | $(SUMMARIZE)

$(TEST_DIR)/unit/%.result: FORCE
	@mkdir -p $(TEST_DIR)/unit/$*
	@cd $(TEST_DIR)/unit/$* && \
	  if $(call SIM_RUN,$(CURDIR)/dv/unit/$(*D)/tb.f,tb_$(*D),$(patsubst seed%,%,$(*F))) > log 2>&1 \
	    && grep -q "TEST PASSED" log; then status=pass; else status=fail; fi; \
	  echo "unit/$* $$status $$SECONDS $(TEST_DIR)/unit/$*/log" > $(abspath $@)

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
	@rm -f $(TEST_DIR)/top/$*/coverage_*.dat
	@if [ "$$(cut -d' ' -f1 $(@D)/build.status)" != pass ]; then \
	  echo "top/$* fail 0 $(@D)/build.log" > $@; \
	elif (cd $(TEST_DIR)/top/$* && $(abspath $(@D))/obj/$(HARNESS_BIN) +test=$(*F) $(HARNESS_ARGS) \
	    $(HARNESS_ARGS_$(subst /,_,$*))) \
	  > $(TEST_DIR)/top/$*/log 2>&1 && grep -q "^PASS $(*F) " $(TEST_DIR)/top/$*/log; then \
	  echo "top/$* pass $$SECONDS $(TEST_DIR)/top/$*/log" > $@; \
	else \
	  echo "top/$* fail $$SECONDS $(TEST_DIR)/top/$*/log" > $@; \
	fi

$(TEST_DIR)/top/%/obj/$(HARNESS_BIN): $(HARNESS_SRCS) $(HARNESS_DEPS) $(DESIGN_FILES) $(CHECKER_FILES)
	$(VERILATOR) --cc --exe --build -j $(HARNESS_JOBS) --unroll-count $(HARNESS_UNROLL) --assert \
	  $(if $(filter $(COVERAGE_POINTS),$*),--coverage-line --coverage-user -F $(COVER_LIST)) \
	  -MAKEFLAGS "$(HARNESS_OPT)" -Wno-fatal +1364-2005ext+v \
	  --top-module $(TOP) $(call point_overrides,$*) -Mdir $(@D) -o $(HARNESS_BIN) \
	  $(foreach p,$(call point_parameters,$*),-CFLAGS -DGCR_$(p)) \
	  $(HARNESS_FLAGS) -F $(SIM_LIST) -F $(CHECKER_LIST) $(abspath $(HARNESS_SRCS))

# line and branch coverage of rtl/ and the cover points, from the top-level runs of make test
# at the coverage points. the gate fails below the minimum, on a cover point never hit, on an
# exclusion that matches nothing, and on a run that left no coverage data.
COVERAGE_DIR        := $(TEST_DIR)/coverage
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVERAGE_SCRIPT     := dv/coverage.py
COVERAGE_MINIMUM    := 90
VERILATOR_COVERAGE  ?= verilator_coverage
COVERAGE_RESULTS     = $(filter $(addprefix $(TEST_DIR)/top/,$(addsuffix /%,$(COVERAGE_POINTS))),$(TOP_RESULTS))
COVERAGE_DATA        = $(foreach r,$(COVERAGE_RESULTS),$(r:.result=)/coverage_$(notdir $(r:.result=)).dat)

# unit testbenches built in Verilator as well, for RTL that no coverage point builds (the flop
# build of gcr_ram)
COVERAGE_UNITS      ?= ram
COVERAGE_UNIT_DATA   = $(foreach u,$(COVERAGE_UNITS),$(TEST_DIR)/coverage-unit/$(u)/coverage_unit_$(u).dat)
COVERAGE_DATA       += $(COVERAGE_UNIT_DATA)

.PHONY: coverage
coverage: $(TEST_DIR)/coverage.result
	@cat $(TEST_DIR)/coverage.txt 2>/dev/null || true
	@cat $< | $(SUMMARIZE)

$(TEST_DIR)/coverage.result: $$(COVERAGE_RESULTS) $$(COVERAGE_UNIT_DATA) $(COVERAGE_SCRIPT) \
    $(COVERAGE_EXCLUSIONS) FORCE
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@if python3 $(COVERAGE_SCRIPT) --tool $(VERILATOR_COVERAGE) --work $(COVERAGE_DIR) \
	    --exclusions $(COVERAGE_EXCLUSIONS) --known $(KNOWN_ISSUES) --minimum $(COVERAGE_MINIMUM) \
	    $(COVERAGE_DATA) \
	    > $(TEST_DIR)/coverage.txt 2>&1; \
	  then echo "coverage/gate pass $$SECONDS $(TEST_DIR)/coverage.txt"; \
	  else echo "coverage/gate fail $$SECONDS $(TEST_DIR)/coverage.txt"; fi > $@

# a unit run that fails leaves no data, which fails the gate
$(TEST_DIR)/coverage-unit/%.dat: $(DESIGN_FILES) $$(wildcard dv/unit/$$(notdir $$(*D))/*)
	@rm -rf $(@D) && mkdir -p $(@D)
	@unit=$(notdir $(*D)); \
	  if $(VERILATOR) --binary --timing --coverage-line -Wno-fatal +1364-2005ext+v -j $(HARNESS_JOBS) \
	      --top-module tb_$$unit -Mdir $(@D)/obj -o tb_$$unit -F dv/unit/$$unit/tb.f \
	      > $(@D)/build.log 2>&1 && \
	    (cd $(@D) && obj/tb_$$unit +seed=1 > log 2>&1) && grep -q "TEST PASSED" $(@D)/log; \
	  then mv $(@D)/coverage.dat $@; fi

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

# the equivalence proofs that the table's proved rows name, also run by the mutation run
mutant-proofs: FORCE
	@python3 dv/mutants/prove.py --table $(MUTANT_DIR)/prove

# formal proofs: every dv/formal/*.sby job runs in its own folder and passes only if the
# solver reports a pass. a job that cannot run, errors or ends undecided fails.
FORMAL_DIR  := $(BUILD)/formal
FORMAL_JOBS := $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby))
SBY         ?= sby

formal: $(if $(FORMAL_JOBS),$(foreach j,$(FORMAL_JOBS),$(FORMAL_DIR)/$(j).result),$(FORMAL_DIR)/none.result)
	@cat $^ | $(SUMMARIZE)

$(FORMAL_DIR)/none.result: FORCE
	@mkdir -p $(@D)
	@echo "formal/jobs fail 0 no proof jobs in dv/formal" > $@

$(FORMAL_DIR)/%.result: dv/formal/%.sby FORCE
	@mkdir -p $(@D)
	@rm -rf $(FORMAL_DIR)/$*
	@begin=$$SECONDS; \
	  if $(SBY) -f -d $(FORMAL_DIR)/$* $< > $(FORMAL_DIR)/$*.log 2>&1 && \
	    grep -q "DONE (PASS, rc=0)" $(FORMAL_DIR)/$*.log; then status=pass; else status=fail; fi; \
	  echo "formal/$* $$status $$((SECONDS - begin)) $(FORMAL_DIR)/$*.log" > $@

# self-test of the reference model
$(TEST_DIR)/refmodel.result: FORCE
	@mkdir -p $(@D)
	@if $(CXX) -std=c++17 -O2 -Wall -Wextra -o $(@D)/refmodel_selftest $(wildcard dv/refmodel/*.cpp) \
	    > $(@D)/refmodel.log 2>&1 && $(@D)/refmodel_selftest >> $(@D)/refmodel.log 2>&1; \
	  then echo "refmodel/selftest pass $$SECONDS $(@D)/refmodel.log"; \
	  else echo "refmodel/selftest fail $$SECONDS $(@D)/refmodel.log"; fi > $@

# single-stage cross-check of the reference model on the Spike simulator, Svnapot included, and
# pages remapped under SINVAL.VMA, SFENCE.W.INVAL and SFENCE.INVAL.IR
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
spike: $(SPIKE_DIR)/spike_check $(SPIKE_DIR)/probe.elf $(SPIKE_DIR)/remap_check $(SPIKE_DIR)/remap.elf \
    | $(SPIKE_VENV)/bin/spike
	rm -f $(SPIKE_DIR)/commit.log $(SPIKE_DIR)/remap.log
	$(SPIKE) --isa=rv64gc_svnapot_svadu $(SPIKE_MEMORY) --instructions=40000000 -l --log-commits \
	  --log=$(SPIKE_DIR)/commit.log $(SPIKE_DIR)/probe.elf || echo "spike: simulator exited with $$?"
	$(SPIKE_DIR)/spike_check compare $(SPIKE_DIR)/expected.txt $(SPIKE_DIR)/probe.sym \
	  $(SPIKE_DIR)/commit.log
	$(SPIKE) --isa=rv64gc_svinval $(SPIKE_MEMORY) --instructions=1000000 -l --log-commits \
	  --log=$(SPIKE_DIR)/remap.log $(SPIKE_DIR)/remap.elf || echo "spike: simulator exited with $$?"
	$(SPIKE_DIR)/remap_check compare $(SPIKE_DIR)/remap_expected.txt $(SPIKE_DIR)/remap.sym \
	  $(SPIKE_DIR)/remap.log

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

$(SPIKE_DIR)/remap_check: dv/spike/remap_check.cpp dv/refmodel/translate.cpp \
    dv/refmodel/page_tables.cpp dv/refmodel/fence.cpp $(wildcard dv/refmodel/*.h)
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/refmodel -o $@ $(filter %.cpp,$^)

$(SPIKE_DIR)/remap_cases.S $(SPIKE_DIR)/remap_expected.txt &: $(SPIKE_DIR)/remap_check
	$(SPIKE_DIR)/remap_check generate $(SPIKE_DIR)/remap_cases.S $(SPIKE_DIR)/remap_expected.txt

$(SPIKE_DIR)/remap.elf: dv/spike/remap.S dv/spike/link.ld $(SPIKE_DIR)/remap_cases.S
	$(RISCV_PREFIX)gcc -march=rv64gc_svinval -mabi=lp64d -nostdlib -static -Wl,--no-warn-rwx-segments \
	  -T dv/spike/link.ld -o $@ dv/spike/remap.S $(SPIKE_DIR)/remap_cases.S
	$(RISCV_PREFIX)nm $@ > $(SPIKE_DIR)/remap.sym

# structural checks of the whole design at the default point. a module of the list that
# nothing in the list instantiates yet is checked on its own at its default parameters
RTL_SOURCES = $(addprefix $(dir $(RTL_LIST)),$(filter %.v,$(shell cat $(RTL_LIST))))
OPEN_PAREN := (
ELAB_ROOTS  = $(filter-out $(TOP),$(shell awk ' \
  /^[ \t]*module[ \t]/ { name = $$2; sub(/[^A-Za-z0-9_].*/, "", name); defined[name] = 1 } \
  /^[ \t]*[A-Za-z_][A-Za-z0-9_]*[ \t]*\#/ || \
  /^[ \t]*[A-Za-z_][A-Za-z0-9_]*[ \t]+[A-Za-z_][A-Za-z0-9_]*[ \t]*[$(OPEN_PAREN)]/ { \
    name = $$1; sub(/[^A-Za-z0-9_].*/, "", name); used[name] = 1 } \
  END { for (name in defined) if (!(name in used)) print name }' $(RTL_SOURCES)))

elab:
	@test -n "$(RTL_SOURCES)" || { echo "no sources found in $(RTL_LIST)"; exit 1; }
	$(call SYNTH_LINT,$(TOP),$(call point_parameters,default),$(RTL_LIST),$(MACRO_MODELS))
	$(foreach root,$(sort $(ELAB_ROOTS)),$(call SYNTH_LINT,$(root),,$(RTL_LIST),$(MACRO_MODELS)) && ) true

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

# worst slack of each unit: an endpoint counts for the deepest of these modules on its
# instance path, or for the top. the index lane runs from the core request fields into
# the bank, set and key generation registers of the L1 MSHRs
TIMING_UNITS  := gcr_idx gcr_arb gcr_l1tlb gcr_l2tlb gcr_l2bank gcr_l2sp gcr_walloc \
                 gcr_walkers gcr_walk gcr_pwc gcr_axi gcr_sdn gcr_csr gcr_ctpace
TIMING_PATHS  := {lane {s_xlat_va* s_xlat_vmid* s_xlat_virt* s_xlat_domain*} \
                 {*mshr_bank_reg*/D *mshr_set_reg*/D *mshr_keygen_reg*/D}}
TIMING_SCRIPT := tools/unit_slack.tcl
TIMING_POINTS ?= default layout

# the default size with sixteen cores, for the index lane at the widest key table fan-out
VALUES_cores16 := 16 32 2048 8 6 16 128 64

# the index lanes alone under the same constraints, from the core port into capture
# registers like those of the MSHRs, at eight and at sixteen cores
LANE_LIST   ?= syn/lane/gcr_idx_lane.f
LANE_CORES  := 8 16
LANE_PATHS  := {lane {lane_va* lane_vmid* lane_virt* lane_domain*} \
               {*bank_reg*/D *set_reg*/D *keygen_reg*/D}}
LANE_PARAMS  = NCORES=$(1) NDOMAINS=16 SET_W=6

synth: $(foreach p,$(SYNTH_POINTS),$(BUILD)/synth/$(p)/report.txt)

timing: $(foreach p,$(TIMING_POINTS),$(BUILD)/synth/$(p)/report.txt)
	@for point in $(TIMING_POINTS); do \
	  echo "$$point: $$($(call SYNTH_WORST,$(BUILD)/synth/$$point))" && \
	  cat $(BUILD)/synth/$$point/units.txt || exit 1; \
	done

# a second build of each leaves the period free, with the port delays the same share of
# it, so that the period found is what the lanes need when built for speed
timing-lane: $(foreach n,$(LANE_CORES),$(BUILD)/synth/lane$(n)/report.txt $(BUILD)/synth/lane-speed$(n)/report.txt)
	@for cores in $(LANE_CORES); do \
	  echo "$$cores cores at 320 MHz: $$($(call SYNTH_WORST,$(BUILD)/synth/lane$$cores))" && \
	  grep '^path lane' $(BUILD)/synth/lane$$cores/units.txt && \
	  $(call SYNTH_ESTIMATE_FROM,$(BUILD)/synth/lane$$cores,lane_) && \
	  echo "$$cores cores built for speed: $$($(call SYNTH_PERIOD,$(BUILD)/synth/lane-speed$$cores))" || exit 1; \
	done

LANE_DEPS = $(LANE_LIST) $(wildcard syn/lane/*.v) $(DESIGN_FILES) $(SDC) $(TIMING_SCRIPT) tools/synth.tcl
LANE_RUN  = $(call SYNTH_RUN,gcr_idx_lane,$(RESET),$(call LANE_PARAMS,$(1)),$(LANE_LIST),$(SDC),$(SLOW_LIBS),$(DONT_USE),$(@D),gcr_idx,$(LANE_PATHS),$(TIMING_SCRIPT)) \
  2>&1 | tee $(@D)/synth.log || { rm -f $@; exit 1; }

$(BUILD)/synth/lane%/report.txt: $(LANE_DEPS)
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/units.txt
	$(call LANE_RUN,$*)

# clk_period is the constraint file's variable for the period
$(BUILD)/synth/lane-speed%/report.txt: SYNTH_FREE_PERIOD := clk_period
$(BUILD)/synth/lane-speed%/report.txt: $(LANE_DEPS)
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/units.txt
	$(call LANE_RUN,$*)

$(BUILD)/synth/%/report.txt: $(DESIGN_FILES) $(SDC) $(TIMING_SCRIPT) tools/synth.tcl
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts' flow folder"; exit 1; }
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/units.txt
	$(call SYNTH_RUN,$(TOP),$(RESET),$(call point_parameters,$*),$(RTL_LIST),$(SDC),$(SLOW_LIBS) $(MACRO_LIBS),$(DONT_USE),$(@D),$(TIMING_UNITS),$(TIMING_PATHS),$(TIMING_SCRIPT)) \
	  2>&1 | tee $(@D)/synth.log || { rm -f $@; exit 1; }

# gate-level checks of the layout point's synthesized netlist, outside CI: one harness test
# that runs an APB access, a two-stage walk, an L2 hit and a fence, and a run from unknown
# state through reset with the cell models, which must leave every control output known
GATE_DIR     := $(BUILD)/gate
GATE_NETLIST := $(BUILD)/synth/layout/$(TOP).v
GATE_TEST    ?= gate_smoke
CELL_MODELS   = $(addprefix $(PLATFORM_DIR)/verilog/stdcell/, \
                  asap7sc7p5t_AO_RVT_TT_201020.v \
                  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                  asap7sc7p5t_OA_RVT_TT_201020.v \
                  asap7sc7p5t_SEQ_RVT_TT_220101.v \
                  asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_SOURCES  = $(CELL_MODELS) $(abspath $(MACRO_MODELS) $(GATE_NETLIST))

.PHONY: gate
gate: $(GATE_DIR)/harness.result $(GATE_DIR)/reset.result
	@cat $^ | $(SUMMARIZE)

# the simulator builds the harness on the netlist, because Verilator's own build of the
# flattened netlist had not finished its front end after ten minutes
$(GATE_DIR)/obj/$(HARNESS_BIN): $(BUILD)/synth/layout/report.txt $(HARNESS_SRCS) $(HARNESS_DEPS)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts' flow folder"; exit 1; }
	@mkdir -p $(@D)
	$(SIM_VERILATE) --cc --exe --build -j $(HARNESS_JOBS) -MAKEFLAGS "$(HARNESS_OPT)" -Wno-fatal -Wno-lint \
	  -Wno-style --top-module $(TOP) -Mdir $(@D) -o $(HARNESS_BIN) \
	  $(foreach p,$(call point_parameters,layout),-CFLAGS -DGCR_$(p)) \
	  $(HARNESS_FLAGS) $(GATE_SOURCES) $(abspath $(HARNESS_SRCS)) > $(GATE_DIR)/build.log 2>&1

$(GATE_DIR)/harness.result: FORCE
	@mkdir -p $(@D)
	@if $(MAKE) --no-print-directory $(GATE_DIR)/obj/$(HARNESS_BIN) > $(@D)/make.log 2>&1 && \
	  (cd $(@D) && obj/$(HARNESS_BIN) +test=$(GATE_TEST) $(HARNESS_ARGS)) > $(@D)/harness.log 2>&1 && \
	  grep -q "^PASS $(GATE_TEST) " $(@D)/harness.log; \
	  then echo "gate/$(GATE_TEST) pass $$SECONDS $(@D)/harness.log"; \
	  else echo "gate/$(GATE_TEST) fail $$SECONDS $(@D)/harness.log"; fi > $@

# the testbench is linted against the netlist first, so that a port left unconnected or at
# another width fails the run. cells and macros stay unknown there, and the netlist's top is
# named as a second root so that a netlist without it is an error
GATE_RESET_LINT = $(SLANG) --quiet -Wextra -Werror --ignore-unknown-modules \
  --suppress-warnings $(GATE_NETLIST) --top tb_gate_reset,$(TOP) \
  +incdir+rtl/include $(GATE_NETLIST) dv/gate/tb_gate_reset.sv

$(GATE_DIR)/reset.result: $(BUILD)/synth/layout/report.txt dv/gate/tb_gate_reset.sv FORCE
	@mkdir -p $(@D)
	@printf '%s\n' +incdir+$(CURDIR)/rtl/include $(GATE_SOURCES) $(CURDIR)/dv/gate/tb_gate_reset.sv > $(@D)/reset.f
	@rm -f $(@D)/reset.log
	@if ! $(GATE_RESET_LINT) > $(@D)/reset_lint.log 2>&1; \
	  then echo "gate/reset_from_x fail $$SECONDS $(@D)/reset_lint.log"; \
	  elif (cd $(@D) && $(call SIM_GATE_RUN,reset.f,tb_gate_reset,1)) > $(@D)/reset.log 2>&1 && \
	  grep -q "TEST PASSED" $(@D)/reset.log; \
	  then echo "gate/reset_from_x pass $$SECONDS $(@D)/reset.log"; \
	  else echo "gate/reset_from_x fail $$SECONDS $(@D)/reset.log"; fi > $@

# model checking of the fence and walk race, outside CI
model:
	sh dv/model/check.sh $(BUILD)/model

# layout of the layout point, unit by unit. each unit is synthesized alone with the
# parameters that its parent gives it at that point, laid out from the same configuration
# and constraints, and its routed netlist is proved equal to its RTL. the four L1 TLBs
# differ only in their core and TLB numbers, so one is laid out for all of them. the L2
# is laid out as its banks, superpage array and walker allocator, and as its own logic
# (fill arbiter and superpage write merge) with those three as black boxes
PNR_DIR     := $(BUILD)/pnr
PNR_CORES   ?= 3
PNR_JOBS    ?= $(PNR_CORES)
PNR_UNIT_CORES ?= 1
PNR_REPORT  := syn/pnr_report.py

layout_param = $(patsubst $(1)=%,%,$(filter $(1)=%,$(call point_parameters,layout)))
layout_params = $(foreach name,$(1),$(name)=$(call layout_param,$(name)))
LAYOUT_SET_W := $(shell awk 'BEGIN { sets = $(call layout_param,L2_ENTRIES) / $(call layout_param,L2_WAYS) / 4; \
                  while (2 ^ width < sets) width++; print width }')

PNR_UNITS           := idx arb sdn l1tlb l2tlb l2bank l2sp walloc walkers csr
UNIT_PARAMS_idx     := $(call layout_params,NCORES NDOMAINS) SET_W=$(LAYOUT_SET_W)
UNIT_PARAMS_arb     := $(call layout_params,NCORES NDOMAINS)
UNIT_PARAMS_sdn     := $(call layout_params,NCORES NDOMAINS) SET_W=$(LAYOUT_SET_W)
UNIT_PARAMS_l1tlb   := CORE=0 TLB=0 $(call layout_params,NCORES L1_ENTRIES NDOMAINS)
UNIT_PARAMS_l2tlb   := $(call layout_params,NCORES L2_ENTRIES L2_WAYS NWALKERS NDOMAINS SP_ENTRIES)
UNIT_PARAMS_l2bank  := $(call layout_params,NCORES L2_ENTRIES L2_WAYS NDOMAINS)
UNIT_PARAMS_l2sp    := $(call layout_params,SP_ENTRIES L2_WAYS NDOMAINS)
UNIT_PARAMS_walloc  := $(call layout_params,NWALKERS NDOMAINS)
UNIT_PARAMS_walkers := $(call layout_params,NWALKERS NDOMAINS PWC_ENTRIES)
UNIT_PARAMS_csr     := $(call point_parameters,layout)
UNIT_PARAMS_top     := $(call point_parameters,layout)

# children kept as black boxes: their pins become ports of the unit for the layout and
# come back as instances for the equivalence check
UNIT_BOXES_l2tlb    := gcr_l2bank gcr_l2sp gcr_walloc
UNIT_BOXES_top      := gcr_idx gcr_arb gcr_sdn gcr_l1tlb gcr_l2tlb gcr_walkers gcr_csr
BOX_NETLIST         := syn/boxes.py

# units with more ports than the edge of a die at 40% utilization can hold get a larger die
UNIT_FLOW_arb       := CORE_UTILIZATION=10
UNIT_FLOW_walloc    := CORE_UTILIZATION=4
UNIT_FLOW_l2tlb     := CORE_UTILIZATION=1

.PHONY: pnr-units pnr-top $(addprefix pnr-,$(PNR_UNITS))
.PRECIOUS: $(BUILD)/synth/unit-%/report.txt $(BUILD)/synth/unit-%/layout.v $(PNR_DIR)/%/routed.v

# every unit, as many at once as PNR_JOBS allows, then the figures of all of them, then the
# gate-level checks of the whole netlist. a unit that fails still leaves the others to run,
# and the report fails on its gaps
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts' flow folder"; exit 1; }
	-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) SYNTH_THREADS=$(PNR_UNIT_CORES) pnr-units pnr-top
	python3 -B $(PNR_REPORT) $(PNR_DIR) $(BUILD)/synth $(PNR_UNITS)
	$(MAKE) --no-print-directory gate

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_DIR)/%/equiv.result

$(BUILD)/synth/unit-%/report.txt: SYNTH_STAGES = $(@D)/stages
$(BUILD)/synth/unit-%/report.txt: SYNTH_BOXES = $(UNIT_BOXES_$*)
$(BUILD)/synth/unit-%/report.txt: $(DESIGN_FILES) $(SDC) tools/synth.tcl
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow scripts' flow folder"; exit 1; }
	@test -n "$(UNIT_PARAMS_$*)" || { echo "no unit named $*"; exit 1; }
	@mkdir -p $(@D)
	@rm -rf $@ $(@D)/stages
	$(call SYNTH_RUN,gcr_$*,$(RESET),$(UNIT_PARAMS_$*),$(RTL_LIST),$(SDC),$(SLOW_LIBS) $(MACRO_LIBS),$(DONT_USE),$(@D)) \
	  > $(@D)/synth.log 2>&1 || { rm -f $@; exit 1; }

# the netlist that the layout takes: the unit's own, or its black boxes opened into ports
$(BUILD)/synth/unit-%/layout.v: $(BUILD)/synth/unit-%/report.txt $(BOX_NETLIST)
	$(if $(UNIT_BOXES_$*),python3 $(BOX_NETLIST) open gcr_$* $(@D)/gcr_$*.v $@ $(UNIT_BOXES_$*),cp $(@D)/gcr_$*.v $@)

# the stock flow to the routed netlist, with the sign-off report of every corner. its own
# steps run one after another, since some of its files have no rule of their own
$(PNR_DIR)/%/routed.v: $(BUILD)/synth/unit-%/layout.v syn/config.mk syn/signoff.tcl $(SDC)
	@mkdir -p $(@D)
	@rm -rf $@ $(@D)/results $(@D)/logs $(@D)/reports $(@D)/objects $(@D)/equiv $(@D)/equiv.result
	cd $(@D) && MAKEFLAGS= $(MAKE) -j1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=gcr_$* $(UNIT_FLOW_$*) \
	  SYNTH_NETLIST_FILES=$(abspath $<) \
	  NUM_CORES=$(PNR_UNIT_CORES) $(ROUTER_FLOW_VARS) finish > flow.log 2>&1
	$(if $(UNIT_BOXES_$*),python3 $(BOX_NETLIST) close gcr_$* $(BUILD)/synth/unit-$*/gcr_$*.v \
	    $(@D)/results/asap7/gcr_$*/base/6_final.v $@ $(UNIT_BOXES_$*), \
	  cp $(@D)/results/asap7/gcr_$*/base/6_final.v $@)

# the routed netlist against the unit's RTL, boxes compared at their pins
$(PNR_DIR)/%/equiv.result: $(PNR_DIR)/%/routed.v
	@rm -f $@
	$(call EQUIV_RUN,gcr_$*,$(UNIT_PARAMS_$*),$(RTL_LIST),$(SLOW_LIBS) $(MACRO_LIBS),$(UNIT_BOXES_$*),$(BUILD)/synth/unit-$*/stages,$<,$(@D)/equiv,$@)

# the top holds wiring alone: with every child a black box it must synthesize to no cell
pnr-top: $(BUILD)/synth/unit-top/report.txt

clean:
	rm -rf $(BUILD)

FORCE:
