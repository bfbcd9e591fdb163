import numpy as np

from .regmap import FORMAT_PACKED, FORMAT_RAW, signed

HIST_ELEMENTS = 65536
POINT_ELEMENTS = 256
ELEMENT_SIZE = {0: 2, 1: 8}
FRAME_ELEMENTS = {0: HIST_ELEMENTS, 1: POINT_ELEMENTS}

REASON_NONE = 0
REASON_INNER_STRIDE = 1
REASON_INNER_SIZE = 2
REASON_DIMS = 3
REASON_MOD_TARGET = 4
REASON_PACKED_ALIGN = 5
PACKED_ALIGN = 8  # elements of one packed beat
FULL_COUNT = 65536  # a size or modifier count of 0


def check_load(stream, staging):
    """Refusal reason of a descriptor load (0 when accepted)."""
    num_dims = staging["count"] & 7
    num_mods = staging["count"] >> 4 & 7
    if not 1 <= num_dims <= 4:
        return REASON_DIMS
    if stream == 0:
        offset, stride, size = staging["dims"][0]
        if signed(stride, 32) != 1:
            return REASON_INNER_STRIDE
        if (size & 0xFFFF or FULL_COUNT) < 8:
            return REASON_INNER_SIZE
        mods = staging["mods"][:min(num_mods, 4)]
        if num_mods > 4 or any((ctrl & 3) == 0 or (ctrl & 3) >= num_dims for ctrl, _ in mods):
            return REASON_MOD_TARGET
        if staging.get("format", FORMAT_RAW) == FORMAT_PACKED and not packed_aligned(staging):
            return REASON_PACKED_ALIGN
    elif num_mods > 4 or any((ctrl & 3) >= num_dims for ctrl, _ in staging["mods"][:num_mods]):
        return REASON_MOD_TARGET
    return REASON_NONE


def packed_aligned(staging):
    """Every packed beat of the pattern falls in one 16-byte line. Size displacements do not move
    the lines, so they are not checked."""
    num_dims = staging["count"] & 7
    num_mods = staging["count"] >> 4 & 7
    dims = staging["dims"][:num_dims]
    if (dims[0][2] & 0xFFFF) % PACKED_ALIGN:
        return False
    if any(offset % PACKED_ALIGN for offset, _, _ in dims):
        return False
    if any(stride % PACKED_ALIGN for _, stride, _ in dims[1:]):
        return False
    return not any((ctrl >> 4 & 3) in (0, 1) and disp % PACKED_ALIGN for ctrl, disp in staging["mods"][:num_mods])


def default_staging(stream):
    """Table in force before any load: the whole frame from the base, one dimension of stride 1."""
    return {"count": 1, "dims": [[0, 1, FRAME_ELEMENTS[stream] & 0xFFFF]], "mods": [], "format": FORMAT_RAW}


class StreamTable:
    def __init__(self, staging):
        self.num_dims = staging["count"] & 7
        self.format = staging.get("format", FORMAT_RAW)
        num_mods = staging["count"] >> 4 & 7
        self.loaded = [[dim[0] & 0xFFFFFFFF, signed(dim[1], 32), dim[2] & 0xFFFF]
                       for dim in staging["dims"][:self.num_dims]]
        self.mods = []
        for ctrl, disp in staging["mods"][:num_mods]:
            self.mods.append({"target": ctrl & 3, "param": ctrl >> 4 & 3, "subtract": ctrl >> 8 & 1,
                              "count": ctrl >> 16 & 0xFFFF, "disp": disp & 0xFFFFFFFF, "applied": 0})

    def params(self):
        current = [list(dim) for dim in self.loaded]
        for mod in self.mods:
            steps = mod["applied"]
            amount = mod["disp"] if mod["param"] != 1 else signed(mod["disp"], 32)
            value = current[mod["target"]][mod["param"]] + (-1 if mod["subtract"] else 1) * steps * amount
            if mod["param"] == 0:
                value &= 0xFFFFFFFF
            elif mod["param"] == 2:
                value &= 0xFFFF
            current[mod["target"]][mod["param"]] = value
        return current

    def apply(self, dimension):
        for mod in self.mods:
            if mod["target"] == dimension:
                mod["applied"] += 1
                if mod["applied"] >= (mod["count"] or FULL_COUNT):
                    mod["applied"] = 0

    def run_pass(self, base, esize, elements):
        """Element addresses of one frame; None marks a discarded element."""
        addresses = []
        index = [0] * self.num_dims
        params = self.params()
        while len(addresses) < elements:
            total = sum(params[d][0] + index[d] * params[d][1] for d in range(self.num_dims))
            addresses.append((base + esize * total) & 0xFFFFFFFF)
            d = 0
            while d < self.num_dims:
                index[d] += 1
                if index[d] < (params[d][2] or FULL_COUNT):
                    break
                index[d] = 0
                if d < self.num_dims - 1:
                    self.apply(d)
                    params = self.params()
                d += 1
            if d == self.num_dims:
                break
        if len(addresses) < elements:
            addresses.extend([None] * (elements - len(addresses)))
        self.apply(self.num_dims - 1)
        return addresses


def element_bytes(value, esize):
    return [(value >> (8 * b)) & 0xFF for b in range(esize)]


def point_elements(records_by_slot):
    values = [(1 << 64) - 1] * POINT_ELEMENTS
    for slot, word in records_by_slot.items():
        values[slot] = word
    return values


def hist_elements(hist):
    return [int(v) for v in np.asarray(hist).reshape(-1)]
