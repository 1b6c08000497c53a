"""Serial render of a binned frame, one triangle at a time in submission order."""

import numpy as np

from . import arith


class Rendered:
    def __init__(self, samples, color, depth, stencil, pixels):
        self.samples = samples     # per-sample slots, shape (samples, height, width)
        self.color = color
        self.depth = depth
        self.stencil = stencil
        self.pixels = pixels       # resolved slot per pixel, shape (height, width)


def clear_depth_value(scene):
    if scene.depth_format == arith.ZFMT_D16:
        return scene.clear_depth >> 8
    return scene.clear_depth


def render(scene, binned, tile_lists=None, resets=None):
    """Every triangle in submission order. A tile whose entry in tile_lists
    differs from the reference list is drawn again from that list alone, as
    the render reads it from memory.

    resets gives, per tile, the list positions at which the tile's color or
    depth goes back to the clear value, as {tile: {position: (color, depth)}}.
    Such a tile is drawn again too, and a position equal to the list length
    resets the tile after its last entry.
    """
    count = len(arith.sample_offsets(scene.msaa))
    shape = (count, scene.height, scene.width)
    color = np.full(shape, scene.clear_color & 0xFFFFFFFF, dtype=np.int64)
    if scene.color_format == arith.CFMT_RGB565:
        color &= 0xFFFF
    depth = np.full(shape, clear_depth_value(scene), dtype=np.int64)
    stencil = np.full(shape, scene.clear_stencil & 0xFF, dtype=np.int64)
    has_stencil = scene.depth_format == arith.ZFMT_D24S8

    decoded = {}
    for rec, packet in zip(binned.records, binned.states):
        if packet not in decoded:
            decoded[packet] = arith.decode_draw_state(packet)
        _draw(scene, rec, decoded[packet], color, depth, stencil, has_stencil)

    size = arith.tile_size(scene.msaa)
    clear_color = scene.clear_color & (0xFFFF if scene.color_format == arith.CFMT_RGB565
                                       else 0xFFFFFFFF)
    redrawn = {tile: entries for tile, entries in (tile_lists or {}).items()
               if entries != binned.tile_lists.get(tile, [])}
    for tile in resets or {}:
        redrawn.setdefault(tile, (tile_lists or {}).get(tile, binned.tile_lists.get(tile, [])))
    for tile, entries in redrawn.items():
        ty, tx = divmod(tile, scene.tiles_x)
        area = (slice(None), slice(ty * size, (ty + 1) * size), slice(tx * size, (tx + 1) * size))
        color[area] = clear_color
        depth[area] = clear_depth_value(scene)
        stencil[area] = scene.clear_stencil & 0xFF
        marks = (resets or {}).get(tile, {})
        for position in range(len(entries) + 1):
            reset_color, reset_depth = marks.get(position, (False, False))
            if reset_color:
                color[area] = clear_color
            if reset_depth:
                depth[area] = clear_depth_value(scene)
                stencil[area] = scene.clear_stencil & 0xFF
            if position == len(entries):
                break
            index, packet = entries[position]
            if packet not in decoded:
                decoded[packet] = arith.decode_draw_state(packet)
            _draw(scene, binned.records[index], decoded[packet], color, depth, stencil,
                  has_stencil, (tx * size, ty * size, size))

    if count == 1:
        pixels = color[0].copy()
    else:
        pixels = arith.resolve([color[s] for s in range(count)], scene.color_format)
    return Rendered(count, color, depth, stencil, pixels)


def _draw(scene, rec, state, color, depth, stencil, has_stencil, clip=None):
    x0, x1 = rec["xmin"], rec["xmax"] + 1
    y0, y1 = rec["ymin"], rec["ymax"] + 1
    if clip is not None:
        left, top, size = clip
        x0, x1 = max(x0, left), min(x1, left + size)
        y0, y1 = max(y0, top), min(y1, top + size)
        if x0 >= x1 or y0 >= y1:
            return
    py, px = np.mgrid[y0:y1, x0:x1].astype(np.int64)
    shaded, discard = arith.shader_color_array(rec["handle"], px, py)

    for sample, (ox, oy) in enumerate(arith.sample_offsets(scene.msaa)):
        sx = 256 * px + ox
        sy = 256 * py + oy
        inside = np.ones(px.shape, dtype=bool)
        for k in range(3):
            inside &= arith.edge_value(rec, k, sx, sy, scene.msaa) >= 0
        if not inside.any():
            continue

        z = arith.depth_from_plane(arith.plane_value(rec, sx, sy, scene.msaa))
        if scene.depth_format == arith.ZFMT_D16:
            z = z >> 8

        # Early-depth draws test discarded pixels too and keep their updates
        tested = inside if state["early"] else inside & ~discard

        zbuf = depth[sample, y0:y1, x0:x1]
        sbuf = stencil[sample, y0:y1, x0:x1]
        cbuf = color[sample, y0:y1, x0:x1]
        # D16 has no stencil, so its stencil test always passes
        zs_state = state if has_stencil else dict(state, stencil_test=0)
        passed, new_z, new_s = arith.depth_stencil(zs_state, rec["facing"], z, zbuf, sbuf)
        zbuf[...] = np.where(tested, new_z, zbuf)
        if has_stencil:
            sbuf[...] = np.where(tested, new_s, sbuf)

        write = tested & passed & ~discard
        blended = arith.blend_color(shaded, cbuf, state, scene.color_format)
        cbuf[...] = np.where(write, blended, cbuf)


def framebuffer_rows(scene, pixels):
    """Expected bytes of every framebuffer row, as (address, bytes)."""
    if scene.color_format == arith.CFMT_RGB565:
        data = pixels.astype("<u2")
    else:
        data = pixels.astype("<u4")
    return [(scene.fb_base + y * scene.fb_pitch, data[y].tobytes())
            for y in range(scene.height)]
