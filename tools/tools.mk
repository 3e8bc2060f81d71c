GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
POPPY ?= poppy
EQCHECK ?= eqcheck

SG13G2 := $(FLOW_HOME)/platforms/ihp-sg13g2
SRAM_MACRO := RM_IHPSG13_1P_2048x64_c2_bm_bist

# crs_top, or one of its units for synthesis, layout and the equivalence check
UNIT ?= crs_top
SYNTH_DIR := $(BUILD)/synth/$(UNIT)
PNR_DIR := $(BUILD)/pnr/$(UNIT)
PNR_TARGET ?= finish

EQCHECK_DIR := $(BUILD)/equiv/$(UNIT)
ROUTED_NETLIST := $(PNR_DIR)/results/ihp-sg13g2/$(UNIT)/base/6_final.v
# the macro's Liberty makes it a box, compared at its pins
EQCHECK_LIBS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
	$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/$(SRAM_MACRO)_slow_1p08V_125C.lib
EQCHECK_WALL ?= 3600
comma := ,
space := $(subst ,, )
GATE_SIM_DIR := $(BUILD)/gate-sim/$(UNIT)
STDCELL_MODELS := $(addprefix $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/,sg13g2_udp.v sg13g2_stdcell.v)

.PHONY: elab synth pnr equiv gate-test gate-top poppy-test formal-sim

# the kit's model is trusted and the macro stays a black box
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top crs_top --rules chip --no-latches -I rtl \
		$(addprefix --ours ,$(SRAM_MODELS)) --blackbox $(SRAM_MACRO) \
		-f rtl/crs_top.f 2>&1 | tee $(BUILD)/elab/elab.log

# every word that the register record lists under a TMR copy must keep all three copy instances
# in the netlist, and every copy bit must stay a register of its own
TMR_CHECK := \
	BEGIN { copy_re = "[.]g_copy[[][0-9][]][.]u_copy" } \
	FNR == NR && $$1 ~ copy_re "/" { \
		copy = substr($$1, 1, index($$1, "/") - 1); word = copy; sub(copy_re "$$", "", word); words[word] = 1; \
		if ($$2 != "kept") { print "tmr: " $$1 " is " $$2 " into " $$6; failed = 1 } } \
	FNR != NR && $$1 ~ /^crs_tmr_copy/ { name = $$2; sub(/^\\/, "", name); copies[name] = 1; count++ } \
	END { for (word in words) { total++; for (i = 0; i < 3; i++) if (!((word ".g_copy[" i "].u_copy") in copies)) { \
		print "tmr: " word " has lost copy " i; failed = 1 } } \
		printf "tmr: %d words, %d copy instances\n", total, count; exit failed }

# every crs_copy_reg instance that the register record lists must stay in the netlist, and no
# register of one may be merged into a register outside it
COPY_CHECK := \
	FNR == NR && $$1 ~ /^crs_copy_reg/ { name = $$2; sub(/^\\/, "", name); copies[name] = 1; count++ } \
	FNR != NR && $$1 ~ /[/]word_reg([[][0-9]+[]])?$$/ && $$1 !~ /[.]g_copy[[][0-9][]][.]u_copy[/]/ { \
		listed[substr($$1, 1, index($$1, "/") - 1)] = 1 } \
	FNR != NR && index($$1, "/") > 0 { for (copy in copies) \
		if (index($$1, copy "/") == 1 && $$2 != "kept" && $$6 != "unused" && index($$6, copy "/") != 1) { \
			print "copy: " $$1 " is " $$2 " into " $$6; failed = 1 } } \
	END { for (copy in listed) { total++; if (!(copy in copies)) { print "copy: " copy " is not in the netlist"; failed = 1 } } \
		printf "copy: %d kept register copies of %d listed\n", count, total; if (total == 0) failed = 1; exit failed }

# a register of a crs_copy_reg in the register record, which lists the registers as read; the file
# list is no guide, because it names the module for a generate branch that a unit may not build
COPY_SOURCE := ^(?![^\t]*[.]g_copy\[\d+\][.]u_copy[./]word_reg)[^\t]*[./]word_reg(\[\d+\])?\t

# the readout's check results, push marks and check bits, each kept with an inverted twin
READOUT_PAIRS := (track_parity|field_bad|ahead_bad|late_start|aged|pushed|pushed_late|pad_parity|close_parity|buf_ue_parity|lane_s1_parity|lane_s2_parity)

# these only warn, so they fail the target here: an SDC line that synthesis cannot apply
# (SDC-002), a port without delays (SDC-006) and a far-missed path that relaxes the clock (FLOW-042)
synth:
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	python3 syn/unit_files.py . $(UNIT) > $(SYNTH_DIR)/files.f
	$(GATESYN) tools/synth.tcl $(SG13G2) $(PDK_ROOT)/ihp-sg13g2/libs.ref $(SYNTH_DIR) $(NPROC) \
		$(UNIT) $(SYNTH_DIR)/files.f syn/crs.sdc $(if $(filter crs_top,$(UNIT)),0,1) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@! grep -E 'SDC-002|SDC-006|FLOW-042' $(SYNTH_DIR)/synth.log
	@awk -f <(echo '$(TMR_CHECK)') $(SYNTH_DIR)/registers.tsv $(SYNTH_DIR)/$(UNIT).v
	@test -s $(SYNTH_DIR)/registers.tsv
	@! grep -P '(^|\.)ahead_(inv_reg\[\d+\]|bad_reg)\t(merged|removed)' $(SYNTH_DIR)/registers.tsv
	@! grep -P '(^|\.)u_readout[.]$(READOUT_PAIRS)(_inv)?_reg(\[\d+\])?\t(merged|removed)' $(SYNTH_DIR)/registers.tsv
	@if grep -qP '$(COPY_SOURCE)' $(SYNTH_DIR)/registers.tsv; then \
		awk -f <(echo '$(COPY_CHECK)') $(SYNTH_DIR)/$(UNIT).v $(SYNTH_DIR)/registers.tsv; fi
	@cat $(SYNTH_DIR)/results.rpt $(SYNTH_DIR)/wns.rpt $(SYNTH_DIR)/tns.rpt

# the flow's own stages, with the netlist of synth in place of its synthesis
pnr: synth
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_DIR)) UNIT=$(UNIT) \
		OPENROAD_EXE=$(LAYPNR) SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(UNIT).v) \
		NUM_CORES=$(NPROC) $(PNR_TARGET) 2>&1 | tee $(PNR_DIR)/flow.log
	python3 syn/check_pnr.py $(PNR_DIR) $(UNIT)

# The routed netlist against the RTL as synthesis read it, with the synthesis stages as hints.
# eqcheck refuses inputs in its working folder and paths through links, so the inputs are copied
# one folder below a real path. Exit 0 is the only pass.
# The netlist of synth, from which the layout starts, is added to the hints as the last middle stage
# and guide, because without it the search on the routed crs_trigger found no relation between the
# registers. Hints are not believed, so a stale one can cost time but never make a pass.
equiv:
	@for file in $(SYNTH_DIR)/reference.v $(SYNTH_DIR)/reference.v.boxes $(SYNTH_DIR)/stages \
		$(SYNTH_DIR)/stages/hints.lec $(SYNTH_DIR)/$(UNIT).v $(ROUTED_NETLIST); do \
		test -e $$file || { echo "equiv: $$file missing, run make pnr UNIT=$(UNIT) first"; exit 1; }; done
	@rm -rf $(EQCHECK_DIR) && mkdir -p $(EQCHECK_DIR)/in
	cp -r $(SYNTH_DIR)/reference.v $(SYNTH_DIR)/reference.v.boxes $(SYNTH_DIR)/stages $(EQCHECK_DIR)/in/
	cp $(SYNTH_DIR)/$(UNIT).v $(EQCHECK_DIR)/in/stages/netlist.v
	sed -i 's/^guide \(.*\)$$/middle netlist netlist.v $(UNIT)\nguide \1 netlist/' $(EQCHECK_DIR)/in/stages/hints.lec
	@test $$(grep -c '^guide .* netlist$$' $(EQCHECK_DIR)/in/stages/hints.lec) -eq 1 \
		|| { echo "equiv: the hints of synthesis have no single guide line"; exit 1; }
	cp $(ROUTED_NETLIST) $(EQCHECK_DIR)/in/routed.v
	@{ echo "input_paths:"; \
		echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
		echo "  - ['in/routed.v', 'in/reference.v.boxes']"; \
		echo "verilog_design1_top: '$(UNIT)'"; \
		echo "verilog_design2_top: '$(UNIT)'"; \
		echo "liberty_files: [$(subst $(space),$(comma) ,$(patsubst %,'%',$(strip $(EQCHECK_LIBS))))]"; \
		echo "mode: replace"; \
		echo "golden_x: free"; \
		echo "coarse_cells: true"; \
		echo "clock: ['clk']"; \
		echo "hints: ['in/stages']"; \
		echo "report_json: report.json"; \
		echo "budget_wall_s: $(EQCHECK_WALL)"; \
		echo "threads: $(NPROC)"; } > $(EQCHECK_DIR)/job.yaml
	cd "$$(realpath $(EQCHECK_DIR))" && $(EQCHECK) --config job.yaml 2>&1 | tee eqcheck.log

# A unit test of dv/tests.list on the routed netlist in place of the unit's RTL, from X, with the
# kit's cell models and no specify timing. The netlist's module is renamed, and dv/gate/UNIT.sv
# takes the RTL module's place with the internal nets that the testbench reads. The register cells
# of the TMR copies, whose names synthesis chooses, are looked up in the netlist first.
gate-test:
	@test -n "$(TEST)" || { echo "gate-test: give UNIT=<unit> TEST=<name of dv/tests.list>"; exit 1; }
	@test -f $(ROUTED_NETLIST) || { echo "gate-test: $(ROUTED_NETLIST) missing, run make pnr UNIT=$(UNIT) first"; exit 1; }
	@test -f dv/gate/$(UNIT).sv || { echo "gate-test: dv/gate/$(UNIT).sv missing"; exit 1; }
	@line=$$(grep -E "^[[:space:]]*$(TEST)[[:space:]]" dv/tests.list | sed 's/#.*//') ; \
	test -n "$$line" || { echo "gate-test: $(TEST) is not in dv/tests.list"; exit 1; } ; \
	set -- $$line ; dir=$$2 top=$$3 seed=$$4 ; shift 4 ; \
	rm -rf $(GATE_SIM_DIR)/$(TEST) && mkdir -p $(GATE_SIM_DIR)/$(TEST) ; \
	sed 's/^module $(UNIT) /module $(UNIT)_routed /' $(ROUTED_NETLIST) > $(GATE_SIM_DIR)/$(TEST)/routed.v ; \
	grep -q '^module $(UNIT)_routed ' $(GATE_SIM_DIR)/$(TEST)/routed.v || exit 1 ; \
	python3 dv/gate/tmr_cells.py $(GATE_SIM_DIR)/$(TEST)/routed.v u_routed $(GATE_SIM_DIR)/$(TEST)/tmr_cells.svh || exit 1 ; \
	{ grep -v '^rtl/' $$dir/files.f ; echo $(GATE_SIM_DIR)/$(TEST)/routed.v ; echo dv/gate/$(UNIT).sv ; } \
		> $(GATE_SIM_DIR)/$(TEST)/files.f ; \
	$(POPPY) sim -f $(GATE_SIM_DIR)/$(TEST)/files.f -I$(GATE_SIM_DIR)/$(TEST) $(addprefix -v ,$(STDCELL_MODELS)) -nospecify \
		--top $$top --seed $$seed +seed=$$seed "$$@" 2>&1 | tee $(GATE_SIM_DIR)/$(TEST)/sim.log ; \
	grep -q "^RESULT $$top PASS checks=[1-9]" $(GATE_SIM_DIR)/$(TEST)/sim.log

# A test of tb_top on the synthesized crs_top from X, with the kit's cell models and no specify
# timing, in Poppy. TEST names the test as tb_top's +test does (smoke is the line top_smoke of
# dv/tests.list), and CRS_GATE in dv/gate/top_files.f leaves out every test that reaches into the RTL
# hierarchy. ARGS adds plusargs of the test. The netlist's TMR register cells for netlist_upset
# are looked up in the netlist first.
GATE_TOP_NETLIST := $(BUILD)/synth/crs_top/crs_top.v
GATE_TOP_DIR := $(BUILD)/gate-sim/crs_top
SEED ?= 1

gate-top:
	@test -n "$(TEST)" || { echo "gate-top: give TEST=<test of tb_top>, such as smoke, reset_x or netlist_upset"; exit 1; }
	@test -f $(GATE_TOP_NETLIST) || { echo "gate-top: $(GATE_TOP_NETLIST) missing, run make synth first"; exit 1; }
	@rm -rf $(GATE_TOP_DIR)/$(TEST) && mkdir -p $(GATE_TOP_DIR)/$(TEST)
	python3 dv/gate/netlist_upsets.py $(GATE_TOP_NETLIST) $(GATE_TOP_DIR)/$(TEST)/tb_top_gate_flips.svh
	/usr/bin/time -f 'gate-top: %e s wall, %M KB peak' $(POPPY) sim -f dv/gate/top_files.f -I$(GATE_TOP_DIR)/$(TEST) \
		$(GATE_TOP_NETLIST) $(addprefix -v ,$(STDCELL_MODELS)) -nospecify --threads 2 --build-threads 2 \
		--top tb_top --seed $(SEED) +seed=$(SEED) +test=$(TEST) $(ARGS) +verilator+error+limit+100 2>&1 \
		| gawk '{ print strftime("%H:%M:%S"), $$0; fflush() }' | tee $(GATE_TOP_DIR)/$(TEST)/sim.log
	@grep -q " RESULT tb_top PASS checks=[1-9]" $(GATE_TOP_DIR)/$(TEST)/sim.log

# a test of dv/tests.list in the event-driven simulator, for the formal properties and runs from X
# the simulator keeps running after a failed assertion and can still print a passing result line,
# so any error line fails the run
poppy-test:
	@test -n "$(TEST)" || { echo "poppy-test: give TEST=<name of dv/tests.list>"; exit 1; }
	@line=$$(grep -E "^[[:space:]]*$(TEST)[[:space:]]" dv/tests.list | sed 's/#.*//') ; \
	test -n "$$line" || { echo "poppy-test: $(TEST) is not in dv/tests.list"; exit 1; } ; \
	set -- $$line ; dir=$$2 top=$$3 seed=$$4 ; shift 4 ; \
	mkdir -p $(BUILD)/event-sim ; \
	$(POPPY) sim -f $$dir/files.f --top $$top --seed $$seed +seed=$$seed "$$@" 2>&1 \
		| tee $(BUILD)/event-sim/$(TEST).log ; \
	grep -q "^RESULT $$top PASS checks=[1-9]" $(BUILD)/event-sim/$(TEST).log ; \
	! grep -q -E '^(ERROR|FATAL)' $(BUILD)/event-sim/$(TEST).log \
		|| { echo "poppy-test: $(TEST) printed errors, see $(BUILD)/event-sim/$(TEST).log"; exit 1; }

# The formal properties again as concurrent assertions, under random stimulus with upsets. The
# trigger's and the record writer's properties sit in their bound checkers, so their unit tests run.
FORMAL_SIM_TESTS := trigger_seed1 record_random record_descfull record_ringfull record_pages \
	record_guard_one record_guard_two record_guard_noreserve record_guard_backpressure

FORMAL_SIM_RUNS := $(addprefix formal-sim-,formal_sva $(FORMAL_SIM_TESTS))
.PHONY: $(FORMAL_SIM_RUNS)

# independent runs, so make -j runs them side by side
formal-sim: $(FORMAL_SIM_RUNS)

formal-sim-formal_sva:
	@mkdir -p $(BUILD)/event-sim
	@status=0; $(POPPY) sim -f dv/formal/sva.f --top tb_formal_sva --seed 1 +seed=1 \
		> $(BUILD)/event-sim/formal_sva.log 2>&1 || status=$$?; \
	cat $(BUILD)/event-sim/formal_sva.log; \
	test $$status -eq 0 && grep -q '^RESULT tb_formal_sva PASS checks=[1-9]' $(BUILD)/event-sim/formal_sva.log \
		&& ! grep -q -E '^(ERROR|FATAL)' $(BUILD)/event-sim/formal_sva.log \
		|| { echo "formal-sim: formal_sva failed, see $(BUILD)/event-sim/formal_sva.log"; exit 1; }

$(addprefix formal-sim-,$(FORMAL_SIM_TESTS)): formal-sim-%:
	@$(MAKE) --no-print-directory poppy-test TEST=$* > /dev/null 2>&1 \
		|| { echo "formal-sim: $* failed, see $(BUILD)/event-sim/$*.log"; exit 1; }
	@grep -h '^RESULT' $(BUILD)/event-sim/$*.log
