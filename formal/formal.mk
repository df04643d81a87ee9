# SymbiYosys proofs, one formal/<name>.sby each. A proof passes only when sby
# reports PASS within FORMAL_TIMEOUT seconds. A bmc run is reported with the
# depth its .sby states, a prove run as a full proof.

SBY ?= sby
FORMAL_TIMEOUT ?= 420
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))

# Reduced time widths for the merge and the matcher. The .sby files name
# them under build/, which is rewritten to the chosen build folder.
FORMAL_DEFS := $(FORMAL_DIR)/include/nbk_defs_merge.vh $(FORMAL_DIR)/include/nbk_defs_matcher.vh

$(FORMAL_DIR)/include/nbk_defs_merge.vh: rtl/include/nbk_defs.vh
	@mkdir -p $(dir $@)
	@sed -e 's/\(NBK_TIME_W = \)32;/\110;/' -e 's/\(NBK_H_W = \)16;/\14;/' $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq 2 || { echo "formal: FAILED, $@ not derived"; exit 1; }

$(FORMAL_DIR)/include/nbk_defs_matcher.vh: rtl/include/nbk_defs.vh
	@mkdir -p $(dir $@)
	@sed -e 's/\(NBK_TIME_W = \)32;/\118;/' -e 's/\(NBK_L_W = \)14;/\13;/' \
	  -e 's/\(NBK_PRE_W = \)13;/\13;/' -e 's/\(NBK_POST_W = \)16;/\14;/' \
	  -e 's/\(NBK_G_CYCLES = \)256;/\12;/' $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq 5 || { echo "formal: FAILED, $@ not derived"; exit 1; }

.PHONY: formal
formal: $(FORMAL_DEFS)
	@if [ -z "$(FORMAL_PROOFS)" ]; then echo "formal: FAILED, no formal/*.sby"; exit 1; fi
	@command -v $(SBY) > /dev/null || { echo "formal: FAILED, $(SBY) not found"; exit 1; }
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  sby_file=formal/$$proof.sby; \
	  mode=$$(sed -n 's/^mode *//p' $$sby_file | head -n 1); \
	  depth=$$(sed -n 's/^depth *//p' $$sby_file | head -n 1); \
	  engine=$$(sed -n '/^\[engines\]/{n;p;}' $$sby_file); \
	  case $$mode in \
	    bmc) scope="bounded to depth $$depth" ;; \
	    prove) scope="full proof" ;; \
	    *) scope="mode $$mode" ;; \
	  esac; \
	  sed 's|build/formal/include/|$(FORMAL_DIR)/include/|' $$sby_file > $(FORMAL_DIR)/$$proof.sby; \
	  start=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$$proof $(FORMAL_DIR)/$$proof.sby \
	    > $(FORMAL_DIR)/$$proof.log 2>&1; \
	  code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_DIR)/$$proof.log | tail -n 1); \
	  if [ $$code -eq 124 ]; then result=TIMEOUT; fi; \
	  if [ "$$mode" != bmc ] && [ "$$mode" != prove ]; then result="$$result, unknown mode"; fi; \
	  if [ $$code -eq 0 ] && [ "$$result" = PASS ]; then \
	    echo "formal: $$proof passed, $$scope ($$engine, $${seconds} s)"; \
	  else \
	    echo "formal: $$proof FAILED, $${result:-ERROR}, $$scope ($$engine, $${seconds} s), see $(FORMAL_DIR)/$$proof.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# Planted faults from formal/faults.txt, one a line as name|proof|file|old
# text|new text. Each is applied to a copy under $(FORMAL_DIR)/faults and run
# against its proof, which must fail. An engine that reports the failure
# counts even when sby then cannot write the abc trace.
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
	  start=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir/run $$dir/$$proof.sby > $$dir/run.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$dir/run.log | tail -n 1); \
	  if grep -q 'summary: engine_[0-9]* (.*) returned FAIL' $$dir/run.log; then result=FAIL; fi; \
	  if [ "$$result" = FAIL ]; then echo "formal-faults: $$name caught by $$proof ($${seconds} s)"; \
	  else echo "formal-faults: $$name NOT caught by $$proof ($${result:-no result}, $${seconds} s)"; status=1; fi; \
	done < formal/faults.txt; \
	exit $$status
