"""Bit-exact arithmetic of the Arithmetic document."""

import numpy as np

# Packet types
PKT_DRAW_STATE = 1
PKT_TRIANGLE = 2
PKT_END_FRAME = 3

# Modes and formats
MSAA_1X = 0
MSAA_4X = 1
CFMT_RGBA8 = 0
CFMT_RGB10A2 = 1
CFMT_RGB565 = 2
ZFMT_D24S8 = 0
ZFMT_D16 = 1

CULL_NONE = 0
CULL_BACK = 1
CULL_FRONT = 2

# Compare functions
CMP_NEVER, CMP_LESS, CMP_EQUAL, CMP_LEQUAL = 0, 1, 2, 3
CMP_GREATER, CMP_NOTEQUAL, CMP_GEQUAL, CMP_ALWAYS = 4, 5, 6, 7

# Stencil operations
SOP_KEEP, SOP_ZERO, SOP_REPLACE, SOP_INCR_SAT = 0, 1, 2, 3
SOP_DECR_SAT, SOP_INVERT, SOP_INCR_WRAP, SOP_DECR_WRAP = 4, 5, 6, 7

# Blend factors and operations
BF_ZERO, BF_ONE, BF_SRC_COLOR, BF_INV_SRC_COLOR = 0, 1, 2, 3
BF_DST_COLOR, BF_INV_DST_COLOR, BF_SRC_ALPHA, BF_INV_SRC_ALPHA = 4, 5, 6, 7
BF_DST_ALPHA, BF_INV_DST_ALPHA, BF_CONST_COLOR, BF_INV_CONST_COLOR = 8, 9, 10, 11
BF_CONST_ALPHA, BF_INV_CONST_ALPHA, BF_SRC_ALPHA_SAT = 12, 13, 14
BOP_ADD, BOP_SUB, BOP_REV_SUB, BOP_MIN, BOP_MAX = 0, 1, 2, 3, 4

# Widths
COORD_LIMIT = 1 << 21
Z_MAX = (1 << 24) - 1
ZFRAC = 18
PLANE_W = 43

# Sample offsets in 1/256 pixel
SAMPLE_OFFSETS = {
    MSAA_1X: [(128, 128)],
    MSAA_4X: [(96, 32), (224, 96), (32, 160), (160, 224)],
}

# Primitive record layout: name, LSB, width, signed
RECORD_FIELDS = [
    ("E0", 0, 45, True),
    ("E1", 45, 45, True),
    ("E2", 90, 45, True),
    ("A0", 135, 22, True),
    ("B0", 157, 22, True),
    ("A1", 179, 22, True),
    ("B1", 201, 22, True),
    ("A2", 223, 22, True),
    ("B2", 245, 22, True),
    ("ZA", 267, PLANE_W, True),
    ("GX", 310, PLANE_W, True),
    ("GY", 353, PLANE_W, True),
    ("xmin", 403, 12, False),
    ("ymin", 415, 12, False),
    ("xmax", 427, 12, False),
    ("ymax", 439, 12, False),
    ("handle", 451, 32, False),
    ("facing", 483, 1, False),
]
RECORD_BITS = 512

EDGE_VERTICES = [(1, 2), (2, 0), (0, 1)]


def tile_size(msaa):
    return 16 if msaa == MSAA_4X else 32


def sample_offsets(msaa):
    return SAMPLE_OFFSETS[msaa]


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Depth plane

def wrap(value):
    """Low PLANE_W bits as two's complement, for Python ints or int64 arrays."""
    half = 1 << (PLANE_W - 1)
    return ((value + half) & ((1 << PLANE_W) - 1)) - half


def gradient(numerator, area2):
    """Exact gradient 32*N/D with 18 fraction bits, nearest, ties away from zero."""
    magnitude = abs(int(numerator))
    area = abs(int(area2))
    quotient = ((magnitude << 24) + area) // (2 * area)
    return -quotient if (numerator < 0) != (area2 < 0) else quotient


# Packet decode

def decode_triangle(packet):
    vertices = []
    for base in (40, 112, 184):
        vertices.append((field(packet, base, 24),
                         field(packet, base + 24, 24),
                         field(packet, base + 48, 24)))
    return {
        "facing": field(packet, 4, 1),
        "handle": field(packet, 8, 32),
        "x": [v[0] for v in vertices],
        "y": [v[1] for v in vertices],
        "z": [v[2] for v in vertices],
    }


def decode_face(value):
    return {
        "func": field(value, 0, 3),
        "sfail": field(value, 3, 3),
        "zfail": field(value, 6, 3),
        "zpass": field(value, 9, 3),
        "ref": field(value, 12, 8),
        "rmask": field(value, 20, 8),
        "wmask": field(value, 28, 8),
    }


def decode_draw_state(packet):
    return {
        "depth_test": field(packet, 4, 1),
        "depth_write": field(packet, 5, 1),
        "depth_func": field(packet, 6, 3),
        "stencil_test": field(packet, 9, 1),
        "early": field(packet, 10, 1),
        "cull": field(packet, 11, 2),
        "blend": field(packet, 13, 1),
        "write_mask": field(packet, 14, 4),
        "front": decode_face(field(packet, 18, 36)),
        "back": decode_face(field(packet, 54, 36)),
        "rgb_src": field(packet, 90, 4),
        "rgb_dst": field(packet, 94, 4),
        "rgb_op": field(packet, 98, 3),
        "a_src": field(packet, 101, 4),
        "a_dst": field(packet, 105, 4),
        "a_op": field(packet, 109, 3),
        "const": [field(packet, 112 + 10 * c, 10) for c in range(4)],
    }


# Triangle setup

def _vertices(tri):
    if "x" in tri:
        return list(tri["x"]), list(tri["y"]), list(tri["z"])
    return ([tri["x%d" % i] for i in range(3)],
            [tri["y%d" % i] for i in range(3)],
            [tri["z%d" % i] for i in range(3)])


def anchor(xmin, ymin, msaa):
    size = tile_size(msaa)
    return 256 * size * (xmin // size), 256 * size * (ymin // size)


def setup_triangle_reason(tri, width, height, msaa, cull_mode=None):
    """Set up one triangle: (record fields, None) or (None, reason).

    Reasons: "coord", "zero_area", "cull_back", "cull_front", "off_target".
    The cull mode comes from the argument, else from tri["cull"], else none.
    """
    xs, ys, zs = ([int(value) for value in values] for values in _vertices(tri))
    facing = tri.get("facing", 1)
    if cull_mode is None:
        cull_mode = tri.get("cull", CULL_NONE)

    if any(v >= COORD_LIMIT for v in xs + ys):
        return None, "coord"

    dx1, dy1 = xs[1] - xs[0], ys[1] - ys[0]
    dx2, dy2 = xs[2] - xs[0], ys[2] - ys[0]
    area2 = dx1 * dy2 - dx2 * dy1
    if area2 == 0:
        return None, "zero_area"
    if cull_mode == CULL_BACK and facing == 0:
        return None, "cull_back"
    if cull_mode == CULL_FRONT and facing == 1:
        return None, "cull_front"

    xmin, xmax = min(xs) >> 8, max(xs) >> 8
    ymin, ymax = min(ys) >> 8, max(ys) >> 8
    if xmin > width - 1 or ymin > height - 1:
        return None, "off_target"
    xmax = min(xmax, width - 1)
    ymax = min(ymax, height - 1)
    ax, ay = anchor(xmin, ymin, msaa)

    # Edges, interior positive
    sign = 1 if area2 > 0 else -1
    rec = {}
    for k, (a, b) in enumerate(EDGE_VERTICES):
        coef_a = -sign * (ys[b] - ys[a])
        coef_b = sign * (xs[b] - xs[a])
        top_left = coef_a > 0 or (coef_a == 0 and coef_b > 0)
        bias = 0 if top_left else 1
        rec["E%d" % k] = coef_a * (ax - xs[a]) + coef_b * (ay - ys[a]) - bias
        rec["A%d" % k] = coef_a
        rec["B%d" % k] = coef_b

    # Depth plane
    dz1, dz2 = zs[1] - zs[0], zs[2] - zs[0]
    nx = dz1 * dy2 - dz2 * dy1
    ny = dx1 * dz2 - dx2 * dz1
    # Gradients of a sliver can need 70 bits, so this stays in Python integers
    gx = gradient(nx, area2)
    gy = gradient(ny, area2)
    rec["ZA"] = wrap((zs[0] << ZFRAC) + ((gx * (ax - xs[0]) + gy * (ay - ys[0])) >> 5))
    rec["GX"] = wrap(gx)
    rec["GY"] = wrap(gy)

    rec["xmin"] = xmin
    rec["ymin"] = ymin
    rec["xmax"] = xmax
    rec["ymax"] = ymax
    rec["handle"] = tri.get("handle", 0) & 0xFFFFFFFF
    rec["facing"] = facing & 1
    return rec, None


def setup_triangle(tri, width, height, msaa, cull_mode=None):
    """Record fields of a surviving triangle, or None when it is dropped."""
    rec, _ = setup_triangle_reason(tri, width, height, msaa, cull_mode)
    return rec


def record_to_int(fields):
    value = 0
    for name, lsb, width, _ in RECORD_FIELDS:
        value |= (int(fields[name]) & ((1 << width) - 1)) << lsb
    return value


def int_to_record(value):
    rec = {}
    for name, lsb, width, signed in RECORD_FIELDS:
        raw = field(value, lsb, width)
        rec[name] = to_signed(raw, width) if signed else raw
    return rec


def record_anchor(rec, msaa):
    return anchor(rec["xmin"], rec["ymin"], msaa)


# Coverage, depth and tile overlap from a record

def edge_value(rec, k, x, y, msaa):
    """Biased edge value E_k at (x, y) in 1/256 pixel, from the anchor."""
    ax, ay = record_anchor(rec, msaa)
    return rec["E%d" % k] + rec["A%d" % k] * (x - ax) + rec["B%d" % k] * (y - ay)


def covered(rec, x, y, msaa):
    return all(edge_value(rec, k, x, y, msaa) >= 0 for k in range(3))


def plane_value(rec, x, y, msaa):
    """P from the record's 43-bit fields; int64 holds every product and sum."""
    ax, ay = record_anchor(rec, msaa)
    return wrap(rec["ZA"] + rec["GX"] * ((x - ax) >> 5) + rec["GY"] * ((y - ay) >> 5))


def depth_from_plane(plane):
    """Clamped 24-bit z of P, for a Python int or an int64 array."""
    return np.clip((plane + (1 << 17)) >> ZFRAC, 0, Z_MAX)


def sample_depth(rec, x, y, msaa):
    return depth_from_plane(plane_value(rec, x, y, msaa))


def tile_range(rec, msaa):
    size = tile_size(msaa)
    return (rec["xmin"] // size, rec["ymin"] // size,
            rec["xmax"] // size, rec["ymax"] // size)


def tile_overlap(rec, tx, ty, msaa):
    span = 256 * tile_size(msaa)
    for k in range(3):
        cx = span * tx + (span if rec["A%d" % k] > 0 else 0)
        cy = span * ty + (span if rec["B%d" % k] > 0 else 0)
        if edge_value(rec, k, cx, cy, msaa) < 0:
            return False
    return True


# Color formats

CHANNEL_WIDTHS = {
    CFMT_RGBA8: (8, 8, 8, 8),
    CFMT_RGB10A2: (10, 10, 10, 2),
    CFMT_RGB565: (5, 6, 5, 0),
}
CHANNEL_SHIFTS = {
    CFMT_RGBA8: (0, 8, 16, 24),
    CFMT_RGB10A2: (0, 10, 20, 30),
    CFMT_RGB565: (11, 5, 0, 0),
}


def color_bytes(fmt):
    return 2 if fmt == CFMT_RGB565 else 4


def convert_channel(c10, bits):
    return c10 >> (10 - bits)


def unpack_color(slot, fmt):
    """Channels (R, G, B, A) at their own widths; RGB565 alpha is None."""
    out = []
    for bits, shift in zip(CHANNEL_WIDTHS[fmt], CHANNEL_SHIFTS[fmt]):
        out.append((slot >> shift) & ((1 << bits) - 1) if bits else None)
    return out


def pack_color(channels, fmt):
    slot = 0
    for value, bits, shift in zip(channels, CHANNEL_WIDTHS[fmt], CHANNEL_SHIFTS[fmt]):
        if bits:
            slot = slot | ((value & ((1 << bits) - 1)) << shift)
    return slot


def color_from_shader(rgba10, fmt):
    bits = CHANNEL_WIDTHS[fmt]
    return [convert_channel(rgba10[c], bits[c]) if bits[c] else None
            for c in range(4)]


def replicate_bits(value, src_bits, dst_bits):
    """Widen a unorm by repeating its bits; 2 bits to 10 gives value * 1023 / 3."""
    if src_bits == dst_bits:
        return value
    result = 0
    filled = 0
    while filled < dst_bits:
        result = (result << src_bits) | value
        filled += src_bits
    return result >> (filled - dst_bits)


# Blend
#
# The per-sample functions below also take NumPy arrays of values. The codes
# that select their behaviour are per draw, so they stay plain integers.

def blend_mul(x, f, bits):
    t = x * f + (1 << (bits - 1))
    return (t + (t >> bits)) >> bits


def blend_factor(code, bits, s, d, c, sa, da, ca, alpha_channel):
    one = (1 << bits) - 1
    if code == BF_ONE:
        return one + 0 * s
    if code == BF_SRC_COLOR:
        return sa if alpha_channel else s
    if code == BF_INV_SRC_COLOR:
        return one - (sa if alpha_channel else s)
    if code == BF_DST_COLOR:
        return da if alpha_channel else d
    if code == BF_INV_DST_COLOR:
        return one - (da if alpha_channel else d)
    if code == BF_SRC_ALPHA:
        return sa
    if code == BF_INV_SRC_ALPHA:
        return one - sa
    if code == BF_DST_ALPHA:
        return da
    if code == BF_INV_DST_ALPHA:
        return one - da
    if code == BF_CONST_COLOR:
        return ca if alpha_channel else c + 0 * s
    if code == BF_INV_CONST_COLOR:
        return one - (ca if alpha_channel else c) + 0 * s
    if code == BF_CONST_ALPHA:
        return ca + 0 * s
    if code == BF_INV_CONST_ALPHA:
        return one - ca + 0 * s
    if code == BF_SRC_ALPHA_SAT:
        return one + 0 * s if alpha_channel else np.minimum(sa, one - da)
    return 0 * s


def blend_op(op, s, d, src_term, dst_term, bits):
    one = (1 << bits) - 1
    if op == BOP_SUB:
        return np.maximum(src_term - dst_term, 0)
    if op == BOP_REV_SUB:
        return np.maximum(dst_term - src_term, 0)
    if op == BOP_MIN:
        return np.minimum(s, d)
    if op == BOP_MAX:
        return np.maximum(s, d)
    return np.minimum(src_term + dst_term, one)


def blend_color(rgba10, dst_slot, state, fmt):
    """New slot value for a shader color over a destination slot.

    Takes the draw state as decoded by decode_draw_state. Works on scalars or
    on NumPy arrays of equal shape.
    """
    widths = CHANNEL_WIDTHS[fmt]
    dst = unpack_color(dst_slot, fmt)
    alpha_bits = widths[3]
    out = []
    for channel in range(4):
        bits = widths[channel]
        if not bits:
            out.append(None)
            continue
        one = (1 << bits) - 1
        s = convert_channel(rgba10[channel], bits)
        d = dst[channel]
        if not state["blend"]:
            result = s
        else:
            c = convert_channel(state["const"][channel], bits)
            sa = convert_channel(rgba10[3], bits)
            ca = convert_channel(state["const"][3], bits)
            if alpha_bits:
                da = replicate_bits(dst[3], alpha_bits, bits)
            else:
                da = one + 0 * s
            alpha_channel = channel == 3
            if alpha_channel:
                src_code, dst_code, op = state["a_src"], state["a_dst"], state["a_op"]
            else:
                src_code, dst_code, op = state["rgb_src"], state["rgb_dst"], state["rgb_op"]
            fs = blend_factor(src_code, bits, s, d, c, sa, da, ca, alpha_channel)
            fd = blend_factor(dst_code, bits, s, d, c, sa, da, ca, alpha_channel)
            result = blend_op(op, s, d, blend_mul(s, fs, bits), blend_mul(d, fd, bits), bits)
        if not (state["write_mask"] >> channel) & 1:
            result = d
        out.append(result)
    return pack_color(out, fmt)


def resolve(slots, fmt):
    """4x box resolve of four sample slots into one pixel slot."""
    per_sample = [unpack_color(slot, fmt) for slot in slots]
    out = []
    for channel in range(4):
        if CHANNEL_WIDTHS[fmt][channel] == 0:
            out.append(None)
            continue
        total = sum(sample[channel] for sample in per_sample)
        out.append((total + 2) >> 2)
    return pack_color(out, fmt)


# Depth and stencil

def compare(func, value, stored):
    if func == CMP_NEVER:
        return value != value
    if func == CMP_LESS:
        return value < stored
    if func == CMP_EQUAL:
        return value == stored
    if func == CMP_LEQUAL:
        return value <= stored
    if func == CMP_GREATER:
        return value > stored
    if func == CMP_NOTEQUAL:
        return value != stored
    if func == CMP_GEQUAL:
        return value >= stored
    return value == value


def stencil_op(op, stored, ref):
    if op == SOP_ZERO:
        return 0 * stored
    if op == SOP_REPLACE:
        return ref + 0 * stored
    if op == SOP_INCR_SAT:
        return np.minimum(stored + 1, 255)
    if op == SOP_DECR_SAT:
        return np.maximum(stored - 1, 0)
    if op == SOP_INVERT:
        return stored ^ 0xFF
    if op == SOP_INCR_WRAP:
        return (stored + 1) & 0xFF
    if op == SOP_DECR_WRAP:
        return (stored - 1) & 0xFF
    return stored


def stencil_update(stored, op, face):
    result = stencil_op(op, stored, face["ref"])
    return (stored & ~face["wmask"] & 0xFF) | (result & face["wmask"])


def depth_stencil(state, facing, z, stored_z, stored_s):
    """Steps 1 to 3 of the per-sample operations.

    z and stored_z are in the depth format's own units (24 or 16 bits).
    Returns (passed, new stored depth, new stored stencil).
    """
    face = state["front"] if facing else state["back"]
    z = np.asarray(z, dtype=np.int64)
    stored_z = np.asarray(stored_z, dtype=np.int64)
    stored_s = np.asarray(stored_s, dtype=np.int64)
    passed = z == z
    new_s = stored_s + 0 * z
    new_z = stored_z + 0 * z

    if state["stencil_test"]:
        ref = face["ref"] & face["rmask"]
        stencil_pass = compare(face["func"], ref, stored_s & face["rmask"])
        new_s = np.where(stencil_pass, new_s, stencil_update(stored_s, face["sfail"], face))
        passed = passed & stencil_pass

    if state["depth_test"]:
        depth_pass = compare(state["depth_func"], z, stored_z)
        if state["stencil_test"]:
            failed = passed & ~depth_pass
            new_s = np.where(failed, stencil_update(stored_s, face["zfail"], face), new_s)
        passed = passed & depth_pass

    if state["stencil_test"]:
        new_s = np.where(passed, stencil_update(stored_s, face["zpass"], face), new_s)
    if state["depth_test"] and state["depth_write"]:
        new_z = np.where(passed, z, new_z)
    return passed, new_z, new_s


# Shader cluster model

def _mix(handle, px, py, channel):
    value = (handle ^ ((px * 0x85EBCA77) & 0xFFFFFFFF)
             ^ ((py * 0xC2B2AE3D) & 0xFFFFFFFF)
             ^ ((channel * 0x27D4EB2F) & 0xFFFFFFFF))
    return (value * 0x9E3779B1) & 0xFFFFFFFF


def shader_color(handle, px, py):
    return [_mix(handle, px, py, c) >> 22 for c in range(4)]


def shader_discard(handle, px, py):
    return bool(handle >> 31) and (_mix(handle, px, py, 4) >> 30) == 0


def shader_color_array(handle, px, py):
    """shader_color over NumPy arrays of pixel coordinates."""
    px = px.astype(np.uint64)
    py = py.astype(np.uint64)
    mask = np.uint64(0xFFFFFFFF)
    base = (np.uint64(handle) ^ ((px * np.uint64(0x85EBCA77)) & mask)
            ^ ((py * np.uint64(0xC2B2AE3D)) & mask))
    channels = []
    for c in range(5):
        value = base ^ np.uint64((c * 0x27D4EB2F) & 0xFFFFFFFF)
        channels.append(((value * np.uint64(0x9E3779B1)) & mask).astype(np.int64))
    colors = [v >> 22 for v in channels[:4]]
    discard = (channels[4] >> 30) == 0
    if not handle >> 31:
        discard = discard & False
    return colors, discard
