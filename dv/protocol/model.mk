# Protocol model checks (rumur)

MODEL_DIR := $(BUILD)/model
MODEL_SRC := dv/protocol
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# Unpacked auxiliary state checks about a sixth faster and still fits in memory
MODEL_FLAGS ?= --pack-state off

# The trace printer in the generated C is compiled without optimization,
# because it is most of the code and runs only when a check fails. At -O2 the
# protocol model did not compile in twelve minutes.

# Each run: name, model, deadlock mode, constant overrides
MODEL_RUNS := \
  protocol_2s_shared:mcb_protocol:stuck: \
  protocol_2s_split:mcb_protocol:stuck:HOME_OF_ONE=1,ALL_REQUESTS=0 \
  protocol_3s:mcb_protocol:stuck:SOCKETS=3,FILTER_WAYS=2,REMOTE_ADDRS=1,LOCAL_ADDRS=1 \
  protocol_3s_backinv:mcb_protocol:stuck:SOCKETS=3,LAST_SOCKET_LINE=1,LOCAL_ADDRS=1,ALL_REQUESTS=0,LAST_SOCKET_UNIQUE=0 \
  pipeline_1r:mcb_pipeline:stuttering:REMOTES=1 \
  pipeline_2r:mcb_pipeline:stuttering:REMOTES=2,SNOOP_LINES=1

.PHONY: model

model:
	@set -e; mkdir -p $(MODEL_DIR); failed=0; \
	for run in $(MODEL_RUNS); do \
	  IFS=: read -r name model deadlock overrides <<< "$$run"; \
	  script=""; \
	  for pair in $${overrides//,/ }; do \
	    script="$$script;s/^  $${pair%%=*}: [0-9]*;/  $${pair%%=*}: $${pair##*=};/"; \
	  done; \
	  echo "model: $$name: generating ($$model $${overrides:-defaults})"; \
	  sed -e "$${script#;}" $(MODEL_SRC)/$$model.m > $(MODEL_DIR)/$$name.m; \
	  for pair in $${overrides//,/ }; do \
	    grep -q "^  $${pair%%=*}: $${pair##*=};" $(MODEL_DIR)/$$name.m || \
	      { echo "model: $$name: FAIL, constant $${pair%%=*} not found"; exit 1; }; \
	  done; \
	  $(RUMUR) --deadlock-detection $$deadlock --threads $(MODEL_THREADS) $(MODEL_FLAGS) \
	    --output $(MODEL_DIR)/$$name.c $(MODEL_DIR)/$$name.m; \
	  sed -i 's/^static void state_print(/static __attribute__((optimize("O0"))) void state_print(/' \
	    $(MODEL_DIR)/$$name.c; \
	  echo "model: $$name: compiling"; \
	  $(MODEL_CC) -O2 -mcx16 -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread; \
	  echo "model: $$name: checking (limit $(MODEL_TIMEOUT) s)"; \
	  start=$$(date +%s); status=0; \
	  timeout $(MODEL_TIMEOUT) stdbuf -oL $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1 || status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -E '^[[:space:]]+[0-9]+ states, ' $(MODEL_DIR)/$$name.log | tail -1 | sed 's/^[[:space:]]*//'); \
	  if [ $$status -eq 0 ] && grep -q 'No error found' $(MODEL_DIR)/$$name.log; then \
	    echo "model: $$name: PASS in $$seconds s, $$states"; \
	  elif [ $$status -eq 124 ]; then \
	    explored=$$(grep -oE '[0-9]+ states explored' $(MODEL_DIR)/$$name.log | tail -1); \
	    echo "model: $$name: FAIL, timed out after $(MODEL_TIMEOUT) s ($${explored:-no progress line})"; \
	    failed=1; \
	  else \
	    echo "model: $$name: FAIL (exit $$status), $$states"; \
	    grep -m 3 -E 'failed|deadlock|error' $(MODEL_DIR)/$$name.log | sed 's/^/  /'; \
	    failed=1; \
	  fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "model: FAIL (logs in $(MODEL_DIR))"; exit 1; fi; \
	echo "model: all runs passed"
