"""Bench geometry, pool settings and flash-port watches for the garbage collection tests."""

import os

from model.encodings import (FOP_PROGRAM, OOB_DATA, OOB_MAP, POOL_HOST, POOL_META,
                             TEST_GEOMETRY, UNITS_PER_PAGE, Geometry)

from .env import CflEnv


def bench_geometry():
    """Geometry of the configuration that the Makefile built, from its parameter list.

    The Makefile passes the bench's parameters (for example "DIES=2 PAGES=32") in
    CFL_PARAMS. Parameters it leaves out keep the test geometry's values.
    """
    text = os.environ.get("CFL_PARAMS", "").split()
    values = {}
    for item in text:
        name, _, value = item.partition("=")
        values[name.lower()] = int(value, 0)
    unknown = set(values) - set(Geometry.__dataclass_fields__)
    if unknown:
        raise ValueError(f"CFL_PARAMS names parameters the testbench does not know: "
                         f"{sorted(unknown)}")
    return Geometry(**{**TEST_GEOMETRY.__dict__, **values})


def open_streams(geometry):
    return 4 if geometry.cold_stream_en else 3


def reset_thresholds(geometry):
    """Reset values of GC_RESERVE, GC_LOW, GC_START and GC_STOP for a geometry."""
    units = geometry.map_page_units
    reserve = 2 + units
    low = reserve + 1 + units
    return {"gc_reserve": reserve, "gc_low": low, "gc_start": low + 1, "gc_stop": low + 3}


def early_gc(geometry, used, band=2):
    """Pool settings that start GC once `used` superblocks have left the pool.

    GC_LOW and GC_RESERVE keep their reset values, so pacing and the reserve work as
    they do in the product, only GC starts earlier.
    """
    settings = reset_thresholds(geometry)
    start = geometry.superblocks - used
    if start <= settings["gc_low"]:
        raise ValueError(f"GC_START {start} would not lie above GC_LOW {settings['gc_low']}")
    settings["gc_start"] = start
    settings["gc_stop"] = start + band
    return settings


def read_only_retirements(geometry, reserve):
    """Fewest retired superblocks with which the block must be read-only."""
    data = geometry.data_units_per_sb
    needed = (geometry.user_lbas + geometry.segments * geometry.map_page_units
              + (reserve + open_streams(geometry) + 1) * data)
    for retired in range(geometry.superblocks + 1):
        if (geometry.superblocks - retired) * data < needed:
            return retired
    raise ValueError("geometry is read-only with nothing retired")


class MapPageWatch:
    """Fails the test when a map page does not fill one whole plane page.

    With 4-unit map pages every plane page that carries a MAP unit must carry the four
    units of one page, in unit order from one metadata slot, so that no page is split
    across plane pages or superblocks and none shares a plane page with a summary.
    """

    def __init__(self, env):
        self.env = env
        self.pages = 0
        env.nand.on_descriptor.append(self._descriptor)

    def _descriptor(self, op):
        if op.op != FOP_PROGRAM or op.epoch != self.env.nand.epoch:
            return
        units = self.env.geometry.map_page_units
        for beat in op.beats:
            kinds = [oob.kind for oob in beat.oobs]
            if OOB_MAP not in kinds:
                continue
            where = (f"PROGRAM id={op.id} sb {beat.sb} page {beat.page} die {beat.die} "
                     f"plane {beat.plane}")
            if units == 1:
                self.pages += kinds.count(OOB_MAP)
                continue
            segments = {oob.lba for oob in beat.oobs}
            slots = [(slot.pool, slot.index) for slot in beat.slots]
            first = slots[0][1] - slots[0][1] % UNITS_PER_PAGE
            expected = [(POOL_META, first + unit) for unit in range(UNITS_PER_PAGE)]
            if kinds != [OOB_MAP] * UNITS_PER_PAGE or len(segments) != 1 or slots != expected:
                self.env.fail(f"{where} holds part of a map page: OOB kinds {kinds}, segments "
                              f"{sorted(segments)}, slots {slots}")
            self.pages += 1


class HostPlacementWatch:
    """Fails the test when a host unit is programmed from a slot that its WRITE no longer holds.

    Once a program of host data reports done without failure, the integrator frees its
    slots. The watch then overwrites them at once, as an integrator reusing them would, so
    that a unit placed again from a freed slot carries foreign data and is caught by the
    flash model as well.
    """

    def __init__(self, env):
        self.env = env
        self.owners = {}
        self.done = set()
        self.refilled = 0
        env.nand.on_descriptor.append(self._descriptor)
        env.nand.on_final.append(self._final)

    def _descriptor(self, op):
        env = self.env
        if op.op != FOP_PROGRAM or op.epoch != env.nand.epoch:
            return
        units = []
        for beat in op.beats:
            for unit in range(UNITS_PER_PAGE):
                slot = beat.slots[unit]
                if slot.pool != POOL_HOST or beat.oobs[unit].kind != OOB_DATA:
                    continue
                owner = env.allocator.owner[slot.index]
                if owner is None or owner[0] != "write":
                    env.fail(f"PROGRAM id={op.id} sb {beat.sb} page {beat.page} die {beat.die} "
                             f"places LBA {beat.oobs[unit].lba} from host slot {slot.index}, "
                             f"which no accepted WRITE holds (owner {owner})")
                key = (owner[1], slot.index)
                if key in self.done:
                    env.fail(f"PROGRAM id={op.id} sb {beat.sb} page {beat.page} die {beat.die} "
                             f"places LBA {beat.oobs[unit].lba} from host slot {slot.index} "
                             f"again, after a program of it had reported done")
                units.append(key)
        if units:
            self.owners[op.id] = units

    def _final(self, op):
        env = self.env
        units = self.owners.pop(op.id, None)
        if units is None or op.epoch != env.nand.epoch or op.fail:
            return
        for key in units:
            self.done.add(key)
            index = key[1]
            if env.allocator.is_free(index):
                env.slots.host[index] = env.slots.new_garbage()
                self.refilled += 1


def gc_env(dut, seed, **kwargs):
    """A testbench on the bench's geometry with the watches every GC test runs."""
    env = CflEnv(dut, seed, geometry=bench_geometry(), **kwargs)
    env.map_watch = MapPageWatch(env)
    env.placement_watch = HostPlacementWatch(env)
    return env
