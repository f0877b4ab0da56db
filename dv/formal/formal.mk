FORMAL_JOBS += arm vote seq

# Each job runs its prove and cover tasks. A failed, undecided or missing
# result leaves sby with a non-zero code and fails the target.
formal-%: dv/formal/%.sby FORCE
	@rm -rf build/formal/$*_prove build/formal/$*_cover
	@mkdir -p build/formal
	cd build/formal && sby -f --prefix $* ../../dv/formal/$*.sby

formal-jobs: $(addprefix formal-,$(FORMAL_JOBS))
