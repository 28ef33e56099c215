# SymbiYosys proofs at reduced sizes
FORMAL_DIR   := formal
FORMAL_BUILD := build/formal
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2

# harness:task, in the order they run
FORMAL_RUNS  := tags:bmc tags:cover \
                rows:bmc rows:cover \
                modadd:prove8 modadd:prove16 modadd:cover

.PHONY: formal

# A run passes only when sby writes PASS. An undecided proof or a missing
# tool fails the target, after every run has printed its line.
formal:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "formal: $$tool not found"; exit 1; }; \
	done
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; \
	for run in $(FORMAL_RUNS); do \
	  name=$${run%%:*}; task=$${run##*:}; dir=../$(FORMAL_BUILD)/$${name}_$${task}; \
	  ( cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f -d $$dir ksv_fv_$$name.sby $$task ) \
	    > $(FORMAL_BUILD)/$${name}_$${task}.out 2>&1 || true; \
	  status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$${name}_$${task}/status 2>/dev/null || echo ERROR); \
	  engine=$$(sed -n "/^\[engines\]/,/^\[/s/^$$task: //p" $(FORMAL_DIR)/ksv_fv_$$name.sby); \
	  depth=$$(sed -n "s/^$$task: depth //p" $(FORMAL_DIR)/ksv_fv_$$name.sby); \
	  mode=$$(sed -n "s/^$$task: mode //p" $(FORMAL_DIR)/ksv_fv_$$name.sby); \
	  case "$$mode:$$engine" in \
	    prove:abc*) depth=unbounded ;; \
	    prove:*) depth="unbounded, k-induction to $$depth" ;; \
	    *) depth="depth $$depth" ;; \
	  esac; \
	  secs=$$(sed -n 's/.*summary: Elapsed clock time .*(\([0-9]*\)).*/\1/p' $(FORMAL_BUILD)/$${name}_$${task}.out | head -1); \
	  printf 'formal %-14s %-7s %-6s %-14s %-32s %ss\n' $$name $$task $$status "$$engine" "($$depth)" "$$secs"; \
	  [ "$$status" = PASS ] || failed=1; \
	done; \
	exit $$failed
