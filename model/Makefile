BUILD := build
TIMEOUT := 300
RUMURFLAGS := --threads 2
CFLAGS := -O2 -mcx16

# CONFIGURATIONS

# The message model runs at four sizes, each a few constants away from the
# defaults in awl_msgs.m (two readers and one writer).
MSGS_WRITES := -e 's/^\(  RD_ENTRIES:\) 2;/\1 1;/' -e 's/^\(  WR_ENTRIES:\) 1;/\1 2;/'
MSGS_FOUR := -e 's/^\(  WR_ENTRIES:\) 1;/\1 2;/' -e 's/^\(  LINES:\) 3;/\1 2;/' \
             -e 's/^\(  WAYS:\) 2;/\1 1;/'
MSGS_ERRORS := -e 's/^\(  LINES:\) 3;/\1 2;/' -e 's/^\(  WAYS:\) 2;/\1 1;/' \
               -e 's/^\(  READ_ERRORS:\) false;/\1 true;/' -e 's/^\(  CLEANS:\) false;/\1 true;/'

# The set rule as awl_ingress builds it, holding every read and full-line
# write of the set, runs at the two sizes with one way.
HOLD := -e 's/^\(  HOLD_MAY_ALLOC:\) false;/\1 true;/'

# The pipeline model runs with two entries in full, with no-allocate reads,
# and with three entries to a bounded depth, where its liveness check is
# left out.
PIPE_NOALLOC := -e 's/^\(  NOALLOC_READS:\) false;/\1 true;/' \
                -e 's/^\(  REPLACEMENT:\) true;/\1 false;/'
PIPE_THREE := -e 's/^\(  ENTRIES:\) 2;/\1 3;/' -e '/^-- PROGRESS/,$$d'
PIPE_THREE_DEPTH := 21

clear = -e 's/^\(  FIX_$(1):\) true;/\1 false;/'

# With one reservation per pool, two readers and two writers on three lines
# and one way find a request that loses its replays to younger ones while the
# reservation is held by an entry asleep for another reason. To keep the
# search within the time limit, data ages, the liveness pass and the second
# allowed loss are left out, and the verifier runs three threads.
MSGS_OVERTAKE := -e 's/^\(  WR_ENTRIES:\) 1;/\1 2;/' -e 's/^\(  WAYS:\) 2;/\1 1;/' \
                 -e 's/^\(  SINGLE_RESERVATION:\) false;/\1 true;/' \
                 -e 's/^\(  TRACK_DATA:\) true;/\1 false;/' \
                 -e 's/^\(  LOSS_MAX:\) 2;/\1 1;/' -e '/^-- PROGRESS/,$$d'

CHECKS := awl_msgs awl_msgs_writes awl_msgs_errors awl_msgs_four awl_msgs_errors_hold \
          awl_msgs_four_hold awl_pipe awl_pipe_noalloc awl_pipe_three

# Each rule under test, cleared at the size that shows its counterexample.
COUNTEREXAMPLES := cex_class_order cex_late_forward cex_reserve cex_line_order \
                   cex_set_order cex_wake_from_issue cex_reserve_counts_p4 cex_window \
                   cex_window_depth cex_single_reservation

# The error that each counterexample must end in. Any other error fails the
# target, because a range or type error would otherwise pass for the finding.
LOSES_REPLAY := a sleeping request loses its replay without bound
STALE_ROW := the decision stage sees a stale row
EXPECT_cex_class_order := requests of one class to one line commit out of arrival order
EXPECT_cex_late_forward := forwards keep a drained write-back entry alive
EXPECT_cex_reserve := $(LOSES_REPLAY)
EXPECT_cex_line_order := $(LOSES_REPLAY)
EXPECT_cex_set_order := $(LOSES_REPLAY)
EXPECT_cex_wake_from_issue := deadlock
EXPECT_cex_reserve_counts_p4 := an operation that changes the tag state finds no tracker
EXPECT_cex_window := $(STALE_ROW)
EXPECT_cex_window_depth := $(STALE_ROW)
EXPECT_cex_single_reservation := $(LOSES_REPLAY)

.PHONY: all counterexamples rumur clean
.SECONDARY:

all: $(CHECKS:%=$(BUILD)/%.pass)

counterexamples: $(COUNTEREXAMPLES:%=$(BUILD)/%.fail)

rumur:
	@command -v rumur > /dev/null || { apt-get update && apt-get install -y rumur; }

$(BUILD):
	mkdir -p $@

# MODEL VARIANTS

$(BUILD)/awl_msgs.m: awl_msgs.m | $(BUILD)
	cp $< $@
$(BUILD)/awl_msgs_writes.m: awl_msgs.m | $(BUILD)
	sed $(MSGS_WRITES) $< > $@
$(BUILD)/awl_msgs_errors.m: awl_msgs.m | $(BUILD)
	sed $(MSGS_ERRORS) $< > $@
$(BUILD)/awl_msgs_four.m: awl_msgs.m | $(BUILD)
	sed $(MSGS_FOUR) $< > $@
$(BUILD)/awl_msgs_errors_hold.m: awl_msgs.m | $(BUILD)
	sed $(MSGS_ERRORS) $(HOLD) $< > $@
$(BUILD)/awl_msgs_four_hold.m: awl_msgs.m | $(BUILD)
	sed $(MSGS_FOUR) $(HOLD) $< > $@
$(BUILD)/awl_pipe.m: awl_pipe.m | $(BUILD)
	cp $< $@
$(BUILD)/awl_pipe_noalloc.m: awl_pipe.m | $(BUILD)
	sed $(PIPE_NOALLOC) $< > $@
$(BUILD)/awl_pipe_three.m: awl_pipe.m | $(BUILD)
	sed $(PIPE_THREE) $< > $@
$(BUILD)/awl_pipe_three.c: RUMURFLAGS += --bound $(PIPE_THREE_DEPTH)

$(BUILD)/cex_class_order.m: awl_msgs.m | $(BUILD)
	sed $(MSGS_WRITES) $(call clear,CLASS_ORDER) $< > $@
$(BUILD)/cex_late_forward.m: awl_msgs.m | $(BUILD)
	sed $(call clear,NO_LATE_FORWARD) $< > $@
$(BUILD)/cex_reserve.m: awl_msgs.m | $(BUILD)
	sed $(call clear,RESERVE) $< > $@
$(BUILD)/cex_line_order.m: awl_msgs.m | $(BUILD)
	sed $(call clear,LINE_ORDER) $< > $@
$(BUILD)/cex_set_order.m: awl_msgs.m | $(BUILD)
	sed $(MSGS_ERRORS) $(call clear,SET_ORDER) $< > $@
$(BUILD)/cex_wake_from_issue.m: awl_pipe.m | $(BUILD)
	sed $(call clear,WAKE_FROM_ISSUE) $< > $@
$(BUILD)/cex_reserve_counts_p4.m: awl_pipe.m | $(BUILD)
	sed $(PIPE_NOALLOC) $(call clear,RESERVE_COUNTS_P4) $< > $@
$(BUILD)/cex_window.m: awl_pipe.m | $(BUILD)
	sed $(PIPE_THREE) $(call clear,READ_SEES_BUFFER) $< > $@
$(BUILD)/cex_window_depth.m: awl_pipe.m | $(BUILD)
	sed -e 's/^\(  WINDOW:\) 3;/\1 2;/' $< > $@
$(BUILD)/cex_single_reservation.m: awl_msgs.m | $(BUILD)
	sed $(MSGS_OVERTAKE) $< > $@
$(BUILD)/cex_single_reservation.c: RUMURFLAGS := --threads 3

# VERIFIERS

$(BUILD)/%.c: $(BUILD)/%.m | rumur
	rumur $(RUMURFLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	cc $(CFLAGS) -o $@ $< -lpthread

# A model passes when its verifier finishes within the time limit and finds
# no error. A time-out, a crash or an error fails the target.
$(BUILD)/%.pass: $(BUILD)/%.bin
	@echo "run $*"
	@timeout $(TIMEOUT) ./$< > $(BUILD)/$*.log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	    grep -v -e 'states explored' -e 'liveness constraints' $(BUILD)/$*.log | tail -n 60; \
	    echo "FAIL $* (exit $$status)"; exit 1; \
	  fi
	@grep -E '^\s+[0-9]+ states,' $(BUILD)/$*.log
	@touch $@

# A counterexample run passes when the verifier reports the expected error.
$(BUILD)/%.fail: $(BUILD)/%.bin
	@echo "run $*, expecting an error"
	@timeout $(TIMEOUT) ./$< > $(BUILD)/$*.log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 1 ] || ! grep -q 'error(s) found' $(BUILD)/$*.log; then \
	    tail -n 20 $(BUILD)/$*.log; \
	    echo "FAIL $* found no counterexample (exit $$status)"; exit 1; \
	  fi; \
	  if [ -z '$(EXPECT_$*)' ] || ! grep -qF '$(EXPECT_$*)' $(BUILD)/$*.log; then \
	    grep -m1 -A2 'error trace for the error' $(BUILD)/$*.log; \
	    echo "FAIL $* found another error than '$(EXPECT_$*)'"; exit 1; \
	  fi
	@grep -m1 -A2 -e 'error trace for the error' -e 'violated' $(BUILD)/$*.log | grep -v '^$$' | tail -n 1
	@touch $@

clean:
	rm -rf $(BUILD)
