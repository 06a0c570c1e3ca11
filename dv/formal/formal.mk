# Equivalence proofs, outside CI

EQY ?= eqy

# FIFO shapes that take the RAM branch, from the common-library tests (the bridge builds use none)
M27_SHAPES ?= 72x64 160x32 600x16

.PHONY: prove-m27

# Prove M27 equivalent at every shape, and check that M19 in the same branch is refuted
prove-m27:
	@set -e; mkdir -p $(BUILD)/formal; \
	for run in M27:72x64:proved M27:160x32:proved M27:600x16:proved M19:72x64:refuted; do \
	  row=$${run%%:*}; shape=$${run#*:}; shape=$${shape%:*}; expect=$${run##*:}; \
	  case " $(M27_SHAPES) " in *" $$shape "*) ;; *) continue ;; esac; \
	  work=$(BUILD)/formal/$$row-$$shape; rm -rf $$work; mkdir -p $$work; \
	  $(PYTHON) scripts/mutants.py apply $$row $$work/mcb_fifo.v; \
	  sed -e "s|@ROOT@|$(CURDIR)|g" -e "s|@MUTANT@|$(CURDIR)/$$work/mcb_fifo.v|" \
	    -e "s|@WIDTH@|$${shape%x*}|" -e "s|@DEPTH@|$${shape#*x}|" dv/formal/m27_fifo.eqy > $$work/fifo.eqy; \
	  echo "prove-m27: $$row at WIDTH x DEPTH $$shape, expected $$expect"; \
	  $(EQY) -f $$work/fifo.eqy -d $$work/eqy > $$work/eqy.log 2>&1 || true; \
	  if grep -q "Successfully proved designs equivalent" $$work/eqy.log; then result=proved; \
	  elif grep -q "partitions not equivalent" $$work/eqy.log; then result=refuted; else result=undecided; fi; \
	  echo "prove-m27: $$row $$shape $$result, log $$work/eqy.log"; \
	  [ $$result = $$expect ] || { tail -n 20 $$work/eqy.log; exit 1; }; \
	done
