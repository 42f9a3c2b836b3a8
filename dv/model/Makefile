# Reference model self-test

BUILD ?= ../../build/model_test
CFLAGS = -O2 -std=c99 -Wall -Werror
SOURCES = $(wildcard *.c)

.PHONY: test
test: $(BUILD)/test_model
	$(BUILD)/test_model

$(BUILD)/test_model: $(SOURCES) $(wildcard *.h)
	mkdir -p $(BUILD)
	$(CC) $(CFLAGS) $(SOURCES) -o $@
