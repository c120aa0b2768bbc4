# mutants whose unit tests pass run in CI; each target passes when the test catches its mutant
MUTANT_IDS := $(shell awk -F'\t' 'NR > 1 && $$9 == "active" {print $$1}' dv/mutants/mutants.tsv 2>/dev/null)
MUTANTS += $(addprefix mutant-,$(MUTANT_IDS))

.PHONY: mutants-draw
mutants-draw:
	$(PYTHON) dv/mutants/draw.py

mutant-%:
	BUILD=$(abspath $(BUILD)) dv/mutants/run.sh $*
include dv/mutants/eqy.mk
