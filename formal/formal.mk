# SymbiYosys proofs at reduced sizes
FORMAL_DIR   := formal
FORMAL_BUILD := build/formal
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla

# harness:task, printed in this order
FORMAL_RUNS  := tags:prove tags:cache tags:cover tags:fill tags:fillcache tags:fillcover \
                rows:order rows:values rows:release rows:cover \
                out:prove out:cover \
                modadd:prove8 modadd:prove16 modadd:cover \
                modsub:prove8 modsub:prove16 modsub:cover \
                bursts:prove bursts:cover \
                queue:prove queue:prove2 queue:cover \
                seq:barrier seq:cover \
                ntt_regs:jobs ntt_regs:records ntt_regs:cover

# What each run checks, for its line
what_tags_prove    := tags read, returned and consumed once, bounded wait
what_tags_cache    := the same with the witness cache
what_tags_cover    := tag harness reachability
what_tags_fill     := tags with pending fills: wait, wake, release, value
what_tags_fillcache := the same with the witness cache
what_tags_fillcover := fill harness reachability
what_rows_order    := rows leave once, in order, within the job
what_rows_values   := sums and outputs below the modulus
what_rows_release  := a row leaves only with every product in
what_rows_cover    := row harness reachability
what_out_prove     := streams send rows once, in order, bounded wait
what_out_cover     := output harness reachability
what_modadd_prove8  := modular adder sum reduced, Width 8
what_modadd_prove16 := modular adder sum reduced, Width 16
what_modadd_cover   := modular adder reachability
what_modsub_prove8  := modular subtractor difference reduced, Width 8
what_modsub_prove16 := modular subtractor difference reduced, Width 16
what_modsub_cover   := modular subtractor reachability
what_bursts_prove   := NTT bursts cover each segment once, in order
what_bursts_cover   := NTT burst harness reachability
what_queue_prove    := NTT queue in order, once, after release, Depth 5
what_queue_prove2   := the same at Depth 2
what_queue_cover    := NTT queue harness reachability
what_seq_barrier    := NTT pass p + 1 reads a vector after its pass p acks
what_seq_cover      := NTT pass barrier reachability
what_ntt_regs_jobs    := NTT jobs start once, in push order, push refusal
what_ntt_regs_records := NTT records pop once, in order, never lost, causes
what_ntt_regs_cover   := NTT register queue reachability

FORMAL_LINES := $(foreach run,$(FORMAL_RUNS),$(FORMAL_BUILD)/$(subst :,_,$(run)).line)

.PHONY: formal formal-tools formal-force

# A run passes only when sby writes PASS to its status file. A failed or
# undecided proof, a missing status file or a missing tool fails the target,
# after every run has printed its line.
formal: formal-tools
	@rm -f $(FORMAL_LINES)
	@$(MAKE) --no-print-directory -j $(JOBS) $(FORMAL_LINES)
	@cat $(FORMAL_LINES)
	@! grep -qv ' PASS ' $(FORMAL_LINES)

formal-tools:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "formal: $$tool not found"; exit 1; }; \
	done

# One run: sby into its own folder, then one line with the property group,
# engine, depth, result and wall time. A task name has no underscore, and a
# harness name may have one.
$(FORMAL_BUILD)/%.line: formal-force
	@mkdir -p $(FORMAL_BUILD)
	@name=$$(echo $* | sed 's/_[^_]*$$//'); task=$$(echo $* | sed 's/.*_//'); \
	sby_file=$(FORMAL_DIR)/ksv_fv_$$name.sby; dir=$(FORMAL_BUILD)/$*; \
	rm -rf $$dir; start=$$(date +%s); \
	( cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f -d ../$$dir ksv_fv_$$name.sby $$task ) \
	  > $(FORMAL_BUILD)/$*.out 2>&1 || true; \
	secs=$$(( $$(date +%s) - start )); \
	status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null || true); \
	[ -n "$$status" ] || status=NOSTATUS; \
	engine=$$(sed -n "/^\[engines\]/,/^\[/{s/^$$task: //p;/^[a-z]/{/:/!p}}" $$sby_file | head -1); \
	mode=$$(sed -n "s/^$$task: mode //p" $$sby_file); \
	depth=$$(sed -n "s/^$$task: depth //p" $$sby_file); \
	case "$$mode:$$engine" in \
	  prove:abc*) bound="unbounded" ;; \
	  prove:*)    bound="unbounded, k=$$depth" ;; \
	  cover:*)    bound="cover to $$depth" ;; \
	  *)          bound="depth $$depth" ;; \
	esac; \
	printf 'formal %-16s %-52s %-16s %-18s %s %4ss\n' "$$name:$$task" "$(what_$*)" "$$engine" \
	  "$$bound" "$$status" "$$secs" > $@

formal-force:
