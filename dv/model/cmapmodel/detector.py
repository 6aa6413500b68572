# =============================================================================
# detector.py : threshold combination and records with a map
# =============================================================================
MODE_CFAR = 0
MODE_MAX = 1
MODE_MAP = 2

TYPE_DETECTION = 1
TYPE_SUMMARY = 2
MAP_BIT = 32


def cmap_mode(det_cfg):
    return (det_cfg >> 30) & 3


def combine(mode, cfar_threshold, map_valid, map_threshold):
    """Threshold used and whether it came from the map."""
    if map_valid and (mode == MODE_MAP or (mode == MODE_MAX and map_threshold > cfar_threshold)):
        return map_threshold, 1
    return cfar_threshold, 0


def decide(level, threshold):
    return int(level > threshold)


def detection_record(seq, r, mode, depth, level, threshold, from_map, trig, azim):
    beat0 = ((TYPE_DETECTION << 60) | ((mode & 15) << 56) | ((r & 0xFFF) << 44)
             | ((depth & 63) << 38) | (from_map << MAP_BIT) | ((level & 0xFFFF) << 16)
             | (threshold & 0xFFFF))
    beat2 = ((seq & 0xFFFF) << 48) | ((azim & 0xFFFF) << 32)
    return beat0, trig & (2 ** 64 - 1), beat2


def summary_record(seq, flags, hits, cells, trig, azim, lost=0, drops=0):
    beat0 = ((TYPE_SUMMARY << 60) | ((lost & 0xFF) << 48) | ((flags & 0xFFFF) << 32)
             | ((drops & 0xFFFF) << 16))
    beat2 = (((seq & 0xFFFF) << 48) | ((azim & 0xFFFF) << 32) | ((hits & 0x1FFF) << 16)
             | (cells & 0x1FFF))
    return beat0, trig & (2 ** 64 - 1), beat2
