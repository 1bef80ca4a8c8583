FORMAL_TESTS += formal-throttle

# Bounded proofs of the throttle controller on a table of 4 entries against
# a reference that applies each slot in slot order to a plain array: the
# decisions, queueing, counter pulses, table writes, read responses,
# release-all readiness and the stream, and that every level change is
# queued or deferred. The first slot arrives in cycle 7 and is decided in
# cycle 14. The prove task runs 22 cycles with a command FIFO of 4, so that
# deferral and the head-of-line wait fall within the depth, stream times
# that vary in their low 16 bits above a free base and durations of up to
# 63 us. The wide task runs 18 cycles with the shipped FIFO of 16 and every
# bit of the times and durations free. The times and compare tasks prove the
# scaled sums and the compare trees by induction, and the cover task shows
# what the prove depth reaches. SymbiYosys runs from the repository root,
# where the file paths start.
THROTTLE_SBY_TASKS := prove wide times compare cover
THROTTLE_FORMAL := $(BUILD)/formal/throttle

.PHONY: formal-throttle $(addprefix formal-throttle-,$(THROTTLE_SBY_TASKS))
formal-throttle: $(addprefix formal-throttle-,$(THROTTLE_SBY_TASKS))

# the shared package with a command FIFO of 4, made afresh from the shipped one
$(THROTTLE_FORMAL)/vq_pkg.sv: rtl/pkg/vq_pkg.sv
	@mkdir -p $(@D)
	sed 's/THR_FIFO_DEPTH = 16;/THR_FIFO_DEPTH = 4;/' $< > $@
	@grep -q 'THR_FIFO_DEPTH = 4;' $@ || { echo "THR_FIFO_DEPTH not found in $<"; rm -f $@; exit 1; }

$(THROTTLE_FORMAL)/throttle.sby: dv/formal/throttle/throttle.sby
	@mkdir -p $(@D)
	sed 's#@SMALL_PKG@#$(THROTTLE_FORMAL)/vq_pkg.sv#' $< > $@

$(addprefix formal-throttle-,$(THROTTLE_SBY_TASKS)): formal-throttle-%: $(THROTTLE_FORMAL)/vq_pkg.sv \
  $(THROTTLE_FORMAL)/throttle.sby
	sby -f -d $(BUILD)/formal/throttle_$* $(THROTTLE_FORMAL)/throttle.sby $* > $(BUILD)/formal/throttle_$*.log 2>&1 \
	  || { tail -n 30 $(BUILD)/formal/throttle_$*.log; exit 1; }
	@grep -E 'DONE|summary: (reached|unreached)' $(BUILD)/formal/throttle_$*.log
