# Protocol models: page lifecycle messages and the bt/alloc/hz pipeline

BUILD ?= build
CFLAGS = -O2 -mcx16 -std=gnu11
RUMUR_FLAGS = --deadlock-detection stuck
MODELS = lifecycle pipeline reconfig
TIME_LIMIT = 300

.PHONY: all run planted clean

all: run planted

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	rumur $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

run: $(addprefix $(BUILD)/,$(MODELS))
	@for m in $(MODELS); do \
	  echo "model: $$m"; \
	  timeout $(TIME_LIMIT) $(BUILD)/$$m > $(BUILD)/$$m.log 2>&1; rc=$$?; \
	  grep -E "states, .* rules fired" $(BUILD)/$$m.log; \
	  if [ $$rc -ne 0 ] || ! grep -q "No error found" $(BUILD)/$$m.log; then \
	    echo "model: $$m FAILED (exit $$rc), see $(BUILD)/$$m.log"; exit 1; fi; \
	  echo "model: $$m passed"; \
	done

planted:
	python3 planted.py $(BUILD)

clean:
	rm -rf $(BUILD)
