COMPAT_CASES := dv/tests/cases/compat10.hex

.PHONY: compat10-model compat10-cases

# 100,000 release 1.0 jobs through the current model and the model of release
# 1.0, several minutes, so outside the test target
compat10-model: $(BUILD)/model/libejmodel.so
	$(PYTHON) dv/scen/compat.py model --lib $< --seed 10 --groups 6250 --workers $(JOBS) \
	  --out $(BUILD)/compat10

# rewrites the case file of test-top-compat10 from the model of release 1.0,
# which is taken from the git history
compat10-cases:
	$(PYTHON) dv/scen/compat.py cases --seed 10 --groups 6 --out $(COMPAT_CASES)
