# =============================================================================
# readings.py : choices between readings of the specification
# =============================================================================
# Each constant selects one reading of a case that the interface
# specification leaves or once left open. The block model reads them here
# only, and the tests run both readings. The first three are now settled by
# the input error table, and their values are the specification's. The last
# two are still open.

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
# When a detected group's bank is free again
# -----------------------------------------------------------------------------
# Still open. The last bank reads of a sweep fall in the slot of cell L-1,
# whose decision follows them. A group that starts in between needs the bank
# of the sweep still being decided.
#   "read"  the bank is free by the end of the last slot
#   "open"  the bank is free at some time from one slot before the last read
#           to the last decision, so no case may start a group in between
BANK_FREE = "read"

# -----------------------------------------------------------------------------
# What the 16 records of the detection FIFO include
# -----------------------------------------------------------------------------
# Still open. It decides how many detection records a stalled sink drops.
#   "whole"  16 records in all, the one offered on the port included
#   "open"   an output stage may hold up to two more, so drop counts under a
#            stall are not predicted
RECORD_FIFO = "whole"
