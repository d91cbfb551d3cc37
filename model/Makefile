# Protocol models: generate each checker, compile and run it

BUILD   ?= ../build/model
RUMUR   ?= rumur
CC      ?= gcc
CFLAGS  ?= -O2 -mcx16
THREADS ?= 2
MODELS  := frb_slice_msg frb_slice_pipe frb_reduce_slot frb_reduce_accum

.PHONY: all clean rumur-check $(MODELS)

all: $(MODELS)

# Stop at once when the model checker is missing
rumur-check:
	@command -v $(RUMUR) > /dev/null 2>&1 || { \
	  echo "model: FAILED, $(RUMUR) not found (install the Debian package rumur)"; exit 1; }

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | rumur-check $(BUILD)
	$(RUMUR) --threads $(THREADS) --deadlock-detection stuck $< --output $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# Run a checker and fail unless it reports no error
$(MODELS): %: rumur-check $(BUILD)/%
	@echo "model $@: checking with $(THREADS) threads"
	@start=$$(date +%s); \
	  $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; status=$$?; \
	  echo "model $@: ran $$(( $$(date +%s) - start )) s"; \
	  grep -A2 "State Space Explored" $(BUILD)/$@.log | tail -1; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$@.log; then \
	    grep -v "states explored" $(BUILD)/$@.log | grep -E -A12 "error trace for|property .* violated" ; \
	    echo "model $@: FAILED (see $(BUILD)/$@.log)"; exit 1; \
	  fi; \
	  echo "model $@: passed"

clean:
	rm -rf $(BUILD)
