# Trujillo-BISR build and test targets.

BUILD     ?= build
JOBS      ?= $(shell nproc)
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
export TMPDIR ?= /tmp

# BUILDS
# min: TAP, fuse and diagnosis left out; full: every option on
BUILDS        := min full
PARAMS_min    := -GHAS_TAP=0 -GHAS_FUSE=0 -GHAS_DIAG=0
PARAMS_full   := -GHAS_TAP=1 -GHAS_FUSE=1 -GHAS_DIAG=1
SLANGP_min    := -G HAS_TAP=0 -G HAS_FUSE=0 -G HAS_DIAG=0
SLANGP_full   := -G HAS_TAP=1 -G HAS_FUSE=1 -G HAS_DIAG=1
RTL_F_min     := rtl/tj_min.f
RTL_F_full    := rtl/tj_full.f
CHK_F_min     := -f rtl/tj_chk.f
CHK_F_full    := -f rtl/tj_chk.f -f rtl/tj_chk_full.f
# The log RAM maps to the platform's macro, which elaboration keeps as a black box.
MACROS_full   := dv/model/fakeram7_256x32.sv --blackboxed-module fakeram7_256x32

# collar geometries linted on their own: ADDR_BITS WIDTH LATENCY SPARE_ROWS SPARE_COLS COL_BITS ROW_SEG_BITS
COLLAR_GEOMS  := 8,8,1,0,0,2,0 12,72,2,4,2,2,0 13,144,3,4,2,2,0 10,39,3,1,1,2,0 9,144,2,1,0,2,0 13,16,2,0,1,2,0 \
  12,72,2,4,2,3,1 13,144,3,4,2,4,2
# cluster sizes (N_MEMS) and link pipe stage counts linted on their own
CLUSTER_SIZES := 1 32
PIPE_STAGES   := 0 1 4

.PHONY: synth $(addprefix synth-,$(SYNTH_BLOCKS)) pnr all lint elab test test-4state coverage mutants mutant-proofs ci clean model synth-bira synth-sched accept boot-full sweep pause-max full-count $(addprefix lint-,$(BUILDS)) \
  $(addprefix elab-,$(BUILDS)) lint-cluster elab-cluster lint-collar elab-collar lint-pipe

all: lint elab test

lint: lint-min lint-full lint-cluster lint-collar lint-pipe
elab: elab-min elab-full elab-cluster elab-collar

# LINT
# Waiver: unique case statements keep a default arm so an illegal encoding still gets defined outputs.
SLANG_WARN := -Wextra -Wno-case-redundant-default -Werror
$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt --top-module tj_top $(PARAMS_$*) -f $(RTL_F_$*) $(CHK_F_$*)
	$(SLANG) --top tj_top $(SLANGP_$*) -f $(RTL_F_$*) $(CHK_F_$*) $(SLANG_WARN)

lint-cluster:
	@set -e; for size in $(CLUSTER_SIZES); do \
	  echo "cluster N_MEMS=$$size"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt --top-module tj_cluster -GN_MEMS=$$size -f rtl/tj_min.f -f rtl/tj_chk.f; \
	  $(SLANG) --top tj_cluster -G N_MEMS=$$size -f rtl/tj_min.f -f rtl/tj_chk.f $(SLANG_WARN); \
	done

lint-pipe:
	@set -e; for stages in $(PIPE_STAGES); do \
	  echo "link pipe STAGES=$$stages"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt --top-module tj_link_pipe -GSTAGES=$$stages rtl/tj_link_pipe.sv; \
	  $(SLANG) --top tj_link_pipe -G STAGES=$$stages rtl/tj_link_pipe.sv $(SLANG_WARN); \
	done

lint-collar:
	@set -e; for geom in $(COLLAR_GEOMS); do \
	  set -- $$(echo $$geom | tr , ' '); \
	  echo "collar ADDR_BITS=$$1 WIDTH=$$2 LATENCY=$$3 SPARE_ROWS=$$4 SPARE_COLS=$$5 COL_BITS=$$6 ROW_SEG_BITS=$$7"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt --top-module tj_collar -GADDR_BITS=$$1 -GWIDTH=$$2 -GLATENCY=$$3 \
	    -GSPARE_ROWS=$$4 -GSPARE_COLS=$$5 -GCOL_BITS=$$6 -GROW_SEG_BITS=$$7 -f rtl/tj_collar.f; \
	  $(SLANG) --top tj_collar -G ADDR_BITS=$$1 -G WIDTH=$$2 -G LATENCY=$$3 -G SPARE_ROWS=$$4 \
	    -G SPARE_COLS=$$5 -G COL_BITS=$$6 -G ROW_SEG_BITS=$$7 -f rtl/tj_collar.f $(SLANG_WARN); \
	done

# ELABORATION
# fail on any latch, combinational loop, undriven or multiply driven net
elab_checks = hierarchy -check -top $(1); proc; flatten; opt_clean; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang --top tj_top $(SLANGP_$*) -f $(RTL_F_$*) $(MACROS_$*); $(call elab_checks,tj_top)"

elab-cluster:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/cluster.log -p "read_slang --top tj_cluster -G N_MEMS=32 -f rtl/tj_min.f; \
	  $(call elab_checks,tj_cluster)"

elab-collar:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/collar.log -p "read_slang --top tj_collar -G ADDR_BITS=12 -G WIDTH=72 \
	  -G LATENCY=2 -G SPARE_ROWS=4 -G SPARE_COLS=2 -f rtl/tj_collar.f; $(call elab_checks,tj_collar)"
	$(YOSYS) -q -l $(BUILD)/elab/collar_segments.log -p "read_slang --top tj_collar -G ADDR_BITS=12 -G WIDTH=72 \
	  -G LATENCY=2 -G SPARE_ROWS=4 -G SPARE_COLS=2 -G COL_BITS=3 -G ROW_SEG_BITS=1 -f rtl/tj_collar.f; \
	  $(call elab_checks,tj_collar)"

# SIMULATION
test:
	$(PYTHON) dv/run.py --build $(BUILD) --jobs $(JOBS) --tests

# boot loads and the reset type table of a generic tj_top netlist in Icarus from unknown initial
# values, also run by test
test-4state:
	$(PYTHON) dv/fourstate/run.py --build $(BUILD)

# every test built with line, branch and user coverage; lines and branches of rtl/ and the listed cover points
coverage:
	$(PYTHON) dv/run.py --build $(BUILD) --jobs $(JOBS) --tests --coverage

# every CI check, counted; ends with the pass/fail line
ci:
	$(PYTHON) dv/run.py --build $(BUILD) --jobs $(JOBS) --lint --elab --formal --tests --coverage --mutants

clean:
	rm -rf $(BUILD)

# MUTANTS
mutants:
	$(PYTHON) dv/run.py --build $(BUILD) --jobs $(JOBS) --mutants

# the equivalence proofs of dv/mutants/proved.list alone, without the rows' tests
mutant-proofs:
	$(PYTHON) dv/mutants/prove.py --build $(BUILD) --jobs $(JOBS)

# FORMAL
# every dv/formal/<block>/<job>.sby, one run per task, passing only on a PASS status
SBY         ?= sby
FORMAL_JOBS := $(wildcard dv/formal/*/*.sby)
.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no jobs found"; exit 1; }
	@failed=0; for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  tasks=$$($(SBY) --dumptasks $$job); \
	  for task in $${tasks:-_}; do \
	    if [ $$task = _ ]; then task=; work=$$name; else work=$${name}_$$task; fi; \
	    dir=$(abspath $(BUILD))/formal/$$work; \
	    start=$$(date +%s); \
	    (cd $$(dirname $$job) && $(SBY) -f -d $$dir $$(basename $$job) $$task) > $$dir.log 2>&1; \
	    status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	    echo "formal $$work: $${status:-no status} in $$(( $$(date +%s) - start )) s"; \
	    [ "$$status" = PASS ] || failed=1; \
	  done; \
	done; \
	exit $$failed

# PROTOCOL MODELS (outside CI)
# Murphi models of the hub-cluster link, checked with rumur on two threads
MODELS := $(wildcard dv/model/link/*.m)
model:
	@mkdir -p $(BUILD)/model
	@set -e; for source in $(MODELS); do \
	  name=$$(basename $$source .m); \
	  echo "model $$name"; \
	  rumur --threads 2 --output $(BUILD)/model/$$name.c $$source; \
	  $(CC) -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  start=$$(date +%s); $(BUILD)/model/$$name; echo "model $$name: $$(( $$(date +%s) - start )) s"; \
	done

# SYNTHESIS (outside CI)
# Each unique block once through the stock flow's synthesis, timed by OpenSTA at the slow corner
SYNTH_BLOCKS := collar cluster top
SYNTH_collar := tj_collar rtl/tj_collar.f "ADDR_BITS 13 WIDTH 144 LATENCY 3 SPARE_ROWS 4 SPARE_COLS 2 COL_BITS 4"
SYNTH_cluster := tj_cluster rtl/tj_min.f "N_MEMS 32"
SYNTH_top := tj_top rtl/tj_full.f "N_CLUSTERS 32 N_MEMS 32"
synth: $(addprefix synth-,$(SYNTH_BLOCKS))
$(addprefix synth-,$(SYNTH_BLOCKS)): synth-%:
	bash syn/block/run.sh $(SYNTH_$*) $(abspath $(BUILD))/syn/$*

# NETLIST CHECKS (outside CI)
# tj_top and tj_cluster of the small configuration with every option, synthesized with the bench's
# parameters: one top-level test on the netlists, and a reset from unknown values in Icarus
NETLIST_DEPS := $(wildcard rtl/*.sv rtl/*.f syn/block/*) dv/tb/tb_cfg_pkg.sv dv/tb/configs/small_full.args \
  dv/netlist/tb_params.sv dv/netlist/netlist.py
.PHONY: netlist-synth netlist-test netlist-x
netlist-synth: $(BUILD)/netlist/ports.txt
$(BUILD)/netlist/ports.txt: $(NETLIST_DEPS)
	$(PYTHON) dv/netlist/netlist.py synth --build $(BUILD)

netlist-test: $(BUILD)/netlist/ports.txt
	$(PYTHON) dv/netlist/netlist.py test --build $(BUILD) --jobs $(JOBS)

netlist-x: $(BUILD)/netlist/ports.txt
	$(PYTHON) dv/netlist/netlist.py x --build $(BUILD)

# LAYOUT (outside CI)
# Each block through the stock flow to routing at both corners, from the same config and SDC as synthesis.
# The parts of tj_top that do not scale with its size pass 40,000 cells, so the hub is laid out unit by unit.
PNR_BLOCKS := collar bira sequencer cluster_link cluster_diag cluster_rx rchain pipe diag tap sched_cmp sched_scan
PNR_collar := tj_collar rtl/tj_collar.f "ADDR_BITS 13 WIDTH 144 LATENCY 3 SPARE_ROWS 4 SPARE_COLS 2 COL_BITS 4"
PNR_bira := tj_bira_syn syn/bira/tj_bira_syn.f ""
# tj_bira routes only up to M5 under its own ring, as a block placed as a macro would
PNR_AS_MACRO := bira
# tj_cluster flat at two memories. Its four analyzers and its diagnosis buffer keep it past 40,000 cells
# at any size, so here they are register stand-ins and are covered by their own layouts.
PNR_BLOCKS += cluster_flat
PNR_cluster_flat := tj_cluster syn/cluster/tj_cluster_fold.f "N_MEMS 2"
PNR_sequencer := tj_seq_march_syn syn/cluster/tj_seq_march_syn.f ""
PNR_cluster_link := tj_cluster_link rtl/tj_min.f "N_MEMS 32"
PNR_cluster_diag := tj_cluster_diag rtl/tj_min.f ""
PNR_cluster_rx := tj_cluster_rx rtl/tj_min.f ""
PNR_rchain := tj_rchain rtl/tj_min.f ""
PNR_pipe := tj_link_pipe rtl/tj_min.f "STAGES 4"
PNR_diag := tj_diag_syn syn/hub/tj_diag_syn.f "N_CLUSTERS 2"
PNR_tap := tj_tap_syn syn/hub/tj_tap_syn.f "N_CLUSTERS 2"
PNR_sched_cmp := tj_sched_cmp rtl/tj_min.f ""
PNR_sched_scan := tj_sched_scan rtl/tj_min.f "N_CLUSTERS 2 N_MEMS 4"
# hub units through their flat-port shells, at the sizes tj_top gives them at two clusters of four memories
PNR_BLOCKS += hub_chain hub_link fuse boot sched_time regs sched
PNR_hub_chain := tj_hub_chain_syn syn/hub/tj_hub_chain_syn.f "N_MEMS 4"
PNR_hub_link := tj_hub_link_syn syn/hub/tj_hub_link_syn.f ""
PNR_fuse := tj_fuse_syn syn/hub/tj_fuse_syn.f "N_CLUSTERS 2 N_MEMS 4"
PNR_boot := tj_boot_syn syn/hub/tj_boot_syn.f "N_CLUSTERS 2 N_MEMS 4"
PNR_sched_time := tj_sched_time_syn syn/hub/tj_sched_time_syn.f ""
PNR_regs := tj_regs_syn syn/hub/tj_regs_syn.f "N_CLUSTERS 2 N_MEMS 4"
PNR_sched := tj_sched_hub_syn syn/hub/tj_sched_hub_syn.f "N_CLUSTERS 2 N_MEMS 4"
# These shells have 1,700 to 3,500 pins against about ten pin slots per micron of die edge on M4 and M5,
# so their dies are sized for the pins with a lower utilization.
pnr-hub_link: export CORE_UTILIZATION := 25
pnr-sched_time: export CORE_UTILIZATION := 20
pnr-regs: export CORE_UTILIZATION := 20
# tj_sched is synthesized flat. Kept hierarchy leaves its eight comparators whole at 71,204 cells, and
# flattened, the constant and narrow operands (a constant 1, the 16-bit budget, 10-bit weights) shrink
# them to 36,060 cells for the whole block.
pnr-sched: export SYNTH_HIERARCHICAL := 0
pnr-cluster_flat: export SYNTH_HIERARCHICAL := 0
# tj_top itself must hold no cell, because it is not laid out as a block. Synthesis with the hierarchy
# kept at the layout size fails on any cell of its own after processes are mapped.
$(addprefix top-wiring-,$(BUILDS)): top-wiring-%:
	@mkdir -p $(BUILD)/pnr
	$(YOSYS) -q -l $(BUILD)/pnr/top_wiring_$*.log -p "read_slang --keep-hierarchy --top tj_top -G N_CLUSTERS=2 \
	  -G N_MEMS=4 $(SLANGP_$*) -f $(RTL_F_$*) $(MACROS_$*); hierarchy -top tj_top; proc; opt_clean; \
	  select -assert-none tj_top/t:\$$*"
.PHONY: $(addprefix pnr-,$(PNR_BLOCKS)) $(addprefix pnr-same-,$(PNR_BLOCKS)) $(addprefix top-wiring-,$(BUILDS))
# The longest layouts come first, so that under make -j a short one is the last to finish.
PNR_FIRST := boot sched bira cluster_flat
pnr: $(addprefix top-wiring-,$(BUILDS)) $(addprefix pnr-,$(PNR_FIRST) $(filter-out $(PNR_FIRST),$(PNR_BLOCKS)))
	$(PYTHON) syn/pnr_report.py $(abspath $(BUILD))/pnr $(PNR_BLOCKS)
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	TJ_AS_MACRO=$(if $(filter $*,$(PNR_AS_MACRO)),1,0) \
	  bash syn/block/pnr.sh $(PNR_$*) $(abspath $(BUILD))/pnr/$*

# Whether a block's logic is the one laid out at commit OLD, by generic netlists of both trees
$(addprefix pnr-same-,$(PNR_BLOCKS)): pnr-same-%:
	@test -n "$(OLD)" || { echo "pnr-same: set OLD to the commit of the layout"; exit 1; }
	bash syn/block/same.sh $(OLD) $(PNR_$*) $(abspath $(BUILD))/same/$*

# tj_bira alone through the stock flow's synthesis, timed by OpenSTA at the slow corner
synth-bira:
	bash syn/bira/run.sh $(abspath $(BUILD))/syn/bira

# tj_sched alone at full size, between registers, with the same flow and corner
synth-sched:
	bash syn/sched/run.sh $(abspath $(BUILD))/syn/sched

# ACCEPTANCE (outside CI): 2,000 seeded chips on the small configuration
accept:
	$(PYTHON) dv/run.py --build $(BUILD) --jobs $(JOBS) --tests --suite accept --timeout 7200

# FULL-SIZE BOOT (outside CI): the boot tests on 32 clusters of 32 memories that CI leaves out
boot-full:
	$(PYTHON) dv/run.py --build $(BUILD) --jobs $(JOBS) --tests --suite boot --filter top_fullsize_full --timeout 3600

# ABORT SWEEP (outside CI): abort_estimate at every offset, where CI takes every third
sweep:
	$(PYTHON) dv/run.py --build $(BUILD) --jobs $(JOBS) --tests --suite sweep --timeout 7200

# LONGEST PAUSE (outside CI): pause_max at 2^24 - 1 cycles per pause, several hours
pause-max:
	$(PYTHON) dv/run.py --build $(BUILD) --jobs $(JOBS) --tests --suite pause --filter top_small_full --timeout 36000

# FULL CLUSTER COUNT (outside CI): 32 clusters of two memories, a long compile
full-count:
	$(PYTHON) dv/run.py --build $(BUILD) --jobs $(JOBS) --tests --suite full --filter top_wide --timeout 3600
