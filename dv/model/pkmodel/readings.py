# =============================================================================
# readings.py : choices between readings of the specification
# =============================================================================
# Each constant selects one reading of a case that the interface
# specification once left open. The input error table now settles the first
# three, and those values are the specification's. The block model reads them
# here only, and the tests still run the other reading to show that the case
# files depend on it.

# -----------------------------------------------------------------------------
# LONG on the final sweep of a group
# -----------------------------------------------------------------------------
# The group is complete and queued at its L-th sample, so the dropped run-on
# beats come too late for its own descriptor. CNT_LENGTH and IRQ LENGTH count
# the run-on in every reading.
#   "next"  LONG is held and ORed into the next group that starts, like OVERRUN
#   "drop"  no summary carries LONG
LONG_ON_FINAL_SWEEP = "next"

# -----------------------------------------------------------------------------
# Header without a trigger that also finds no free bank
# -----------------------------------------------------------------------------
#   "count"   CNT_PROTO and IRQ PROTO as for any header without a trigger,
#             and the NO_TRIG flag is lost with the dropped sweep
#   "silent"  only the overrun is counted
NO_TRIG_ON_OVERRUN = "count"

# -----------------------------------------------------------------------------
# A group that took a held flag (OVERRUN, or LONG under "next") is discarded
# -----------------------------------------------------------------------------
#   "pass"  the held flags pass to the next group that starts, as the commit
#           tag does
#   "lose"  the flags go with the discarded group
HELD_FLAGS_ON_DISCARD = "lose"

# -----------------------------------------------------------------------------
# Samples after the L-th sample of a dropped sweep, up to its tlast
# -----------------------------------------------------------------------------
# A dropped sweep (overrun, or ENABLE clear at its first header) still ends at
# its L-th sample, at tlast or at a header. The input error table names no
# length error for a dropped sweep, and its length rows flag a group that the
# dropped sweep does not have, so the beats after it have no open sweep.
#   "proto"   each beat up to the tlast is a sample with no open sweep and
#             counts in CNT_PROTO while ENABLE is set
#   "length"  the beats are a run past L, counted once in CNT_LENGTH when
#             the run ends, with LONG passed to the next group that starts
RUN_ON_AFTER_DROP = "proto"
