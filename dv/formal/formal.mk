FORMAL_JOBS += arm vote seq

arm_TASKS  := prove cover
vote_TASKS := prove cover
seq_TASKS  := prove cover cover_loss

# Every task is a target of its own, so that the jobs can run at once. The tasks
# of one job run one after the other, because sby keeps one status database per
# job folder and two tasks starting together with -f have failed on it.
# sby exits non-zero on a failed, undecided or unreached result. A task also
# counts only when its own log ends in a pass, so a task that did not run or
# left no log fails the target.
define formal_rules
formal-$(1): $(addprefix formal-$(1).,$($(1)_TASKS))
	@test -n "$($(1)_TASKS)" || { echo "formal-$(1): no tasks listed" >&2; exit 1; }

$(addprefix formal-$(1).,$($(1)_TASKS)): formal-$(1).%: dv/formal/$(1).sby FORCE
	@rm -rf build/formal/$(1)_$$*
	@mkdir -p build/formal
	cd build/formal && sby -f --prefix $(1) ../../dv/formal/$(1).sby $$*
	@grep -q "DONE (PASS" build/formal/$(1)_$$*/logfile.txt 2>/dev/null || \
	  { echo "formal-$(1): task $$* left no passing log" >&2; exit 1; }

$(if $(word 2,$($(1)_TASKS)),formal-$(1).$(word 2,$($(1)_TASKS)): | formal-$(1).$(word 1,$($(1)_TASKS)))
$(if $(word 3,$($(1)_TASKS)),formal-$(1).$(word 3,$($(1)_TASKS)): | formal-$(1).$(word 2,$($(1)_TASKS)))
endef
$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rules,$(job))))

formal-jobs: $(addprefix formal-,$(FORMAL_JOBS))

# The loss0 task of seq documents a known weakness by a cover trace, so it
# stays out of make formal. It passes when the trace is found.
formal-seq-loss0: dv/formal/seq.sby FORCE
	@rm -rf build/formal/seq_loss0
	@mkdir -p build/formal
	cd build/formal && sby -f --prefix seq ../../dv/formal/seq.sby loss0
	@grep -q "DONE (PASS" build/formal/seq_loss0/logfile.txt 2>/dev/null || \
	  { echo "formal-seq-loss0: task loss0 left no passing log" >&2; exit 1; }
