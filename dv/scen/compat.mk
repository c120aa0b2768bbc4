COMPAT_CASES := dv/tests/cases/compat10.hex
COMPAT12_CASES := dv/tests/cases/compat12.hex

# 6250 groups are 100,000 jobs
COMPAT_GROUPS ?= 6250

.PHONY: compat10-model compat10-cases compat11-model compat12-model compat12-cases

# release 1.0 jobs through the current model and the model of release 1.0,
# several minutes, so outside the test target
compat10-model: $(BUILD)/model/libejmodel.so
	$(PYTHON) dv/scen/compat.py model --release 1.0 --lib $< --seed 10 --groups $(COMPAT_GROUPS) \
	  --workers $(JOBS) --out $(BUILD)/compat10

# rewrites the case file of test-top-compat10 from the model of release 1.0,
# which is taken from the git history
compat10-cases:
	$(PYTHON) dv/scen/compat.py cases --release 1.0 --seed 10 --groups 6 --out $(COMPAT_CASES)

# release 1.1 jobs, 1-D with up to eight snapshots, through the model of
# release 1.1 and the current model under a drawn Y_ARM. There is no case file.
compat11-model: $(BUILD)/model/libejmodel.so
	$(PYTHON) dv/scen/compat.py model --release 1.1 --lib $< --seed 11 --groups $(COMPAT_GROUPS) \
	  --workers $(JOBS) --out $(BUILD)/compat11

# the same for release 1.2, with 1-D and 2-D jobs
compat12-model: $(BUILD)/model/libejmodel.so
	$(PYTHON) dv/scen/compat.py model --release 1.2 --lib $< --seed 12 --groups $(COMPAT_GROUPS) \
	  --workers $(JOBS) --out $(BUILD)/compat12

compat12-cases:
	$(PYTHON) dv/scen/compat.py cases --release 1.2 --seed 12 --out $(COMPAT12_CASES)
