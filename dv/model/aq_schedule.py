# =============================================================================
# aq_schedule.py  Search schedule and spectrum slot tags
# =============================================================================

import aq_model as model

CODE = "code"
DATA = "data"
CORRELATION = "correlation"

# Offset 0 wipes off -250 Hz and takes the even cells
OFFSET_SIGNS = (-1, 1)


def cell_sets(build):
    return model.CELLS_PER_OFFSET // build.cells_per_set


def groups_of(blocks, build):
    slots = build.slots
    return [range(first, min(blocks, first + slots)) for first in range(0, blocks, slots)]


class SlotTags:
    # Tags are (epoch, offset, centre word), one per slot
    def __init__(self, build):
        self.build = build
        self.clear()
        self.last = build.slots - 1

    def clear(self):
        self.tags = [None] * self.build.slots

    def _place(self, key, taken):
        slots = self.build.slots
        for step in range(1, slots + 1):
            slot = (self.last + step) % slots
            if slot not in taken:
                self.tags[slot] = key
                self.last = slot
                taken.add(slot)
                return
        raise RuntimeError("no free slot for %r" % (key,))

    def job(self, epoch, blocks, centre):
        """Transform kinds of one OK job in issue order, data as (epoch, sign)."""
        build = self.build
        both = 2 * blocks <= build.slots
        order = [(CODE, None)]
        for offset, sign in enumerate(OFFSET_SIGNS):
            other = {((epoch + b) & 0xFFFFFFFF, 1 - offset, centre) for b in range(blocks)}
            for _ in range(cell_sets(build)):
                for group in groups_of(blocks, build):
                    keys = [((epoch + b) & 0xFFFFFFFF, offset, centre) for b in group]

                    # Hits keep their slots and misses go round robin
                    taken = {k for k, tag in enumerate(self.tags) if tag in keys}
                    if both:
                        taken |= {k for k, tag in enumerate(self.tags) if tag in other}
                    for key in keys:
                        if key not in self.tags:
                            self._place(key, taken)
                            order.append((DATA, (key[0], sign)))
                    order += [(CORRELATION, None)] * (build.cells_per_set * len(group))
        return order


def correlation_order(blocks, build):
    """(cell, accumulator slot, block) of every correlation transform of a job, in issue order."""
    order = []
    for offset in range(len(OFFSET_SIGNS)):
        for cell_set in range(cell_sets(build)):
            for group in groups_of(blocks, build):
                for slot in range(build.cells_per_set):
                    cell = 2 * (build.cells_per_set * cell_set + slot) + offset
                    order += [(cell, slot, block) for block in group]
    return order


def data_count(order):
    return sum(1 for kind, _ in order if kind == DATA)


def correlation_count(order):
    return sum(1 for kind, _ in order if kind == CORRELATION)


def table_data_count(blocks, build):
    """Data transforms of a job with no stored spectra, by the closed form."""
    slots = build.slots
    sets = cell_sets(build)
    if blocks <= slots:
        return 2 * blocks
    if blocks < 2 * slots:
        return 2 * (blocks + (sets - 1) * 2 * (blocks - slots))
    return 2 * sets * blocks


def plan_data_bound(blocks, build):
    """Data transforms of a job by the plan's table, an upper bound for S < T < 2S."""
    if blocks <= build.slots:
        return 2 * blocks
    return 2 * cell_sets(build) * blocks
