GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
POPPY ?= poppy

SG13G2 := $(FLOW_HOME)/platforms/ihp-sg13g2
SRAM_MACRO := RM_IHPSG13_1P_2048x64_c2_bm_bist

.PHONY: elab synth pnr poppy-test formal-sim

# the kit's model is trusted and the macro stays a black box
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top crs_top --rules chip --no-latches -I rtl \
		$(addprefix --ours ,$(SRAM_MODELS)) --blackbox $(SRAM_MACRO) \
		-f rtl/crs_top.f 2>&1 | tee $(BUILD)/elab/elab.log

# every word that the register record lists under a TMR copy must keep all three copy instances
# in the netlist, and no copy bit may be merged into a bit outside its own copy
TMR_CHECK := \
	BEGIN { copy_re = "[.]g_copy[[][0-9][]][.]u_copy" } \
	FNR == NR && $$1 ~ copy_re "/" { \
		copy = substr($$1, 1, index($$1, "/") - 1); word = copy; sub(copy_re "$$", "", word); words[word] = 1; \
		if ($$2 != "kept" && index($$6, copy "/") != 1) { print "tmr: " $$1 " is " $$2 " into " $$6; failed = 1 } } \
	FNR != NR && $$1 ~ /^crs_tmr_copy/ { name = $$2; sub(/^\\/, "", name); copies[name] = 1; count++ } \
	END { for (word in words) { total++; for (i = 0; i < 3; i++) if (!((word ".g_copy[" i "].u_copy") in copies)) { \
		print "tmr: " word " has lost copy " i; failed = 1 } } \
		printf "tmr: %d words, %d copy instances\n", total, count; exit failed }

# these only warn, so they fail the target here: an SDC line that synthesis cannot apply
# (SDC-002), a port without delays (SDC-006) and a far-missed path that relaxes the clock (FLOW-042)
synth:
	@rm -rf $(BUILD)/synth && mkdir -p $(BUILD)/synth
	$(GATESYN) tools/synth.tcl $(SG13G2) $(PDK_ROOT)/ihp-sg13g2/libs.ref $(BUILD)/synth $(NPROC) 2>&1 | tee $(BUILD)/synth/synth.log
	@! grep -E 'SDC-002|SDC-006|FLOW-042' $(BUILD)/synth/synth.log
	@awk -f <(echo '$(TMR_CHECK)') $(BUILD)/synth/registers.tsv $(BUILD)/synth/crs_top.v
	@cat $(BUILD)/synth/results.rpt $(BUILD)/synth/wns.rpt $(BUILD)/synth/tns.rpt

pnr: synth
	@rm -rf $(BUILD)/pnr && mkdir -p $(BUILD)/pnr
	$(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr \
		OPENROAD_EXE=$(LAYPNR) SYNTH_NETLIST_FILES=$(CURDIR)/$(BUILD)/synth/crs_top.v \
		NUM_CORES=$(NPROC) $(PNR_TARGET)
	python3 syn/check_pnr.py $(BUILD)/pnr

# a test of dv/tests.list in the event-driven simulator, for the formal properties and runs from X
poppy-test:
	@test -n "$(TEST)" || { echo "poppy-test: give TEST=<name of dv/tests.list>"; exit 1; }
	@line=$$(grep -E "^[[:space:]]*$(TEST)[[:space:]]" dv/tests.list | sed 's/#.*//') ; \
	test -n "$$line" || { echo "poppy-test: $(TEST) is not in dv/tests.list"; exit 1; } ; \
	set -- $$line ; dir=$$2 top=$$3 seed=$$4 ; shift 4 ; \
	mkdir -p $(BUILD)/event-sim ; \
	$(POPPY) sim -f $$dir/files.f --top $$top --seed $$seed +seed=$$seed "$$@" 2>&1 \
		| tee $(BUILD)/event-sim/$(TEST).log ; \
	grep -q "^RESULT $$top PASS checks=[1-9]" $(BUILD)/event-sim/$(TEST).log

# the formal properties again as concurrent assertions, under random stimulus with upsets
formal-sim:
	@mkdir -p $(BUILD)/event-sim
	$(POPPY) sim -f dv/formal/sva.f --top tb_formal_sva --seed 1 +seed=1 2>&1 \
		| tee $(BUILD)/event-sim/formal_sva.log
	@grep -q '^RESULT tb_formal_sva PASS checks=[1-9]' $(BUILD)/event-sim/formal_sva.log
