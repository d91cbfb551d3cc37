# Protocol models: generate each checker, compile and run it

BUILD   ?= ../build/model
RUMUR   ?= rumur
CC      ?= gcc
CFLAGS  ?= -O2 -mcx16
THREADS ?= 4
MODELS  := frb_slice_msg frb_slice_pipe

.PHONY: all clean $(MODELS)

all: $(MODELS)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --threads $(THREADS) --deadlock-detection stuck $< --output $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# Run a checker and fail unless it reports no error
$(MODELS): %: $(BUILD)/%
	@echo "model $@: checking"
	@$(BUILD)/$@ > $(BUILD)/$@.log 2>&1; status=$$?; \
	  grep -A2 "State Space Explored" $(BUILD)/$@.log | tail -1; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$@.log; then \
	    grep -v "states explored" $(BUILD)/$@.log | grep -A12 "error trace for" ; \
	    echo "model $@: FAILED (see $(BUILD)/$@.log)"; exit 1; \
	  fi; \
	  echo "model $@: passed"

clean:
	rm -rf $(BUILD)
