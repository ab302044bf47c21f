FORMAL_BUILD := $(BUILD)/formal
FORMAL_PATHS = sed 's|^rtl/|$(abspath $(RTL_DIR))/|; s|^dv/|$(abspath dv)/|'

.PHONY: formal formal-repack formal-fsy formal-cpe

# each proof fails on anything but a pass, an undecided induction included
formal: formal-repack formal-fsy formal-cpe

formal-repack:
	@mkdir -p $(FORMAL_BUILD)
	$(FORMAL_PATHS) dv/tr/repack.sby > $(FORMAL_BUILD)/repack.sby
	cd $(FORMAL_BUILD) && TMPDIR=/tmp sby -f repack.sby

formal-fsy:
	@mkdir -p $(FORMAL_BUILD)
	$(FORMAL_PATHS) dv/formal/fsy_fly.sby > $(FORMAL_BUILD)/fsy_fly.sby
	cd $(FORMAL_BUILD) && TMPDIR=/tmp sby -f fsy_fly.sby

formal-cpe:
	@mkdir -p $(FORMAL_BUILD)
	$(FORMAL_PATHS) dv/formal/cpe_unwrap.sby > $(FORMAL_BUILD)/cpe_unwrap.sby
	cd $(FORMAL_BUILD) && TMPDIR=/tmp sby -f cpe_unwrap.sby
