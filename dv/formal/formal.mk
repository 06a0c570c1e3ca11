# Equivalence proofs, outside CI

EQY ?= eqy

# FIFO shapes that take the RAM branch, from the common-library tests (the bridge builds use none)
M27_SHAPES ?= 600x16 72x64 160x32

.PHONY: prove-m27

prove-m27:
	@mkdir -p $(BUILD)/formal/m27
	$(PYTHON) scripts/mutants.py apply M27 $(BUILD)/formal/m27/mcb_fifo.v
	@set -e; for shape in $(M27_SHAPES); do \
	  width=$${shape%x*}; depth=$${shape#*x}; \
	  echo "prove-m27: WIDTH $$width DEPTH $$depth"; \
	  sed -e "s|@ROOT@|$(CURDIR)|g" -e "s|@MUTANT@|$(CURDIR)/$(BUILD)/formal/m27/mcb_fifo.v|" \
	    -e "s|@WIDTH@|$$width|" -e "s|@DEPTH@|$$depth|" dv/formal/m27_fifo.eqy > $(BUILD)/formal/m27/$$shape.eqy; \
	  $(EQY) -f $(BUILD)/formal/m27/$$shape.eqy -d $(BUILD)/formal/m27/$$shape --force > $(BUILD)/formal/m27/$$shape.log 2>&1 \
	    || { tail -n 20 $(BUILD)/formal/m27/$$shape.log; echo "prove-m27: $$shape FAILED"; exit 1; }; \
	  grep -q "Successfully proved designs equivalent" $(BUILD)/formal/m27/$$shape.log \
	    || { tail -n 20 $(BUILD)/formal/m27/$$shape.log; echo "prove-m27: $$shape not proved"; exit 1; }; \
	  echo "prove-m27: $$shape proved equivalent"; \
	done
