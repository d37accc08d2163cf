# Murphi models of command ordering, of the /D map cache pipeline and of
# the /C segment write-back.
# "make" checks every model and fails on any error or deadlock.
# "make counterexamples" checks the variants without the adopted rules
# and fails unless each one reports its error.

RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
BUILD := build
RUMUR_FLAGS := --deadlock-detection stuck

MODELS := ordering mapcache mapc_writeback

# variant name, model, constant set to false
VARIANTS := ordering_early:ordering:ERASE_WAITS_FOR_GC_PROGRAM \
            mapcache_nohold:mapcache:HOLD_SECOND_WRITEBACK \
            mapcache_nonewest:mapcache:NEWEST_COPY \
            mapcache_keepwrites:mapcache:FILL_DROPS_BUFFERED_WRITES \
            mapcache_release:mapcache:CAPTURE_UNTIL_REPLAYED \
            writeback_reload:mapc_writeback:RELOAD_WAITS_FOR_DIRECTORY \
            writeback_clean:mapc_writeback:KEEP_DIRTY_AFTER_COPY \
            writeback_two:mapc_writeback:ONE_WRITEBACK_PER_PAGE \
            writeback_early:mapc_writeback:DIRECTORY_AT_PASS \
            writeback_nofence:mapc_writeback:FENCE_BEFORE_ERASE

# the error each variant must report
EXPECT_ordering_early := a flushed write has a programmed copy on NAND
EXPECT_mapcache_nohold := L holds its latest entries
EXPECT_mapcache_nonewest := operation saw an entry out of arrival order
EXPECT_mapcache_keepwrites := operation saw an entry out of arrival order
EXPECT_mapcache_release := operation saw an entry out of arrival order
EXPECT_writeback_reload := a cached segment holds its latest entry
EXPECT_writeback_clean := a clean or uncached segment is current
EXPECT_writeback_two := a clean or uncached segment is current
EXPECT_writeback_early := read of a translation page that is not programmed
EXPECT_writeback_nofence := read of a translation page that is not programmed

.PHONY: all check counterexamples clean
.SECONDARY:
all: check

check: $(MODELS:%=$(BUILD)/%.pass)

counterexamples: $(foreach v,$(VARIANTS),$(BUILD)/$(word 1,$(subst :, ,$(v))).fail)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

# variants run on one thread, so the trace printed is a shortest one
define variant
$(BUILD)/$(1).m: $(2).m | $(BUILD)
	sed 's/^\(  $(3):\) true;/\1 false;/' $$< > $$@
	grep -q '^  $(3): false;' $$@
$(BUILD)/$(1).c: $(BUILD)/$(1).m
	$(RUMUR) $(RUMUR_FLAGS) --threads 1 --output $$@ $$<
endef
$(foreach v,$(VARIANTS),$(eval $(call variant,$(word 1,$(subst :, ,$(v))),$(word 2,$(subst :, ,$(v))),$(word 3,$(subst :, ,$(v))))))

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD)/%.pass: $(BUILD)/%.bin
	./$< > $(BUILD)/$*.log 2>&1 || { tail -40 $(BUILD)/$*.log; exit 1; }
	grep -q 'No error found' $(BUILD)/$*.log
	grep -A3 'State Space Explored' $(BUILD)/$*.log | tail -1
	touch $@

$(BUILD)/%.fail: $(BUILD)/%.bin
	if ./$< > $(BUILD)/$*.log 2>&1; then echo "$*: expected an error, none found"; exit 1; fi
	grep -A2 'error trace for the error' $(BUILD)/$*.log | tail -1 | grep -F '$(EXPECT_$*)'
	touch $@

clean:
	rm -rf $(BUILD)
