# Murphi models of the shootdown ring, the fill and shootdown pipeline and the
# persist-ordering controller

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS_MODEL ?= -O2 -mcx16
THREADS ?= 0

# Ring configurations set constants of ring.m
RING_CONFIGS := ring_reset ring_traffic ring_fair ring_hold

ring_reset_SET := RESET_LIMIT=2 PUSH_LIMIT=2 OTHER_PUSH_LIMIT=2 FAR_PUSH_LIMIT=0 FENCE_ENABLE=false TIMEOUT_ENABLE=true HOLD_ENABLE=false CHECK_WAITS=false
ring_traffic_SET := NODE_COUNT=2 LIVE_LIMIT=3 ENDLESS=true RESET_LIMIT=0 FENCE_ENABLE=true TIMEOUT_ENABLE=false HOLD_ENABLE=false CHECK_WAITS=true
ring_fair_SET := NODE_COUNT=3 LIVE_LIMIT=1 ENDLESS=true RESET_LIMIT=0 FENCE_ENABLE=false TIMEOUT_ENABLE=false HOLD_ENABLE=false CHECK_WAITS=true
ring_hold_SET := RESET_LIMIT=1 PUSH_LIMIT=0 OTHER_PUSH_LIMIT=1 FAR_PUSH_LIMIT=1 FENCE_ENABLE=true NODE0_FENCES=false TIMEOUT_ENABLE=true HOLD_ENABLE=true CHECK_WAITS=true

# Persist-ordering controller configurations set constants of persist_messages.m
PERSIST_MSG_CONFIGS := persist_msg_order persist_msg_hold persist_msg_lost persist_msg_drain

persist_msg_order_SET := TIMEOUT_ENABLE=false MALFORMED_LIMIT=0
persist_msg_hold_SET := RESUME_ENABLE=false LOSS_LIMIT=1
persist_msg_lost_SET := LOSS_LIMIT=1 ERROR_LIMIT=0 TRACKER_COUNT=3 MALFORMED_LIMIT=0 BARRIER_LIMIT=1 DRAIN_LIMIT=0 SERIAL_MAX=1
persist_msg_drain_SET := ENDLESS=true CHECK_SERIAL=false SERIAL_MAX=0 WRITE_LIMIT=2

MODELS := $(RING_CONFIGS) pipeline $(PERSIST_MSG_CONFIGS) persist_pipeline

.PHONY: all model clean $(addprefix run-,$(MODELS)) run-persist_messages
.SECONDARY:
all: model

model: $(addprefix run-,$(MODELS))

$(BUILD):
	mkdir -p $@

$(BUILD)/%.m: ring.m Makefile | $(BUILD)
	sed $(foreach a,$($*_SET),-e 's/^\(  $(word 1,$(subst =, ,$(a))):\) *[^;]*;/\1 $(word 2,$(subst =, ,$(a)));/') $< > $@.tmp
	for a in $($*_SET); do \
	  grep -q "^  $${a%%=*}: $${a#*=};" $@.tmp || { echo "$*: $$a not applied"; exit 1; }; \
	done
	mv $@.tmp $@

$(BUILD)/pipeline.m: pipeline.m | $(BUILD)
	cp $< $@

$(BUILD)/persist_msg_%.m: persist_messages.m Makefile | $(BUILD)
	sed $(foreach a,$($(basename $(@F))_SET),-e 's/^\(  $(word 1,$(subst =, ,$(a))):\) *[^;]*;/\1 $(word 2,$(subst =, ,$(a)));/') $< > $@.tmp
	for a in $($(basename $(@F))_SET); do \
	  grep -q "^  $${a%%=*}: $${a#*=};" $@.tmp || { echo "$(basename $(@F)): $$a not applied"; exit 1; }; \
	done
	mv $@.tmp $@

$(BUILD)/persist_pipeline.m: persist_pipeline.m | $(BUILD)
	cp $< $@

run-persist_messages: $(addprefix run-,$(PERSIST_MSG_CONFIGS))

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --deadlock-detection stuck --threads $(THREADS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS_MODEL) -o $@ $< -lpthread

# A run passes only if the checker exits zero and says so in its own words
$(addprefix run-,$(MODELS)): run-%: $(BUILD)/%.bin
	@start=$$(date +%s); \
	$(abspath $<) > $(BUILD)/$*.log 2>&1; status=$$?; \
	echo "$*: $$(grep -A2 'State Space Explored' $(BUILD)/$*.log | tail -n 1 | sed 's/^[[:space:]]*//'), $$(( $$(date +%s) - start )) s wall"; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	  echo "$*: FAILED (see $(BUILD)/$*.log)"; exit 1; fi

clean:
	rm -rf $(BUILD)
