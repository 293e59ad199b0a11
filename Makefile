# ============================================================================
# Makefile : lint, test, elaboration and sign-off targets
# ============================================================================

PYTHON  ?= python3
BUILDS  := p64 p16 p8 p4
PYTEST_JOBS ?= $(shell n=$$(nproc); [ $$n -gt 6 ] && n=6; echo $$n)
PYTEST  := $(PYTHON) -m pytest -q -ra -p no:cacheprovider

.PHONY: all ci regress test-full lint test elab elab-product formal coverage mutants mutants-ci synth gate pnr sweep acq penalty rde-track tr-float sing-float tr-split tr-wander ts-split clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

# ---- Per-landing CI ----------------------------------------------------------
# The tests go first, so that with two jobs the lint, elaboration and proofs
# run beside them.
ci: test lint elab formal

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module dt_rx rtl/dt_rx.vlt -f rtl/dt_rx_$*.f
	slang --top dt_rx -f rtl/dt_rx_$*.f

# ---- Tests -------------------------------------------------------------------
# make test is the per-landing share, sized to finish within the CI limit on a
# two-core machine: the model, unit and P = 4 tests, and the P = 16 top-level
# tests below, one or two per feature. make test-full runs every test but the
# release sweep, and make regress adds the mutant rows; both run before each
# landing.
TEST_CI_P16 := dv/tests/test_top_e2e.py::test_qpsk_cd_fixed_p16 \
               dv/tests/test_top_channel.py::test_cd_set_by_register[p700] \
               dv/tests/test_top_channel.py::test_sampling_phase_removed[phase_0p3] \
               dv/tests/test_top_carrier.py::test_qam16_cd_scan_end_to_end[short] \
               dv/tests/test_top_carrier.py::test_cycle_slips_corrected_at_pilot[qpsk] \
               dv/tests/test_top_carrier.py::test_swapped_inputs_dd[qam16_iq] \
               dv/tests/test_top_acq.py::test_acquisition_sequence_p16[cd_m6800] \
               dv/tests/test_top_cd_sign.py::test_cd_sign_p16[m1500] \
               dv/tests/test_top_cd_sign.py::test_cd_sign_p16[m1500_conj] \
               dv/tests/test_top_acq.py::test_sequencer_timeouts \
               dv/tests/test_top_acq.py::test_access_after_each_reset \
               dv/tests/test_top_apb.py::test_registers_reset_access_and_errors \
               dv/tests/test_top_apb.py::test_decision_level_follows_modulation \
               dv/tests/test_top_backpressure.py::test_tready_low_single_and_bursts \
               dv/tests/test_top_los.py::test_loss_of_signal_at_word_60[light_lost] \
               dv/tests/test_top_monitor.py::test_snapshot_capture_and_read \
               dv/tests/test_top_reset.py::test_hard_reset_mid_traffic \
               dv/tests/test_top_reset.py::test_dp_reset_mid_traffic \
               dv/tests/test_top_review.py::test_marker_latency_across_start_lanes \
               dv/tests/test_top_review.py::test_dp_reset_closes_open_superframe[mid] \
               dv/tests/test_top_timing.py::test_rms_phase_error_loop_80ppm \
               dv/tests/test_top_timing.py::test_timestamp_frequency_offset[p1p5] \
               dv/tests/test_top_timing.py::test_weak_blocks_hold_phase \
               dv/tests/test_top_pol_align.py::test_dgd_pdl_aligned_p16 \
               dv/tests/test_top_pair_delay.py
# The longest unit cases, at the sizes whose twins stay in make test
TEST_CI_SKIP := dv/tests/test_cpr_unit.py::test_estimate_and_decision_error[8] \
                dv/tests/test_cpr_unit.py::test_estimate_and_decision_error[64] \
                dv/tests/test_eq_unit.py::test_mimo_fixed_taps[8-moderate]
TEST_CI := $(wildcard dv/tests/test_model_*.py) $(wildcard dv/tests/test_*_unit.py) \
           dv/tests/test_top_small.py dv/tests/test_top_small_frame.py \
           dv/tests/test_top_small_monitor.py dv/tests/test_top_reset_values.py \
           dv/tests/test_top_emulator.py $(TEST_CI_P16)

# The P = 16 testbench build is started at once, beside the unit and model
# tests, because every top-level test waits for it. Its lock keeps the tests
# from building it again, and a failed build fails those tests. A listed test
# that no longer exists fails the run. Each test's printed figures are kept
# in build/test-report.xml.
define run_tests
	$(PYTHON) -c "import sys; sys.path.insert(0, 'dv/tb'); import tbrun; tbrun.build(16)" \
	  >/dev/null 2>&1 & \
	$(PYTEST) -n $(PYTEST_JOBS) --dist loadgroup --durations=25 -m "not sweep and not gate" \
	  -o junit_logging=system-out --junitxml=build/test-report.xml $(1); \
	status=$$?; wait; exit $$status
endef

test:
	$(call run_tests,$(TEST_CI) $(addprefix --deselect ,$(TEST_CI_SKIP)))

test-full:
	$(call run_tests,dv/tests)

regress: test-full mutants-ci

# The flattened checks run at P = 16 and 4. The product size takes about ten
# minutes even without flattening, so it runs per module in its own target.
elab: elab-p16 elab-p4

$(addprefix elab-,$(BUILDS)): elab-%:
	mkdir -p build/elab
	yosys -q -l build/elab/elab_$*.log -p "read_slang -f rtl/dt_rx_$*.f --top dt_rx; tcl syn/elab.tcl"

elab-product:
	mkdir -p build/elab
	yosys -q -l build/elab/elab_p64.log -p "read_slang -f rtl/dt_rx_p64.f --top dt_rx; tcl syn/elab_hier.tcl"

# ---- Outside per-landing CI --------------------------------------------------
# Every proof runs. A result other than PASS fails the target at the end.
FORMAL := $(basename $(notdir $(wildcard formal/*.sby)))

formal:
	@test -n "$(FORMAL)" || { echo "no proofs in formal/"; exit 1; }
	mkdir -p build/formal
	@for name in $(FORMAL); do \
	  sby -f -d build/formal/$$name formal/$$name.sby >build/formal/$$name.log 2>&1; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' build/formal/$$name.log | tail -1); \
	  mode=$$(awk '$$1 == "mode" {print $$2}' formal/$$name.sby); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' formal/$$name.sby); \
	  engine=$$(awk '/^\[engines\]/ {getline; print; exit}' formal/$$name.sby); \
	  case "$$mode $$engine" in \
	    "prove abc pdr") depth="unbounded" ;; \
	    "prove "*) depth="induction $${depth:-20}" ;; \
	    *) depth="bounded $${depth:-20}" ;; \
	  esac; \
	  printf '%-22s %-8s %-6s %-8s %s\n' $$name "$${result:-ERROR}" "$$mode" "$$engine" "$$depth"; \
	done | tee build/formal/summary.txt; \
	! grep -q -v ' PASS ' build/formal/summary.txt

# Each saturation proof on a copy with a planted wrap, which it must fail
formal-planted:
	formal/planted.sh

# ---- Coverage ------------------------------------------------------------------
# The P = 4 top-level tests, the unit tests and the P = 16 tests below on
# coverage builds compiled at -O0. The report merges the passing runs and
# fails below 90% or on a missed cover point, so the target's status is taken
# from the report, not from pytest.
COVERAGE_JOBS ?= 3

COVERAGE_P4   := dv/tests/test_top_small.py dv/tests/test_top_small_frame.py \
                 dv/tests/test_top_small_monitor.py dv/tests/test_top_reset_values.py \
                 dv/tests/test_top_small_fe.py
COVERAGE_UNIT := dv/tests/test_cdc_unit.py dv/tests/test_cpr_unit.py \
                 dv/tests/test_ctl_dgd_unit.py dv/tests/test_ctl_unit.py \
                 dv/tests/test_eq_unit.py dv/tests/test_tr_unit.py \
                 dv/tests/test_cde_unit.py::test_cde_scans_against_model
COVERAGE_P16  := dv/tests/test_top_backpressure.py \
                 dv/tests/test_top_acq.py::test_sequencer_timeouts \
                 dv/tests/test_top_monitor.py::test_snapshot_capture_and_read \
                 dv/tests/test_top_los.py::test_loss_of_signal_at_word_60 \
                 dv/tests/test_top_los.py::test_training_miss_loses_lock \
                 dv/tests/test_top_los.py::test_slip_limit_loses_lock \
                 dv/tests/test_top_reset.py dv/tests/test_top_apb.py \
                 dv/tests/test_top_acq.py::test_timing_timeout_with_loop_open \
                 dv/tests/test_top_review.py::test_dp_reset_closes_open_superframe \
                 dv/tests/test_top_e2e.py::test_qpsk_cd_fixed_p16 \
                 dv/tests/test_top_timing.py::test_loop_at_rail_recovers \
                 dv/tests/test_top_timing.py::test_recentering_toward_dgd \
                 dv/tests/test_top_timing.py::test_weak_blocks_hold_phase
COVERAGE_TESTS := $(COVERAGE_P4) $(COVERAGE_UNIT) $(COVERAGE_P16)

coverage:
	rm -rf build/coverage/data
	-DT_TB_BUILD_JOBS=2 PYTHONPATH=dv/coverage $(PYTEST) -p line_coverage -m "not sweep" \
	  -n $(COVERAGE_JOBS) --dist loadgroup $(COVERAGE_TESTS)
	$(PYTHON) dv/coverage/line_coverage.py report $(COVERAGE_TESTS)

# ---- Mutants ---------------------------------------------------------------------
# Every row of dv/mutants/table.tsv, each on its own copy. The top-level rows
# name short tests at P = 4, so a row builds only the small testbench.
MUTANT_JOBS ?= 3

mutants:
	dv/mutants/run.sh -j $(MUTANT_JOBS)

# make regress runs the rows that the table's last run killed with a test,
# beside make test-full, two at a time with two build jobs each, the longest
# first. A test that make test-full also runs gets no baseline here
# (run.sh -t). The proved, waived and surviving rows run in make mutants only.
MUTANT_CI_ROWS := M30 M18 M22 M25 M12 M15 M02 M20 M16 M31 M01 M34 M04 M08 \
                  M14 M27 M21 M09 M33 M11 M06 M07 M17 M35

mutants-ci:
	DT_TB_BUILD_JOBS=2 dv/mutants/run.sh -j 2 -t $(MUTANT_CI_ROWS)

# ---- Synthesis and timing -------------------------------------------------------
# Yosys, then OpenROAD buffering and timing at the slow corner, one module at
# a time. Units too large for one run are given at a reduced size, and their
# lane-wide trees at the product size on their own. The suffix :ram maps the
# one-read one-write RAMs to register file macros, :unbuffered skips the
# buffering before timing, a NAME=VALUE suffix sets a parameter, and a suffix
# of module names leaves those modules out as black boxes. The determinant,
# transform and equalizer rows come first, the small ones ahead of the large.
# The twiddle stages at 256 points run a quarter at a time through
# syn/dt_cdc_rot_path.v, which syn/rot_path_equiv.sh checks against
# dt_cdc_rot.
SYN_MODULES := dt_tr_det:64 dt_tr_loop:64 dt_cde_tree:64:IN_W=33:OUT_W=39 \
               dt_cdc_bfly:64:SPAN=128 \
               dt_cdc_bfly:64:SPAN=64:IN_W=17:ROT=1:ROT_SIZE=256:ROT_LO=128:ROT_HI=192 \
               dt_cdc_bfly:64:SPAN=128:IN_W=17:ROT=2:ROT_SIZE=256:ROT_LO=64:ROT_HI=128 \
               dt_cdc_bmul_path:64 dt_cdc_bank:64 dt_eqa_upd:64 \
               dt_cdc_rot_path:64:FIRST=0 dt_cdc_rot_path:64:FIRST=64 \
               dt_cdc_rot_path:64:FIRST=128 dt_cdc_rot_path:64:FIRST=192 \
               dt_cdc_rot_path:64:CONJ=1:FIRST=0 dt_cdc_rot_path:64:CONJ=1:FIRST=64 \
               dt_cdc_rot_path:64:CONJ=1:FIRST=128 dt_cdc_rot_path:64:CONJ=1:FIRST=192 \
               dt_eqa_grad:4 dt_tr:4 dt_cdc:4 \
               dt_fe:4 dt_mimo:4 \
               dt_eqa:4:ram:dt_eqa_grad dt_eqa_tap:4 dt_eqa_tap:64 dt_eqa_energy:64 \
               dt_eqa_cent:64 dt_eqa_sing:64 \
               dt_cdg:64 dt_ctl:4 dt_ctl_dgd:64 dt_ctl_mon:64 dt_fe_loop:64 dt_fe_los:64 \
               dt_cpr:4:dt_cpr_bps dt_cpr_slip:64 dt_cpr_pilot:64 \
               dt_cpr_unwrap:64 dt_dmap:4 dt_dmap_noise:64 dt_cde:4 dt_cde_tree:64 \
               dt_foe:4 dt_foe_lanes:64 dt_foe_coarse:64 dt_fsync:4 dt_fsync_heap:64

# dt_eqa and dt_cpr whole at P = 4 and the blind phase search alone are half
# a million cells or more. They need more memory and time than the caps of a
# parallel job, so they run after the others, two at a time. The search alone
# timed out at 2,700 s on the loaded machine after 978 s on a quiet one.
SYN_LARGE := dt_eqa:4:ram dt_cpr:4 dt_cpr_bps:4

# SYN_JOBS runs at once, each capped as syn/run.sh says. The first call only
# unpacks the libraries. Any failed or missed job fails the target.
SYN_JOBS ?= 3

synth:
	rm -f build/syn/summary.tsv
	syn/run.sh
	status=0; \
	printf '%s\n' $(SYN_MODULES) | xargs -P $(SYN_JOBS) -n 1 syn/run.sh || status=1; \
	printf '%s\n' $(SYN_LARGE) | SYN_MEM_KB=14000000 SYN_TIMEOUT=6000 xargs -P 2 -n 1 syn/run.sh \
	  || status=1; \
	exit $$status

# ---- Gate-level test -----------------------------------------------------------
# The whole top at P = 4 with the short frame, synthesized to generic gates,
# then one top-level test on that netlist. The test is marked gate, so that make test and make test-full
# leave it out, because the synthesis alone takes far longer than their runs.
gate:
	syn/gate.sh
	DT_TB_BUILD_JOBS=2 $(PYTEST) -s -m gate dv/tests/test_top_gate.py

# ---- Layout -----------------------------------------------------------------------
# The stock OpenROAD flow on each listed module, from syn/config.mk and the
# top's SDC, then its post-route figures and the reset check of its routed
# netlist (syn/pnr.sh), and the top-level test on the synthesized netlist.
# A job is written MODULE:P with optional NAME=VALUE parameters. The units
# come whole, at P = 4 where the product size is millions of cells, and the
# submodules of each unit follow, so that its logic is laid out in parts
# where the unit is too large for this machine. A module past PNR_MAX_CELLS
# after synthesis fails without layout. PNR_JOBS layouts run at once with
# PNR_CORES threads each. Any failed job fails the target.
PNR_UNITS := dt_cdg:64 dt_foe:4 dt_dmap:4 dt_fe:4 dt_cdc:4 dt_cde:4 dt_tr:4 \
             dt_mimo:4 dt_eqa:4 dt_fsync:4 dt_cpr:4 dt_ctl:4
PNR_PARTS := dt_ctl_snap:64 dt_fsync_heap:64 dt_tr_loop:64 dt_eqa_energy:64 \
             dt_dmap_noise:64 dt_fe_lane:4 dt_fe_loop:4 dt_fe_los:4 \
             dt_cdc_rot:4 dt_cdc_rot:4:CONJ=1 dt_cdc_bfly:4 dt_cdc_bank:4 \
             dt_cde_tree:64 dt_tr_det:4 dt_eqa_tap:4 dt_eqa_cma:4 dt_eqa_dd:4 \
             dt_eqa_ctr:4 dt_fsync_quad:4 dt_fsync_ts:4 dt_foe_lanes:64 \
             dt_cpr_slip:64 dt_cpr_vv:4 dt_cpr_bps_grid:4 dt_cpr_bps_phase:4 \
             dt_cpr_bps_min:4 dt_cpr_confirm:64 dt_cpr_unwrap:64 dt_cpr_pilot:64 \
             dt_cpr_perr:4 dt_ctl_regs:4 dt_ctl_seq:4 dt_ctl_mon:64 dt_cde_tone:4 \
             dt_tr_tone:4 dt_tr_farrow:4
PNR_MODULES ?= $(PNR_UNITS) $(PNR_PARTS)
PNR_JOBS    ?= 1
PNR_CORES   ?= 4

pnr:
	mkdir -p build/pnr
	rm -f build/pnr/summary.tsv build/pnr/failed.tsv
	status=0; \
	printf '%s\n' $(PNR_MODULES) | NUM_CORES=$(PNR_CORES) xargs -P $(PNR_JOBS) -n 1 syn/pnr.sh \
	  || status=1; \
	$(MAKE) gate || status=1; \
	exit $$status

# Release runs side by side, each test on the shared P = 64 build
SWEEP_JOBS ?= 3

sweep:
	$(PYTEST) -n $(SWEEP_JOBS) -m sweep dv/tests

# Loss of each stage on the two DP-QPSK penalty cases and the DP-16QAM case,
# first with the float receiver on emulator fields, then on the P = 16 runs,
# printed with the test output
penalty:
	cd dv && PYTHONPATH=.:model $(PYTHON) -m dtmodel.float_model --field-split cd --work ../build/float_split
	cd dv && PYTHONPATH=.:model $(PYTHON) -m dtmodel.float_model --field-split pdl --work ../build/float_split
	cd dv && PYTHONPATH=.:model $(PYTHON) -m dtmodel.float_model --field-split qam16 --work ../build/float_split
	$(PYTEST) -s -m sweep -k penalty_split dv/tests/test_top_carrier.py

# RDE and DD steps of DP-16QAM against the SOP rotation in the float
# equalizer model at P = 64, on six seeds, printed per seed and setting
rde-track:
	mkdir -p build/eqfloat
	cd dv && PYTHONPATH=.:model $(PYTHON) -m dtmodel.eqfloat --study track --P 64 --jobs 3 \
	  > ../build/eqfloat/track_p64.txt; status=$$?; cat ../build/eqfloat/track_p64.txt; exit $$status

# Per-block error and coherence of the clock-tone estimators, and the float
# twin of the timing loop
tr-float:
	cd dv && PYTHONPATH=.:model:tb $(PYTHON) -m dtmodel.tr_float --out ../build/tr_float/figures.json

# Singularity scores of healthy pairs and of pairs one symbol apart on the
# floating-point equalizer loop
sing-float:
	cd dv && PYTHONPATH=.:model $(PYTHON) -m dtmodel.eqfloat --study singular

# Split of the RMS phase error on the requirements' channel at P = 16 into
# its terms, from the records of the test's own run
tr-split:
	$(PYTEST) -s dv/tests/test_top_timing.py::test_rms_phase_error_requirement_channel; \
	cd dv && PYTHONPATH=.:model:tb $(PYTHON) -m dtmodel.tr_float \
	  --split ../build/tb/runs/test_top_timing/test_rms_phase_error_requirement_channel \
	  --out ../build/tr_float/split.json

# Detector error and wander of the true sampling phase of the 80 ppm run at
# P = 16, from the records of the test's own run, measured from its lock
tr-wander:
	$(PYTEST) -s dv/tests/test_top_timing.py::test_rms_phase_error_loop_80ppm; \
	locked=$$(awk '$$2 == "mark" && $$3 == "locked" {print $$1; exit}' \
	  build/tb/runs/test_top_timing/test_rms_phase_error_loop_80ppm/results.txt); \
	$(PYTHON) dv/tb/tr_wander.py build/tb/runs/test_top_timing/test_rms_phase_error_loop_80ppm 5.0 80 1500 1.5e9 $$locked

# Split of the P = 16 alignment stamps into their terms against the channel
# truth, from the records of the seven seeds' own runs
TS_SPLIT_RUNS := test_dgd_pdl_aligned_p16 \
                 $(addprefix test_dgd_pdl_aligned_p16_seeds_,3002 3003 3004 3005 3006 3007)

ts-split:
	$(PYTEST) -n 2 dv/tests/test_top_pol_align.py::test_dgd_pdl_aligned_p16 \
	  dv/tests/test_top_pol_align.py::test_dgd_pdl_aligned_p16_seeds; \
	$(PYTHON) dv/tb/ts_split.py 16 $(addprefix build/tb/runs/test_top_pol_align/,$(TS_SPLIT_RUNS))

# Acquisition time on the eight seeds at P = 64, from signal present to the
# first LLR. Each seed's clocks and state dwells go to build/tb/acq_p64.tsv,
# which is printed whether or not every seed met the limit.
acq:
	mkdir -p build/tb
	rm -f build/tb/acq_p64.tsv
	$(PYTEST) -n $(SWEEP_JOBS) -m sweep -k acquisition_time_p64 dv/tests/test_top_acq.py; \
	status=$$?; cat build/tb/acq_p64.tsv; exit $$status

clean:
	rm -rf build
