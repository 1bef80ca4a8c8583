import math

import numpy as np

PANES = 16


class ExactCounts:
    """Collects the sketch's events and pane boundaries from a model run.

    Hook it to a model with attach(). Every event records its key, pane and
    reported estimate. At every pane boundary the sketch's estimate of each key
    seen in the new window is recorded before the advancing event is counted.
    """

    def __init__(self, sketch_bits):
        self.width = 1 << sketch_bits
        self.keys = []
        self.panes = []
        self.estimates = []
        self.last_pane = {}
        self.restart_pane = None
        self.boundaries = []

    def attach(self, model):
        self.model = model
        model.on_sketch_event = self.event
        model.on_pane_advance = self.boundary
        model.on_sketch_restart = self.restart

    def event(self, key, pane, estimate):
        self.keys.append(key)
        self.panes.append(pane)
        self.estimates.append(estimate)
        self.last_pane[key] = pane

    def restart(self, pane):
        self.restart_pane = pane

    def boundary(self, old_pane, new_pane):
        if self.restart_pane is not None and new_pane - self.restart_pane < PANES - 1:
            return
        low = new_pane - (PANES - 1)
        keys = [key for key, pane in self.last_pane.items() if pane >= low]
        if not keys:
            return
        estimates = [self.model.sketch_estimate(key, new_pane) for key in keys]
        self.boundaries.append((len(self.keys), new_pane, keys, estimates, self.model.seeds_programmed()))

    def exact_at_events(self):
        """Exact windowed count of each event's key, the event included."""
        count = len(self.keys)
        if not count:
            return np.zeros(0, dtype=np.int64)
        keys = np.asarray(self.keys, dtype=np.int64)
        panes = np.asarray(self.panes, dtype=np.int64)
        positions = np.arange(count, dtype=np.int64)
        first = np.searchsorted(panes, panes - (PANES - 1), side="left")
        codes, order = self.key_codes(keys)
        stride = count + 1
        upper = np.searchsorted(codes, order * stride + positions, side="right")
        lower = np.searchsorted(codes, order * stride + first, side="left")
        return upper - lower

    def key_codes(self, keys):
        _, order = np.unique(keys, return_inverse=True)
        order = order.astype(np.int64)
        stride = len(keys) + 1
        codes = np.sort(order * stride + np.arange(len(keys), dtype=np.int64))
        self.key_order = dict(zip(keys.tolist(), order.tolist()))
        return codes, order

    def check(self):
        """Returns (list of problems, report lines)."""
        problems = []
        report = []
        exact = self.exact_at_events()
        estimates = np.asarray(self.estimates, dtype=np.int64)
        below = np.nonzero(estimates < exact)[0]
        for position in below[:20]:
            problems.append(f"sketch event {position}: key {self.keys[position]:08x} estimate "
                            f"{estimates[position]} below the exact count {exact[position]}")
        if len(below) > 20:
            problems.append(f"{len(below) - 20} more events with an estimate below the exact count")
        report.append(f"sketch events {len(exact)}, estimates below the exact count {len(below)}")

        pairs, within = 0, 0
        unseeded_pairs, unseeded_within = 0, 0
        if self.keys and self.boundaries:
            keys = np.asarray(self.keys, dtype=np.int64)
            panes = np.asarray(self.panes, dtype=np.int64)
            codes, _ = self.key_codes(keys)
            stride = len(keys) + 1
            for end, pane, boundary_keys, boundary_estimates, seeded in self.boundaries:
                start = int(np.searchsorted(panes[:end], pane - (PANES - 1), side="left"))
                total = end - start
                order = np.asarray([self.key_order[key] for key in boundary_keys], dtype=np.int64)
                counts = (np.searchsorted(codes, order * stride + end, side="left")
                          - np.searchsorted(codes, order * stride + start, side="left"))
                estimated = np.asarray(boundary_estimates, dtype=np.int64)
                present = counts > 0
                low = np.nonzero(present & (estimated < counts))[0]
                for index in low[:5]:
                    problems.append(f"pane {pane}: key {boundary_keys[index]:08x} estimate "
                                    f"{estimated[index]} below the exact count {counts[index]}")
                bound = math.e / self.width * total
                close = int((present & (estimated - counts <= bound)).sum())
                if seeded:
                    pairs += int(present.sum())
                    within += close
                else:
                    unseeded_pairs += int(present.sum())
                    unseeded_within += close
        if unseeded_pairs:
            report.append(f"sketch accuracy with a seed at its reset value of zero, not held to the target: "
                          f"{unseeded_within} of {unseeded_pairs} pairs within the bound")
        if pairs:
            share = within / pairs
            report.append(f"sketch accuracy at pane boundaries: {within} of "
                          f"{pairs} pairs ({100 * share:.2f}%) within (e/{self.width}) times the window total")
            if share < 0.99:
                problems.append(f"sketch accuracy {100 * share:.2f}% is below the 99% target")
        elif not unseeded_pairs:
            report.append("sketch accuracy not measured: no pane boundary with pairs in the window")
        return problems, report
