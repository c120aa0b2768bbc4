# equivalence of a surviving mutant with the unit it was applied to
EQY ?= eqy
EQY_DIR := $(BUILD)/mutants/eqy
EQY_IDS := $(basename $(notdir $(wildcard dv/mutants/eqy/*.eqy)))
MITER_IDS := $(basename $(notdir $(wildcard dv/mutants/eqy/*.sby)))
MUTANTS_EQY := $(addprefix mutant-eqy-,$(EQY_IDS) $(MITER_IDS))

.PHONY: mutants-eqy $(MUTANTS_EQY)
mutants-eqy: $(MUTANTS_EQY)

# gold is rtl/ as it stands, gate the same files with the row applied
$(addprefix mutant-eqy-,$(EQY_IDS)): mutant-eqy-%: dv/mutants/eqy/%.eqy dv/mutants/mutants.tsv
	rm -rf $(EQY_DIR)/$*
	mkdir -p $(EQY_DIR)/$*/gold $(EQY_DIR)/$*/gate
	cp -r $(RTL_INC) $(EQY_DIR)/$*/include
	cp rtl/*.v $(EQY_DIR)/$*/gold/
	cp rtl/*.v $(EQY_DIR)/$*/gate/
	file=$$(awk -F'\t' '$$1 == "$*" {print $$3}' dv/mutants/mutants.tsv); \
	  $(PYTHON) dv/mutants/eqy/apply.py $* dv/mutants/mutants.tsv $$file $(EQY_DIR)/$*/gate/$$(basename $$file)
	cd $(EQY_DIR)/$* && $(EQY) -j $(JOBS) -d work $(abspath $<) >eqy.log 2>&1; \
	  tail -n 3 eqy.log; test -f work/PASS

# miter of both copies from reset, proved by sby. The mutated module is renamed, so
# both copies elaborate in one design.
$(addprefix mutant-eqy-,$(MITER_IDS)): mutant-eqy-%: dv/mutants/eqy/%.sby dv/mutants/mutants.tsv
	rm -rf $(EQY_DIR)/$*
	mkdir -p $(EQY_DIR)/$*/gold $(EQY_DIR)/$*/gate
	cp -r $(RTL_INC) $(EQY_DIR)/$*/include
	cp rtl/*.v $(EQY_DIR)/$*/gold/
	file=$$(awk -F'\t' '$$1 == "$*" {print $$3}' dv/mutants/mutants.tsv); \
	  module=$$(basename $$file .v); \
	  $(PYTHON) dv/mutants/eqy/apply.py $* dv/mutants/mutants.tsv $$file $(EQY_DIR)/$*/gate/$$module.v && \
	  sed -i "s/^module $$module\b/module $${module}_mutant/" $(EQY_DIR)/$*/gate/$$module.v
	cp $< $(EQY_DIR)/$*/$*.sby
	ln -s $(abspath dv) $(EQY_DIR)/$*/dv
	cd $(EQY_DIR)/$* && $(SBY) -f -j $(JOBS) -d work $*.sby >sby.log 2>&1; \
	  tail -n 3 sby.log; test -f work/PASS
