# SymbiYosys proofs, one formal/<name>.sby each. Every .sby has a proof task
# (mode prove or bmc) and a cover task, and may have more bmc tasks, and a
# faults task that only formal-faults runs. A task passes only when sby
# reports PASS within FORMAL_TIMEOUT seconds. A prove run is reported as a
# full proof, a bmc run with the depth its .sby states. A cover task fails
# when any cover statement is not reached within its depth. Two runs go at
# a time. CI runs the proofs beside the tests, where a run takes up to three
# times as long as on an idle machine. The bounded router_once_delta proof
# took 543 s of processor time and 871 s of wall clock there on eight cores,
# so each task is allowed 40 minutes, which leaves room on two cores.

SBY ?= sby
FORMAL_TIMEOUT ?= 2400
FORMAL_JOBS ?= 2
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
formal_tasks = $(filter-out faults,$(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p;}' formal/$(1).sby))

# Reduced sizes. The .sby files name them under build/, which is rewritten
# to the chosen build folder.
FORMAL_DEFS := $(FORMAL_DIR)/include/nbk_defs_merge.vh $(FORMAL_DIR)/include/nbk_defs_matcher.vh \
  $(FORMAL_DIR)/include/nbk_defs_router.vh

$(FORMAL_DIR)/include/nbk_defs_merge.vh: rtl/include/nbk_defs.vh
	@mkdir -p $(dir $@)
	@sed -e 's/\(NBK_TIME_W = \)32;/\18;/' -e 's/\(NBK_H_W = \)16;/\13;/' $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq 2 || { echo "formal: FAILED, $@ not derived"; exit 1; }

$(FORMAL_DIR)/include/nbk_defs_matcher.vh: rtl/include/nbk_defs.vh
	@mkdir -p $(dir $@)
	@sed -e 's/\(NBK_TIME_W = \)32;/\18;/' -e 's/\(NBK_L_W = \)14;/\13;/' \
	  -e 's/\(NBK_PRE_W = \)13;/\13;/' -e 's/\(NBK_POST_W = \)16;/\14;/' \
	  -e 's/\(NBK_G_CYCLES = \)256;/\12;/' -e 's/\(NBK_TRIG_ID_W = \)7;/\16;/' \
	  -e 's/\(NBK_TRIG_DUP_WINDOW = \)64;/\132;/' -e 's/\(NBK_REC_SPAN_HI = \)26;/\115;/' \
	  -e 's/\(NBK_RUN_SPAN_W = \)17;/\16;/' $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq 9 || { echo "formal: FAILED, $@ not derived"; exit 1; }

$(FORMAL_DIR)/include/nbk_defs_router.vh: rtl/include/nbk_defs.vh
	@mkdir -p $(dir $@)
	@sed -e 's/\(NBK_DATA_FIFO_PACKETS = \)8;/\14;/' -e 's/\(NBK_XOFF_LEVEL = \)6;/\12;/' \
	  -e 's/\(NBK_XON_LEVEL = \)4;/\11;/' $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq 3 || { echo "formal: FAILED, $@ not derived"; exit 1; }

# One task of one proof: name, then task. Prints one result line and
# leaves a file .failed beside the log when the run did not pass.
define formal_run
  proof=$(1); task=$(2); sby_file=formal/$$proof.sby; run=$(FORMAL_DIR)/$$proof-$$task; \
  rm -f $$run.failed; \
  option() { sed -n "s/^$$task: *$$1 *//p; s/^$$1 *//p" $$sby_file | head -n 1; }; \
  mode=$$(option mode); depth=$$(option depth); \
  engine=$$(sed -n '/^\[engines\]/,/^\[/{s/^'"$$task"': *//p;}' $$sby_file | head -n 1); \
  if ! grep -qx "$$task" <(sed -n '/^\[tasks\]/,/^\[/p' $$sby_file); then \
    echo "formal: $$proof FAILED, no $$task task in $$sby_file"; touch $$run.failed; exit 0; \
  fi; \
  sed 's|build/formal/include/|$(FORMAL_DIR)/include/|' $$sby_file > $$run.sby; \
  start=$$(date +%s); \
  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$run $$run.sby $$task > $$run.log 2>&1; \
  code=$$?; \
  seconds=$$(( $$(date +%s) - start )); \
  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$run.log | tail -n 1); \
  if [ $$code -eq 124 ]; then result=TIMEOUT; fi; \
  case $$task/$$mode in \
    proof/prove) scope="full proof" ;; \
    */bmc) scope="bounded to depth $$depth" ;; \
    cover/cover) total=$$(sed -n 's/.*calling BMC on \([0-9]*\) properties.*/\1/p' $$run.log | head -n 1); \
      reached=$$(cat $$run/PASS $$run/FAIL 2>/dev/null | grep -c 'cover trace:'); \
      scope="$$reached of $${total:-?} covers reached within depth $$depth" ;; \
    *) scope="mode $$mode"; result="$$result, wrong mode for $$task" ;; \
  esac; \
  if [ $$task = cover ] && [ "$$reached" != "$$total" ]; then result="$$result, covers unreached"; fi; \
  if [ $$code -eq 0 ] && [ "$$result" = PASS ]; then \
    echo "formal: $$proof $$task passed, $$scope ($$engine, $${seconds} s)"; \
  else \
    echo "formal: $$proof $$task FAILED, $${result:-ERROR}, $$scope ($$engine, $${seconds} s), see $$run.log"; \
    touch $$run.failed; \
  fi
endef

# The proof tasks, the longest runs, start first
FORMAL_ALL_RUNS := $(foreach proof,$(FORMAL_PROOFS),$(foreach task,$(call formal_tasks,$(proof)),$(proof)-$(task)))
FORMAL_RUNS := $(filter %-proof,$(FORMAL_ALL_RUNS)) $(filter-out %-proof,$(FORMAL_ALL_RUNS))

.PHONY: formal
formal: $(FORMAL_DEFS)
	@if [ -z "$(FORMAL_PROOFS)" ]; then echo "formal: FAILED, no formal/*.sby"; exit 1; fi
	@command -v $(SBY) > /dev/null || { echo "formal: FAILED, $(SBY) not found"; exit 1; }
	@rm -f $(FORMAL_DIR)/*.failed $(FORMAL_DIR)/*.log
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  for task in proof cover; do \
	    case " $(FORMAL_RUNS) " in *" $$proof-$$task "*) ;; \
	      *) echo "formal: $$proof FAILED, no $$task task in formal/$$proof.sby"; status=1 ;; esac; \
	  done; \
	done; \
	exit $$status
	@printf '%s\n' $(FORMAL_RUNS) | \
	  xargs -P $(FORMAL_JOBS) -I{} $(MAKE) --no-print-directory -s formal-run FORMAL_RUN={}
	@status=0; \
	for run in $(FORMAL_RUNS); do \
	  if [ ! -f $(FORMAL_DIR)/$$run.log ] || [ -f $(FORMAL_DIR)/$$run.failed ]; then status=1; fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "formal: FAILED"; fi; \
	exit $$status

.PHONY: formal-run
formal-run:
	@$(call formal_run,$(patsubst %-$(lastword $(subst -, ,$(FORMAL_RUN))),%,$(FORMAL_RUN)),$(lastword $(subst -, ,$(FORMAL_RUN))))

# Planted faults from formal/faults.txt, one a line as name|proof|file|old
# text|new text. These are deliberate test bugs. Each is applied to a copy
# under $(FORMAL_DIR)/faults and run against its proof, which must fail with
# a counterexample. A proof by induction runs its faults task instead, a bmc
# of the same properties, because a failed induction step is no
# counterexample. An engine that reports the failure counts even when sby
# then cannot write the abc trace, but a failed induction step does not.
.PHONY: formal-faults
formal-faults: $(FORMAL_DEFS)
	@status=0; \
	while IFS='|' read -r name proof file old new; do \
	  case "$$name" in ''|'#'*) continue ;; esac; \
	  dir=$(FORMAL_DIR)/faults/$$name; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  copy=$$dir/$$(basename $$file); \
	  OLD="$$old" NEW="$$new" perl -pe 's/\Q$$ENV{OLD}\E/$$ENV{NEW}/' $$file > $$copy; \
	  if cmp -s $$file $$copy; then echo "formal-faults: $$name FAILED, text not found in $$file"; status=1; continue; fi; \
	  sed -e "s|^$$file\$$|$$(basename $$file) $$copy|" -e 's|build/formal/include/|$(FORMAL_DIR)/include/|' \
	    formal/$$proof.sby > $$dir/$$proof.sby; \
	  task=proof; \
	  if sed -n '/^\[tasks\]/,/^\[/p' formal/$$proof.sby | grep -qx faults; then task=faults; fi; \
	  start=$$(date +%s); \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir/run $$dir/$$proof.sby $$task > $$dir/run.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$dir/run.log | tail -n 1); \
	  if grep -Eq 'summary: engine_[0-9]+ \(.*\) returned FAIL( for basecase)?$$' $$dir/run.log; then result=FAIL; fi; \
	  if [ "$$result" = FAIL ]; then echo "formal-faults: $$name caught by $$proof $$task ($${seconds} s)"; \
	  else echo "formal-faults: $$name NOT caught by $$proof ($${result:-no result}, $${seconds} s)"; status=1; fi; \
	done < formal/faults.txt; \
	exit $$status
