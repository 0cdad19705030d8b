BUILD := ../../build/model
RUMUR := rumur --threads 2 --deadlock-detection stuck

.PHONY: all faults sync reset lowpower lowpower_faults lowpower_withdraw

all: faults sync reset lowpower lowpower_faults lowpower_withdraw

# One lost or corrupted word, one loss of sync, one reset: each alone, in five minutes.
faults: $(BUILD)/link_faults
	$(BUILD)/link_faults

sync: $(BUILD)/link_sync
	$(BUILD)/link_sync

reset: $(BUILD)/link_reset
	$(BUILD)/link_reset

$(BUILD)/link_faults.m: link.m
	mkdir -p $(BUILD)
	sed -e 's/^  MAX_SYNC:   [0-9]*;/  MAX_SYNC:   0;/' link.m > $@

$(BUILD)/link_sync.m: link.m
	mkdir -p $(BUILD)
	sed -e 's/^  MAX_FAULTS: [0-9]*;/  MAX_FAULTS: 0;/' link.m > $@

$(BUILD)/link_reset.m: link.m
	mkdir -p $(BUILD)
	sed -e 's/^  MAX_FAULTS: [0-9]*;/  MAX_FAULTS: 0;/' \
	    -e 's/^  MAX_SYNC:   [0-9]*;/  MAX_SYNC:   0;/' \
	    -e 's/^  MAX_RESETS: [0-9]*;/  MAX_RESETS: 1;/' link.m > $@

# Low-power handshake without faults, then with one bad or lost word and one data word per end,
# then with one bad or lost word, demand during the handshake and no data.
lowpower: $(BUILD)/lowpower
	$(BUILD)/lowpower

lowpower_faults: $(BUILD)/lowpower_faults
	$(BUILD)/lowpower_faults

lowpower_withdraw: $(BUILD)/lowpower_withdraw
	$(BUILD)/lowpower_withdraw

$(BUILD)/lowpower.m: lowpower.m
	mkdir -p $(BUILD)
	sed -e 's/^  MAX_FAULTS: [0-9]*;/  MAX_FAULTS: 0;/' lowpower.m > $@

$(BUILD)/lowpower_faults.m: lowpower.m
	mkdir -p $(BUILD)
	sed -e 's/^  DATA_MAX:   [0-9]*;/  DATA_MAX:   1;/' \
	    -e 's/^  WITHDRAW:   [a-z]*;/  WITHDRAW:   false;/' lowpower.m > $@

$(BUILD)/lowpower_withdraw.m: lowpower.m
	mkdir -p $(BUILD)
	sed -e 's/^  DATA_MAX:   [0-9]*;/  DATA_MAX:   0;/' lowpower.m > $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	cc -O2 -mcx16 -o $@ $< -lpthread
