MODEL_OUT := $(OUT)/model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -std=c11 -O2 -mcx16
MODEL_TIMEOUT ?= 300
MODELS := slice_msgs slice_pipe

.PHONY: model $(addprefix model-,$(MODELS))
.SECONDARY: $(MODELS:%=$(MODEL_OUT)/%.c)

model: $(addprefix model-,$(MODELS))

$(MODEL_OUT)/%.c: model/%.m
	@mkdir -p $(MODEL_OUT)
	$(RUMUR) --quiet --deadlock-detection off --output $@ $<

$(MODEL_OUT)/%: $(MODEL_OUT)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A verifier that times out or reports an error fails the target.
$(addprefix model-,$(MODELS)): model-%: $(MODEL_OUT)/%
	@status=0; timeout $(MODEL_TIMEOUT) $< > $(MODEL_OUT)/$*.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^[[:space:]]*No error found' $(MODEL_OUT)/$*.log; then \
	  echo "PASS model $*: $$(grep -m1 'states,' $(MODEL_OUT)/$*.log | sed 's/^[[:space:]]*//')"; \
	elif [ $$status -eq 124 ]; then \
	  echo "FAIL model $*: no result within $(MODEL_TIMEOUT) s"; exit 1; \
	else \
	  grep -v 'states explored' $(MODEL_OUT)/$*.log | tail -40; \
	  echo "FAIL model $*: see $(MODEL_OUT)/$*.log"; exit 1; \
	fi
