# Equivalence proofs, outside CI

EQY ?= eqy

# FIFO shapes that take the RAM branch, from the common-library tests (the bridge builds use none)
M27_SHAPES ?= 72x64 160x32 600x16
M27_LIMIT ?= 14400

.PHONY: prove-m27

# Prove M27 equivalent at every shape, after checking that M19 in the same branch is refuted
prove-m27:
	@set -e; mkdir -p $(BUILD)/formal; \
	for run in M19:72x64:refuted:600 $(foreach shape,$(M27_SHAPES),M27:$(shape):proved:$(M27_LIMIT)); do \
	  row=$${run%%:*}; rest=$${run#*:}; shape=$${rest%%:*}; rest=$${rest#*:}; expect=$${rest%%:*}; limit=$${rest#*:}; \
	  work=$(BUILD)/formal/$$row-$$shape; rm -rf $$work; mkdir -p $$work; \
	  $(PYTHON) scripts/mutants.py apply $$row $$work/mcb_fifo.v; \
	  sed -e "s|@ROOT@|$(CURDIR)|g" -e "s|@MUTANT@|$(CURDIR)/$$work/mcb_fifo.v|" \
	    -e "s|@WIDTH@|$${shape%x*}|" -e "s|@DEPTH@|$${shape#*x}|" dv/formal/m27_fifo.eqy > $$work/fifo.eqy; \
	  echo "prove-m27: $$row at WIDTH x DEPTH $$shape, expected $$expect within $$limit s"; \
	  timeout $$limit $(EQY) -f $$work/fifo.eqy -d $$work/eqy > $$work/eqy.log 2>&1 || true; \
	  if grep -q "partitions not equivalent" $$work/eqy.log; then result=refuted; \
	  elif grep -q "Successfully proved designs equivalent" $$work/eqy.log; then result=proved; else result=undecided; fi; \
	  echo "prove-m27: $$row $$shape $$result, log $$work/eqy.log"; \
	  [ $$result = $$expect ] || { tail -n 20 $$work/eqy.log; exit 1; }; \
	done
