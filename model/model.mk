# Murphi model checks

BUILD ?= build/model
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
MODEL_NAMES := abx_ring_msgs abx_ring_pipe

.PHONY: model
model:
	@command -v rumur >/dev/null 2>&1 || \
	  { echo "model: rumur not found, install the Debian package rumur"; exit 1; }
	@mkdir -p $(BUILD)
	@failed=0; \
	for name in $(MODEL_NAMES); do \
	  echo "model: generating $$name"; \
	  rumur --quiet --colour off --deadlock-detection stuttering \
	    --threads $(MODEL_THREADS) --output $(BUILD)/$$name.c \
	    model/$$name.m || { failed=1; continue; }; \
	  echo "model: compiling $$name"; \
	  cc -O2 -mcx16 -o $(BUILD)/$$name $(BUILD)/$$name.c -lpthread || \
	    { failed=1; continue; }; \
	  echo "model: checking $$name (limit $(MODEL_TIMEOUT) s)"; \
	  timeout $(MODEL_TIMEOUT) $(BUILD)/$$name > $(BUILD)/$$name.log 2>&1; \
	  rc=$$?; \
	  grep -E '^[[:space:]]*cover ' $(BUILD)/$$name.log; \
	  count=$$(grep -E '^[[:space:]]*[0-9]+ states, ' $(BUILD)/$$name.log | tail -1 | sed 's/^[[:space:]]*//'); \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $(BUILD)/$$name.log; then \
	    echo "model: $$name PASS, $$count"; \
	  else \
	    if [ $$rc -eq 124 ]; then echo "model: $$name timed out"; fi; \
	    grep -A 2 -E 'error trace for|violated|not hit' $(BUILD)/$$name.log | head -8; \
	    echo "model: $$name FAIL (exit $$rc), $$count, see $(BUILD)/$$name.log"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
