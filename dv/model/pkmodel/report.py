# =============================================================================
# report.py : report FIFO, summary queue and merge rule
# =============================================================================
from collections import deque

from . import regs


class ReportQueues:
    """Record queues of the report port, driven by push and pop calls."""

    def __init__(self, fifo_depth=16, summary_depth=4):
        self.fifo_depth = fifo_depth
        self.summary_depth = summary_depth
        self.detections = deque()
        self.summaries = deque()
        self.dropped = {}
        self.lost_total = 0
        self.drop_total = 0

    def push_detection(self, record):
        """Queue one detection record; return False when it is dropped."""
        if len(self.detections) >= self.fifo_depth:
            seq = record["seq"]
            self.dropped[seq] = self.dropped.get(seq, 0) + 1
            self.drop_total += 1
            return False
        self.detections.append(dict(record, type="D"))
        return True

    def push_summary(self, record):
        """Queue the summary of a sweep, merging it when the queue is full."""
        record = dict(record, type="U")
        dropped = self.dropped.pop(record["seq"], 0)
        record["dropped"] = min(dropped, 0xFFFF)
        record.setdefault("lost", 0)
        if dropped:
            record["flags"] |= regs.FLAG_OVERFLOW
        if len(self.summaries) < self.summary_depth:
            self.summaries.append(record)
            return True
        newest = self.summaries[-1]
        newest["flags"] |= record["flags"] | regs.FLAG_MERGED
        newest["lost"] = min(newest["lost"] + 1 + record["lost"], 255)
        self.lost_total += 1
        return False

    def pop(self):
        """Next record the port sends, or None when nothing is waiting."""
        if self.summaries:
            head = self.summaries[0]
            if not any(d["seq"] == head["seq"] for d in self.detections):
                return self.summaries.popleft()
        if self.detections:
            return self.detections.popleft()
        return None
