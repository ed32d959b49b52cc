# Murphi models of the memory ordering protocol; run outside CI
BUILD ?= ../build/model
MODELS := lsu_messages lsu_pipeline lsu_prefetch
# 0 takes every hardware thread of the machine that builds the checker
THREADS ?= 0
RUMUR_FLAGS := --deadlock-detection stuck --threads $(THREADS)
CFLAGS := -O2 -mcx16

.PHONY: all clean $(MODELS)

all: $(MODELS)

$(MODELS): %: $(BUILD)/%
	$(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || { tail -40 $(BUILD)/$@.log; exit 1; }
	@grep -q "No error found" $(BUILD)/$@.log || { tail -40 $(BUILD)/$@.log; exit 1; }
	@grep -E "states, .* rules fired" $(BUILD)/$@.log

$(BUILD)/%: %.m | $(BUILD)
	rumur $(RUMUR_FLAGS) $< -o $@.c
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
