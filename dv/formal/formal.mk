FORMAL_JOBS += arm vote seq

arm_TASKS  := prove cover
vote_TASKS := prove cover
seq_TASKS  := prove cover

# sby exits non-zero on a failed, undecided or unreached result. A task also
# counts only when its own log ends in a pass, so a task that did not run or
# left no log fails the target.
formal-%: dv/formal/%.sby FORCE
	@test -n "$($*_TASKS)" || { echo "formal-$*: no tasks listed" >&2; exit 1; }
	@rm -rf $(addprefix build/formal/$*_,$($*_TASKS))
	@mkdir -p build/formal
	cd build/formal && sby -f --sequential --prefix $* ../../dv/formal/$*.sby $($*_TASKS)
	@for task in $($*_TASKS); do \
	  grep -q "DONE (PASS" build/formal/$*_$$task/logfile.txt 2>/dev/null || \
	    { echo "formal-$*: task $$task left no passing log" >&2; exit 1; }; \
	done

formal-jobs: $(addprefix formal-,$(FORMAL_JOBS))
