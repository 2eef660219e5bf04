# brio-ports: lint, unit and top-level tests, and elaboration of every configuration.
SHELL := bash
BUILD ?= build
JOBS ?= $(shell nproc)

RTL_LIST := rtl/brio_ports.f
RTL_FILES := $(shell sed -e 's/\#.*//' $(RTL_LIST))
SV_FILES := $(RTL_FILES) $(wildcard tests/*/*.sv)
TOP_BENCH := $(wildcard tests/model/*.sv) $(wildcard tests/top/*.sv)
UNIT_LIST := tests/cases/unit.txt
# The Timer 0/1 list holds the longest run; it goes first so that run overlaps all the others.
TOP_LISTS := tests/cases/top_timers.txt $(filter-out tests/cases/top_timers.txt,$(wildcard tests/cases/top_*.txt))
active = $(shell sed -e 's/\#.*//' $(1) | awk 'NF {print $$1}' | sort -u)
TOP_CONFIGS := $(call active,$(TOP_LISTS))
UNIT_BENCHES := $(call active,$(UNIT_LIST))
TOP_BINS := $(foreach cfg,$(TOP_CONFIGS),$(BUILD)/top_$(cfg)/Vtb_top)
UNIT_BINS := $(foreach tb,$(UNIT_BENCHES),$(BUILD)/unit/$(tb)/V$(tb))

# An elaboration $error is a warning (USERERROR) to Verilator: -Werror-USERERROR keeps a bench
# of an illegal configuration from building under -Wno-fatal.
# Every bench is built with line, branch and covergroup coverage, so one build serves make
# test and make coverage: each run of make test writes its own data file into COV_DATA.
COV_FLAGS := --coverage-line --coverage-user +define+TB_COVERAGE
COV_DATA = $(BUILD)/coverage
# -Og, not -Os: top_default's fast C++ in 75 CPU-s, not 171, and its runs no slower (make test).
VERILATOR_SIM := verilator --binary --timing --assert --timescale 1ns/1ps -j 2 \
  --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR \
  $(COV_FLAGS) -MAKEFLAGS OPT_FAST=-Og
VERILATOR_LINT := verilator --lint-only -Wall rtl/lint.vlt
# Verilator's gate pass takes about 47 of the 53 CPU-s that Verilator spends on tb_top, and
# without it the generated C++ is within 0.1% of the size and runs as fast.
VERILATOR_TOP := -fno-gate
# ccache, where installed, keeps the Verilator runtime objects that every bench compiles
# alike (about 27 CPU-s a bench); its cache lives in BUILD.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
endif
# Configurations linted beside the default: the smallest build, one of the two slowest legal
# strobe paths (sync_stages 3, min_strobe 3), the supervisor with its default times and with
# its shortest times and the watchdog locked, the program-memory emulator with one bank, all
# eight ports with both port extensions, a sparse eight-port set (P7 and P4), the port
# extensions with no port and no timer, and every extension unit at once with four banks and
# the other slowest legal strobe path (sync_stages 2, min_strobe 4). Verilator and slang both
# lint each of them.
LINT_CONFIGS := "-GPORT_EN=1 -GHAS_T01=0 -GHAS_T2=0 -GHAS_UART=0" \
  "-GPORT_EN=10 -GHAS_T01=0 -GHAS_T2=1 -GHAS_UART=1 -GSYNC_STAGES=3 -GMIN_STROBE=3" \
  "-GHAS_T01=1 -GHAS_T2=0 -GHAS_UART=1 -GPAGE=66" "-GHAS_RSTSUP=1" \
  "-GHAS_RSTSUP=1 -GRSTSUP_TICK_CYCLES=2 -GRSTSUP_HOLD_TICKS=1 -GRSTSUP_DEBOUNCE_TICKS=1 -GRSTSUP_OSC_TIMEOUT_TICKS=96 -GRSTSUP_WDT_LOCKED=1" \
  "-GPMEM_BANKS=1 -GPMEM_BASE=0" "-GPORT_EN=255 -GPORTX_MODES=1 -GPORTX_PCINT=1" \
  "-GPORT_EN=144" "-GPORT_EN=0 -GPORTX_MODES=1 -GPORTX_PCINT=1 -GHAS_T01=0 -GHAS_T2=0 -GHAS_UART=0" \
  "-GPORT_EN=161 -GPMEM_BANKS=4 -GPMEM_BASE=12 -GHAS_RSTSUP=1 -GPORTX_MODES=1 -GPORTX_PCINT=1 -GSYNC_STAGES=2 -GMIN_STROBE=4"

.PHONY: all lint lint-verilator lint-slang lint-format test benches elab clean
.PHONY: elab-configs elab-limits
all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR_LINT) -f $(RTL_LIST) --top-module brio_ports
	@for cfg in $(LINT_CONFIGS); do \
	  echo "verilator lint $$cfg"; \
	  $(VERILATOR_LINT) -f $(RTL_LIST) tests/elab/brio_ports_cfg.sv \
	    --top-module brio_ports_cfg $$cfg || exit 1; \
	done

lint-slang:
	slang --top brio_ports -Wextra -Werror -f $(RTL_LIST)
	@mkdir -p $(BUILD); for cfg in $(LINT_CONFIGS); do \
	  echo "slang $$cfg"; \
	  slang --top brio_ports_cfg -Wextra -Werror -f $(RTL_LIST) tests/elab/brio_ports_cfg.sv \
	    $${cfg//-G/-G } > $(BUILD)/slang.log 2>&1 || { cat $(BUILD)/slang.log; exit 1; }; \
	done

lint-format:
	verible-verilog-format --verify --inplace $(SV_FILES)

# The test lists, then sigrok-cli's uart decoder on txd_o dumps of the default bench.
test:
	$(MAKE) -j$(JOBS) benches
	rm -rf $(COV_DATA); mkdir -p $(COV_DATA)
	BUILD=$(BUILD) JOBS=$(JOBS) COVERAGE_DIR=$(COV_DATA) \
	  tests/run_tests.sh $(TOP_LISTS) $(UNIT_LIST); suite=$$?; \
	  tests/sigrok_uart.sh $(BUILD)/top_default/Vtb_top $(BUILD)/sigrok \
	  $(COV_DATA)/top_default_uart_sigrok.dat; sigrok=$$?; \
	  [ $$suite -eq 0 ] && [ $$sigrok -eq 0 ]

# JOBS benches build side by side, so one's single-threaded Verilator step overlaps another's
# C++ compile.
benches: $(UNIT_BINS) $(TOP_BINS)

# A unit bench is tests/unit/<bench>.sv with the shared bench modules, never another bench.
UNIT_SHARED := tests/unit/tb_sfr_driver.sv tests/unit/tb_sram_probe.sv tests/model/ref_pmem.sv
$(BUILD)/unit/%: $(RTL_FILES) $(wildcard tests/unit/*.sv) tests/model/ref_pmem.sv
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --Mdir $(@D) --top-module $(notdir $(@D)) -o $(notdir $@) \
	  -f $(RTL_LIST) $(UNIT_SHARED) tests/unit/$(notdir $(@D)).sv > $(@D).build.log 2>&1 \
	  || { tail -40 $(@D).build.log; exit 1; }

$(BUILD)/top_%/Vtb_top: $(RTL_FILES) $(TOP_BENCH)
	@mkdir -p $(@D)
	$(VERILATOR_SIM) $(VERILATOR_TOP) --Mdir $(@D) --top-module tb_top -o Vtb_top \
	  +define+TB_CFG_$(shell echo $* | tr a-z A-Z) \
	  -f $(RTL_LIST) $(TOP_BENCH) > $(@D).build.log 2>&1 \
	  || { tail -40 $(@D).build.log; exit 1; }

# elab elaborates sets of configurations, each every combination of its value lists (NAME=v,...
# with NAME a parameter of tests/elab/brio_ports_cfg.sv, or NAME:NAME=v:v,... for pairs of
# values that go together; the others at their defaults):
# - units: every combination of the unit fields, has_t01 x has_t2 x has_uart x rstsup x
#   portx.modes x portx.pcint x pmem.banks, with the default four ports;
# - units_wide: every combination of the release-2 units with a sparse eight-port set (P7,
#   P5, P0);
# - ports: every port set of release 1 with every combination of the release-1 units;
# - ports_x, ports_x_bare: those, all eight ports and sparse eight-port sets, with every
#   combination of the port extensions, beside all of the release-1 units and beside none (the
#   port modes then keep the timebase alone);
# - bus: every legal (sync_stages, min_strobe) pair with and without the emulator's PSEN path,
#   the supervisor and the port modes;
# - window: the emulator's window unaligned, at the top of the code space, and one bank at Fh.
# Every combination of the unit fields builds; the full product with 20 port sets and 5 bus
# pairs would be 25600 configurations. The expected count is the sum of the sets' products; the
# ranges and the read-latency budget come from brio_pkg.
pkg_int = $(shell sed -n 's/^ *localparam int unsigned $(1) = \([0-9]*\);.*/\1/p' rtl/brio_pkg.sv)
comma := ,
# Bank counts: 0 (not built) and the powers of two up to the maximum.
PMEM_BANK_COUNTS := $(shell n=1; echo -n 0; while [ $$n -le $(call pkg_int,PMEM_BANKS_MAX) ]; \
  do echo -n ,$$n; n=$$((n * 2)); done)
PMEM_TOP_BASE := $(shell echo $$(( $(call pkg_int,PMEM_WINDOWS) - $(call pkg_int,PMEM_BANKS_MAX) )))
# The legal (sync_stages, min_strobe) pairs as s:m: each in its range, and s + m + 1 within the
# read-latency target less the periods kept for the port paths (Bus front end, Read latency
# budget).
ELAB_BUS_PAIRS := $(shell for s in $$(seq $(call pkg_int,SYNC_STAGES_MIN) $(call pkg_int,SYNC_STAGES_MAX)); do \
  for m in $$(seq $(call pkg_int,MIN_STROBE_MIN) $(call pkg_int,MIN_STROBE_MAX)); do \
    [ $$(( s + m + 1 + $(call pkg_int,PORT_PATH_CYCLES) )) -le $(call pkg_int,READ_LATENCY_MAX) ] \
      && echo $$s:$$m; \
  done; done | paste -sd,)
ELAB_PORTS_R1 := $(shell seq -s, 1 15)
ELAB_PORTS_WIDE := 0xFF,0x90,0xA1,0x10,0x80
UNIT_FLAGS := HAS_T01=0,1 HAS_T2=0,1 HAS_UART=0,1
PORTX_FLAGS := PORTX_MODES=0,1 PORTX_PCINT=0,1
ELAB_SETS := units $(UNIT_FLAGS) HAS_RSTSUP=0,1 $(PORTX_FLAGS) PMEM_BANKS=$(PMEM_BANK_COUNTS); \
  units_wide PORT_EN=0xA1 HAS_RSTSUP=0,1 $(PORTX_FLAGS) PMEM_BANKS=$(PMEM_BANK_COUNTS); \
  ports PORT_EN=$(ELAB_PORTS_R1) $(UNIT_FLAGS); \
  ports_x PORT_EN=$(ELAB_PORTS_R1),$(ELAB_PORTS_WIDE) $(PORTX_FLAGS); \
  ports_x_bare PORT_EN=$(ELAB_PORTS_R1),$(ELAB_PORTS_WIDE) $(PORTX_FLAGS) HAS_T01=0 HAS_T2=0 \
  HAS_UART=0; \
  bus SYNC_STAGES:MIN_STROBE=$(ELAB_BUS_PAIRS) PMEM_BANKS=0,1 HAS_RSTSUP=0,1 PORTX_MODES=0,1; \
  window PMEM_BANKS=$(subst 0$(comma),,$(PMEM_BANK_COUNTS)) PMEM_BASE=1,$(PMEM_TOP_BASE); \
  window_top PMEM_BANKS=1 PMEM_BASE=$(shell echo $$(( $(call pkg_int,PMEM_WINDOWS) - 1 )))
SRAM_CELL := RM_IHPSG13_1P_4096x8_c3_bm_bist
SRAM_LIB_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
SRAM_LIB_typ := $(SRAM_LIB_DIR)/$(SRAM_CELL)_typ_1p20V_25C.lib
ELAB_LOGS = $(BUILD)/elab/part*.log
# NAME:MIN:MAX of each ranged field
ELAB_LIMITS = $(foreach name,SYNC_STAGES MIN_STROBE, \
  $(name):$(call pkg_int,$(name)_MIN):$(call pkg_int,$(name)_MAX))

elab: elab-configs elab-limits

elab-configs:
	@[ -n "$(PDK_ROOT)" ] && [ -f $(SRAM_LIB_typ) ] \
	  || { echo "elab: no SRAM Liberty file $(SRAM_LIB_typ) (PDK_ROOT?)"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@rm -f $(ELAB_LOGS)
	@export ELAB_SETS="$(ELAB_SETS)" ELAB_PARTS=$(JOBS) ELAB_SRAM_LIB=$(SRAM_LIB_typ) \
	  ELAB_SRAM_CELL=$(SRAM_CELL); pids=; start=$$(date +%s); \
	for part in $$(seq 0 $$(( $(JOBS) - 1 ))); do \
	  ELAB_PART=$$part yosys -q -l $(BUILD)/elab/part$$part.log -c tests/elab/elab.tcl > /dev/null & \
	  pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -h ELAB_DONE $(ELAB_LOGS); \
	expected=0; while read -r name fields; do \
	  count=1; for field in $$fields; do \
	    values=$${field#*=}; count=$$(( count * ($$(tr -cd , <<< "$$values" | wc -c) + 1) )); \
	  done; \
	  ran=$$(grep -h "^ELAB_OK set=$$name " $(ELAB_LOGS) | sort -u | wc -l); \
	  echo "elab: set $$name: $$ran of $$count configurations ($$fields)"; \
	  expected=$$(( expected + count )); \
	done < <(tr ';' '\n' <<< "$$ELAB_SETS"); \
	ran=$$(grep -h '^ELAB_OK ' $(ELAB_LOGS) | sort -u | wc -l); \
	echo "elab: $$ran of $$expected configurations elaborated in $$seconds s on $(JOBS) jobs"; \
	[ $$status -eq 0 ] && [ $$ran -eq $$expected ] \
	  || { echo "elab: a configuration failed or did not run"; \
	    for log in $(ELAB_LOGS); do \
	      grep -q '^ERROR' $$log && { grep '^ELAB ' $$log | tail -1; grep -m2 -i 'error' $$log; }; \
	    done; exit 1; }

# Each refusal case must stop read_slang and Verilator with the design's own message: one step
# outside the sync_stages and min_strobe ranges and the pair (3, 4), both in range but over the
# read-latency budget (brio_ports.sv), bank counts of 3 and 8, and a window past the top of the
# code space (brio_pmem.sv). An exit for any other reason (missing file, crash) fails this
# check. A case is NAME=value[,NAME=value]|message.
ELAB_BUS_REFUSALS := \
  "SYNC_STAGES=3,MIN_STROBE=4|brio_ports: CFG.sync_stages + CFG.min_strobe + 1 exceeds 7 clk_i cycles"
pmem_bank_text := $(shell echo "$(PMEM_BANK_COUNTS)" | sed -e 's/,/, /g; s/\(.*\), /\1 and /')
ELAB_PMEM_REFUSALS := \
  "PMEM_BANKS=3|brio_pmem: CFG.pmem.banks is 3, the legal values are $(pmem_bank_text)" \
  "PMEM_BANKS=8|brio_pmem: CFG.pmem.banks is 8, the legal values are $(pmem_bank_text)" \
  "PMEM_BANKS=$(call pkg_int,PMEM_BANKS_MAX),PMEM_BASE=$(shell echo $$(( $(PMEM_TOP_BASE) + 1 )))|brio_pmem: CFG.pmem.base + CFG.pmem.banks is $(shell echo $$(( $(call pkg_int,PMEM_WINDOWS) + 1 ))), the legal range is 1 to $(call pkg_int,PMEM_WINDOWS)"
elab-limits:
	@mkdir -p $(BUILD)/elab
	@status=0; \
	cases=(); \
	for limit in $(ELAB_LIMITS); do \
	  IFS=: read -r param low high <<< "$$limit"; field=$${param,,}; \
	  for value in $$(( low - 1 )) $$(( high + 1 )); do \
	    cases+=("$$param=$$value|brio_ports: CFG.$$field is $$value, the legal range is $$low to $$high"); \
	  done; \
	done; \
	cases+=($(ELAB_BUS_REFUSALS) $(ELAB_PMEM_REFUSALS)); \
	for refusal in "$${cases[@]}"; do \
	  IFS='|' read -r overrides text <<< "$$refusal"; \
	  yosys_args=; verilator_args=; \
	  for override in $${overrides//,/ }; do \
	    yosys_args="$$yosys_args -G $$override"; verilator_args="$$verilator_args -G$$override"; \
	  done; \
	  name=$$(tr 'A-Z,=' 'a-z__' <<< "$$overrides"); log=$(BUILD)/elab/bad_$$name; \
	  yosys -p "read_liberty -lib $(SRAM_LIB_typ); read_slang -D SYNTHESIS -f $(RTL_LIST) \
	    tests/elab/brio_ports_cfg.sv --top brio_ports_cfg $$yosys_args" > $$log.yosys.log 2>&1; \
	  yosys_rc=$$?; \
	  $(VERILATOR_LINT) -f $(RTL_LIST) tests/elab/brio_ports_cfg.sv --top-module brio_ports_cfg \
	    -Werror-USERERROR $$verilator_args > $$log.verilator.log 2>&1; verilator_rc=$$?; \
	  for tool in yosys verilator; do \
	    rc=$${tool}_rc; \
	    if [ $${!rc} -ne 0 ] && grep -qF "$$text" $$log.$$tool.log; then \
	      echo "elab: $$overrides refused by $$tool"; \
	    else \
	      echo "elab: $$overrides not refused by $$tool with the message '$$text'" \
	        "(exit $${!rc}, $$log.$$tool.log)"; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)

# Synthesis of a flow configuration and its pre-placement timing at the slow and fast corners;
# outside CI. FLOW_CFG=base (flow/config.mk) is the default top; FLOW_CFG=pmem
# (flow/config_pmem.mk) adds the program-memory emulator with one SRAM bank, whose macro's
# Liberty files come from the PDK and join the cells' at each corner. FLOW_HOME is the OpenROAD
# flow's flow/ folder with the ihp-sg13g2 platform; BUILD/flow (BUILD/flow_pmem) is the flow's
# WORK_HOME. Synthesis always starts clean, as the flow does not track config.mk.
FLOW_CFG ?= base
FLOW_CFGS := base pmem
$(if $(filter $(FLOW_CFG),$(FLOW_CFGS)),,$(error FLOW_CFG is $(FLOW_CFG); one of $(FLOW_CFGS)))
FLOW_SUFFIX := $(if $(filter base,$(FLOW_CFG)),,_$(FLOW_CFG))
FLOW_CONFIG := $(abspath flow/config$(FLOW_SUFFIX).mk)
FLOW_WORK := $(abspath $(BUILD))/flow$(FLOW_SUFFIX)
FLOW_NETLIST := $(FLOW_WORK)/results/ihp-sg13g2/brio_ports/base/1_2_yosys.v
FLOW_LIBS := $(FLOW_HOME)/platforms/ihp-sg13g2/lib
# SRAM banks of each configuration; the check scripts count the macros, and psen_ni joins the
# bounded pins to p0_oe_o where the emulator is built.
FLOW_MACROS_base := 0
FLOW_MACROS_pmem := 1
export FLOW_MACROS := $(FLOW_MACROS_$(FLOW_CFG))
export BOUNDED_PINS := rd_ni wr_ni$(if $(filter-out 0,$(FLOW_MACROS)), psen_ni)
FLOW_MACRO_LIB_slow := $(if $(filter-out 0,$(FLOW_MACROS)),$(SRAM_LIB_DIR)/$(SRAM_CELL)_slow_1p08V_125C.lib)
FLOW_MACRO_LIB_fast := $(if $(filter-out 0,$(FLOW_MACROS)),$(SRAM_LIB_DIR)/$(SRAM_CELL)_fast_1p32V_m55C.lib)
FLOW_LIB_slow := $(FLOW_LIBS)/sg13g2_stdcell_slow_1p08V_125C.lib
FLOW_LIB_fast := $(FLOW_LIBS)/sg13g2_stdcell_fast_1p32V_m40C.lib
FLOW_LIBS_slow := $(FLOW_LIB_slow) $(FLOW_MACRO_LIB_slow)
FLOW_LIBS_fast := $(FLOW_LIB_fast) $(FLOW_MACRO_LIB_fast)
.PHONY: synth
synth:
	@for lib in $(FLOW_LIBS_slow) $(FLOW_LIBS_fast); do \
	  [ -n "$(FLOW_HOME)" ] && [ -f $$lib ] \
	    || { echo "synth: no Liberty file $$lib (FLOW_HOME, PDK_ROOT?)"; exit 1; }; \
	done
	rm -f $(FLOW_WORK)/sta_slow.rpt $(FLOW_WORK)/sta_fast.rpt
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(FLOW_CONFIG) WORK_HOME=$(FLOW_WORK) clean_synth
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(FLOW_CONFIG) WORK_HOME=$(FLOW_WORK) synth
	for corner in slow fast; do \
	  libs="$(FLOW_LIBS_slow)"; [ $$corner = fast ] && libs="$(FLOW_LIBS_fast)"; \
	  NETLIST=$(FLOW_NETLIST) CORNER=$$corner LIBERTY="$$libs" \
	    sta -no_splash -exit flow/sta_synth.tcl > $(FLOW_WORK)/sta_$$corner.rpt 2>&1 \
	    || { tail -20 $(FLOW_WORK)/sta_$$corner.rpt; exit 1; }; \
	done
	flow/check_reports.sh $(FLOW_WORK)

# The emulator's top-level list on the PDK's Verilog model of the SRAM macro in place of the
# project's model, outside CI: its functional view (FUNCTIONAL; the other view times the pins
# through specify blocks that Verilator does not run) with the behavioral core it instantiates.
# The runs of PDK_SRAM_SKIP are left out, each printed: they inject stuck-at cells through the
# project's model, which the PDK's model has no means for.
PDK_SRAM_VERILOG := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
PDK_SRAM_MODEL := $(PDK_SRAM_VERILOG)/$(SRAM_CELL).v \
  $(PDK_SRAM_VERILOG)/RM_IHPSG13_1P_core_behavioral_bm_bist.v
PDK_SRAM_BUILD := $(BUILD)/pdk_sram
PMEM_LIST := tests/cases/top_pmem.txt
PDK_SRAM_SKIP := pmem_selftest_fault
PDK_SRAM_BINS = $(foreach cfg,$(if $(wildcard $(PMEM_LIST)),$(call active,$(PMEM_LIST))),\
  $(PDK_SRAM_BUILD)/top_$(cfg)/Vtb_top)
.PHONY: test-pdk-sram pdk-sram-benches
test-pdk-sram:
	@for file in $(PDK_SRAM_MODEL) $(PMEM_LIST); do \
	  [ -f $$file ] || { echo "test-pdk-sram: no $$file"; exit 1; }; \
	done
	$(MAKE) -j$(JOBS) pdk-sram-benches
	rm -rf $(PDK_SRAM_BUILD)/coverage; mkdir -p $(PDK_SRAM_BUILD)/coverage
	@sed -e 's/#.*//' $(PMEM_LIST) | awk -v skip="$(PDK_SRAM_SKIP)" \
	  'BEGIN { n = split(skip, names); for (i = 1; i <= n; i++) left[names[i]] = 1 } \
	   NF && ($$2 in left) { print "SKIP  top " $$0 " (stuck-at cells need the project model)" > "/dev/stderr"; next } \
	   NF' > $(PDK_SRAM_BUILD)/top_pmem_pdk.txt
	BUILD=$(PDK_SRAM_BUILD) JOBS=$(JOBS) COVERAGE_DIR=$(PDK_SRAM_BUILD)/coverage \
	  tests/run_tests.sh $(PDK_SRAM_BUILD)/top_pmem_pdk.txt

pdk-sram-benches: $(PDK_SRAM_BINS)

$(PDK_SRAM_BUILD)/top_%/Vtb_top: $(RTL_FILES) $(TOP_BENCH) $(PDK_SRAM_MODEL)
	@mkdir -p $(@D)
	$(VERILATOR_SIM) $(VERILATOR_TOP) --Mdir $(@D) --top-module tb_top -o Vtb_top \
	  +define+TB_CFG_$(shell echo $* | tr a-z A-Z) +define+BRIO_SRAM_PDK_MODEL +define+FUNCTIONAL \
	  -f $(RTL_LIST) $(PDK_SRAM_MODEL) $(TOP_BENCH) > $(@D).build.log 2>&1 \
	  || { tail -40 $(@D).build.log; exit 1; }

# Formal: SymbiYosys proofs and covers of the units' invariants (tests/formal), two tasks at a
# time. A run is <sby file>.<task>; any run that does not end PASS fails the target. The
# harnesses and the formal-only assertions are linted first, as the RTL is.
FORMAL_DIR := $(BUILD)/formal
FORMAL_SBY := $(wildcard tests/formal/*.sby)
FORMAL_SV := $(wildcard tests/formal/*.sv)
FORMAL_COMMON := tests/formal/fv_start.sv tests/formal/fv_tick_rules.sv
FORMAL_TOPS := $(filter-out $(basename $(notdir $(FORMAL_COMMON))),$(basename $(notdir $(FORMAL_SV))))
formal_tasks = $(shell awk '/^\[tasks\]/ {t = 1; next} /^\[/ {t = 0} t && NF && !/^\#/ {print $$1}' $(1))
FORMAL_RUNS := $(foreach sby,$(FORMAL_SBY),$(addprefix $(basename $(notdir $(sby))).,$(call formal_tasks,$(sby))))
FORMAL_STAMPS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .pass,$(FORMAL_RUNS)))

.PHONY: formal formal-lint formal-runs
formal: formal-lint
	@mkdir -p $(FORMAL_DIR); rm -f $(FORMAL_DIR)/*.pass
	@start=$$(date +%s); $(MAKE) --no-print-directory -k -j2 formal-runs; rc=$$?; \
	  passed=$$(ls $(FORMAL_STAMPS) 2>/dev/null | wc -l); \
	  echo "FORMAL runs=$(words $(FORMAL_RUNS)) passed=$$passed seconds=$$(($$(date +%s) - start))"; \
	  [ $$rc -eq 0 ] && [ $(words $(FORMAL_RUNS)) -gt 0 ] && [ $$passed -eq $(words $(FORMAL_RUNS)) ]

formal-lint:
	@for top in $(FORMAL_TOPS); do \
	  echo "formal lint $$top"; \
	  $(VERILATOR_LINT) +define+FORMAL -f $(RTL_LIST) $(FORMAL_COMMON) tests/formal/$$top.sv \
	    --top-module $$top || exit 1; \
	  slang -DFORMAL --top $$top -Wextra -Werror -q -f $(RTL_LIST) $(FORMAL_COMMON) \
	    tests/formal/$$top.sv || exit 1; \
	done

formal-runs: $(FORMAL_STAMPS)

$(FORMAL_DIR)/%.pass: $(RTL_FILES) $(FORMAL_SV) $(FORMAL_SBY)
	@sby -f -d $(FORMAL_DIR)/$* tests/formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) \
	  > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	  status=$$(cat $(FORMAL_DIR)/$*/status 2>/dev/null || echo "NO STATUS"); \
	  echo "FORMAL $* $$status"; \
	  if [ $$rc -eq 0 ] && [ "$${status%% *}" = PASS ]; then touch $@; \
	  else tail -8 $(FORMAL_DIR)/$*.log; exit 1; fi

# Coverage: the data of the last make test, one file a run, merged and checked against the
# targets by tests/coverage/report.py (lines and branches of rtl/, the covergroups' bins).
COV_MERGED := $(BUILD)/coverage.dat
.PHONY: coverage
coverage: test
	rm -f $(COV_MERGED)
	verilator_coverage -write $(COV_MERGED) $(COV_DATA)/*.dat
	tests/coverage/report.py $(COV_MERGED) $(COV_DATA) $(TOP_LISTS) $(UNIT_LIST) \
	  | tee $(BUILD)/coverage_report.txt; exit $${PIPESTATUS[0]}

# Mutants, outside CI: each row of tests/mutants/mutants.tsv is applied to a copy of the tree
# under BUILD/mutants and run against the tests the row names, after the same tests pass on an
# unmodified copy; prints the table and fails on a survivor that is neither proved equivalent
# nor waived with a reason.
.PHONY: mutants
mutants:
	BUILD=$(BUILD) tests/mutants/run_mutants.sh

# Layout of a flow configuration (FLOW_CFG, as for synth), outside CI: the stock flow through
# synthesis, floorplan, placement, clock tree, routing, fill and its final reports in BUILD/pnr
# (BUILD/pnr_pmem); then the routed design timed at both corners with its extracted
# parasitics, and the figures checked.
PNR_WORK := $(abspath $(BUILD))/pnr$(FLOW_SUFFIX)
PNR_RESULTS := $(PNR_WORK)/results/ihp-sg13g2/brio_ports/base
NUM_CORES ?= 2
.PHONY: pnr
pnr:
	@for lib in $(FLOW_LIBS_slow) $(FLOW_LIBS_fast); do \
	  [ -n "$(FLOW_HOME)" ] && [ -f $$lib ] \
	    || { echo "pnr: no Liberty file $$lib (FLOW_HOME, PDK_ROOT?)"; exit 1; }; \
	done
	rm -rf $(PNR_WORK)
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(FLOW_CONFIG) WORK_HOME=$(PNR_WORK) \
	  NUM_CORES=$(NUM_CORES) finish
	for corner in slow fast; do \
	  libs="$(FLOW_LIBS_slow)"; [ $$corner = fast ] && libs="$(FLOW_LIBS_fast)"; \
	  RESULTS=$(PNR_RESULTS) CORNER=$$corner LIBERTY="$$libs" \
	    openroad -no_splash -exit flow/sta_layout.tcl > $(PNR_WORK)/sta_layout_$$corner.rpt 2>&1 \
	    || { tail -20 $(PNR_WORK)/sta_layout_$$corner.rpt; exit 1; }; \
	done
	flow/check_layout.sh $(PNR_WORK)

# Gate-level runs of make pnr's synthesized and routed netlists, outside CI. Icarus Verilog
# with the IHP cell models runs tests/gates/tb_gates.sv from X at 12 and 1.2 MHz; it warns once
# per ifnone path of the models' specify blocks, which -gno-specify leaves out. Verilator runs
# the top-level bench on each netlist with the cells' Liberty functions (two-state: a
# functional check, not a run from X), with the tests of tests/gates/netlist_tests.txt.
GATES_WORK := $(abspath $(BUILD))/gates
CELL_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_NETLISTS := synth:$(PNR_RESULTS)/1_2_yosys.v route:$(PNR_RESULTS)/6_final.v
.PHONY: gates
gates:
	@[ -f $(CELL_MODELS)/sg13g2_stdcell.v ] || { echo "gates: no cell models in $(CELL_MODELS)"; exit 1; }
	rm -rf $(GATES_WORK); mkdir -p $(GATES_WORK)
	@for pair in $(GATE_NETLISTS); do \
	  name=$${pair%%:*}; netlist=$${pair#*:}; log=$(GATES_WORK)/$$name; \
	  [ -s $$netlist ] || { echo "gates: no netlist $$netlist (make pnr first)"; exit 1; }; \
	  iverilog -g2012 -gno-specify -s tb_gates -o $$log.vvp tests/gates/tb_gates.sv $$netlist \
	    $(CELL_MODELS)/sg13g2_stdcell.v $(CELL_MODELS)/sg13g2_udp.v > $$log.iverilog.log 2>&1 \
	    || { tail -20 $$log.iverilog.log; exit 1; }; \
	  ! grep -v 'sorry: ifnone with an edge-sensitive path is not supported' $$log.iverilog.log \
	    || { echo "gates: Icarus messages in $$log.iverilog.log"; exit 1; }; \
	  for khz in 12000 1200; do \
	    vvp -n $$log.vvp +OSC_KHZ=$$khz > $$log.$$khz.log 2>&1; \
	    grep -q '^PASS gates$$' $$log.$$khz.log && ! grep -q '^FAIL' $$log.$$khz.log \
	      || { grep -m5 FAIL $$log.$$khz.log; echo "FAIL  icarus $$name $$khz from X"; exit 1; }; \
	    echo "PASS  icarus $$name $$khz from X"; \
	  done; \
	  echo "verilator netlist_$$name"; \
	  yosys -q -l $$log.cells.log -p "read_liberty -ignore_miss_func -overwrite $(FLOW_LIB_slow); \
	    read_verilog $$netlist; hierarchy -check -top brio_ports; flatten; \
	    write_verilog -noattr $$log.cells.v" > /dev/null || { tail -20 $$log.cells.log; exit 1; }; \
	  mkdir -p $(GATES_WORK)/top_netlist_$$name; \
	  $(VERILATOR_SIM) -Wno-PINNOTFOUND --Mdir $(GATES_WORK)/top_netlist_$$name --top-module tb_top \
	    -o Vtb_top +define+TB_NETLIST rtl/brio_pkg.sv $$log.cells.v $(TOP_BENCH) \
	    > $$log.verilator.log 2>&1 || { tail -40 $$log.verilator.log; exit 1; }; \
	done
	BUILD=$(GATES_WORK) JOBS=$(JOBS) tests/run_tests.sh tests/gates/netlist_tests.txt
