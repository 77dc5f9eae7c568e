"""Design state read by hierarchical name."""

# Per-superblock count arrays inside cfl_top, each given as the dotted path of an array
# indexed by superblock, the lowest bit of the count in an element and the count's width.
# None means the path is not known yet, and every check that needs it fails.
VALID_COUNT_PATH = "u_alloc.u_count.u_count_ram.g_array.mem_r"
VALID_COUNT_LOW = 0
VALID_COUNT_WIDTH = 18
MAP_PAGE_COUNT_PATH = "u_alloc.u_count.u_count_ram.g_array.mem_r"
MAP_PAGE_COUNT_LOW = 18
MAP_PAGE_COUNT_WIDTH = 16


class ProbeError(AssertionError):
    """A design signal the testbench reads by name is missing or unknown."""


def _handle(dut, path, what):
    if path is None:
        raise ProbeError(f"no hierarchical name is set for the {what} (dv/tb/probes.py), so "
                         f"the design's counts cannot be compared")
    handle = dut
    for name in path.split("."):
        try:
            handle = getattr(handle, name)
        except AttributeError as error:
            raise ProbeError(f"{what}: {path} has no {name} in the design") from error
    return handle


def _element(handle, index, low, width, path):
    try:
        value = handle[index].value
    except (IndexError, KeyError, TypeError) as error:
        raise ProbeError(f"{path}[{index}] cannot be read: {error}") from error
    try:
        word = value.to_unsigned()
    except ValueError as error:
        raise ProbeError(f"{path}[{index}] holds unknown bits: {value}") from error
    return (word >> low) & ((1 << width) - 1)


def superblock_counts(dut, superblocks):
    """Valid count and map page count of every superblock, as two lists."""
    valid = _handle(dut, VALID_COUNT_PATH, "valid count array")
    pages = _handle(dut, MAP_PAGE_COUNT_PATH, "map page count array")
    return ([_element(valid, sb, VALID_COUNT_LOW, VALID_COUNT_WIDTH, VALID_COUNT_PATH)
             for sb in range(superblocks)],
            [_element(pages, sb, MAP_PAGE_COUNT_LOW, MAP_PAGE_COUNT_WIDTH, MAP_PAGE_COUNT_PATH)
             for sb in range(superblocks)])
