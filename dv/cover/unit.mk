.PHONY: cover cover-return-arms

# coverage of the unit and top-level tests, outside CI because it takes hours on two jobs
cover:
	$(PYTHON) dv/cover/run_cover.py --out $(BUILD)/cover --jobs $(if $(filter-out 1 2,$(JOBS)),2,$(JOBS))

# the recovery of returning arms against a module whose calls are known
cover-return-arms:
	$(PYTHON) dv/cover/check_return_arms.py --out $(BUILD)/cover-arms
