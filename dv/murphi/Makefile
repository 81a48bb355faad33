# Ordered release models

BUILD ?= ../../build/murphi
MODELS := ticket ticket_modes release
TIME_LIMIT ?= 300
CC ?= cc
CFLAGS := -O2 -mcx16
RUMUR_FLAGS := --colour off --deadlock-detection stuttering --set-capacity 268435456

.PHONY: all rumur clean $(MODELS)

all: $(MODELS)

# Install the model checker when it is missing
rumur:
	@if ! command -v rumur >/dev/null 2>&1; then \
	  echo "model: rumur not found, installing it"; \
	  apt-get update && apt-get install -y rumur; \
	fi
	@command -v rumur >/dev/null 2>&1 || { echo "model: rumur is not available"; exit 1; }

$(BUILD):
	mkdir -p $@

# Derive the mode-write configuration of the ticket model
# Engines never die here because nothing would skip their tickets.
$(BUILD)/ticket_modes.m: ticket.m | $(BUILD)
	@echo "model ticket_modes: two engines, mode writes, no timeouts"
	sed -e 's/^  ENGINES: .*/  ENGINES: 2;/' -e 's/^  CHANNEL: .*/  CHANNEL: 2;/' \
	    -e 's/^  TIMEOUTS: .*/  TIMEOUTS: 0;/' $< > $@

# Generate and compile each verifier
$(BUILD)/%.c: %.m | rumur $(BUILD)
	@echo "model $*: generating the verifier"
	rumur $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/ticket_modes.c: $(BUILD)/ticket_modes.m | rumur
	@echo "model ticket_modes: generating the verifier"
	rumur $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	@echo "model $*: compiling"
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# Run a verifier and fail on any error, deadlock or time-out
$(MODELS): %: $(BUILD)/%
	@echo "model $@: checking, limit $(TIME_LIMIT) s"
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -a -A2 "State Space Explored" $(BUILD)/$@.log | grep -a "states" | sed "s/^[[:space:]]*/model $@: /"; \
	if [ $$status -eq 124 ]; then \
	  echo "model $@: FAIL, no result within $(TIME_LIMIT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -a -q "No error found" $(BUILD)/$@.log; then \
	  grep -a -v "states explored in" $(BUILD)/$@.log | head -60; \
	  echo "model $@: FAIL, see $(BUILD)/$@.log"; exit 1; \
	fi; \
	echo "model $@: pass in $$seconds s"

clean:
	rm -f $(addprefix $(BUILD)/,$(MODELS) $(MODELS:=.c) $(MODELS:=.log) ticket_modes.m)
