#!/usr/bin/env python3
# ============================================================================
# tb_vcd.py : handshakes on hy_tbr_top wires from a VCD
# ============================================================================

import argparse
import sys


def layouts(small):
    quad_w = 3 if small else 4
    buf_w = 2 if small else 1
    tag_w = 7 if small else 8
    tile = [("ty", 8), ("tx", 8)]
    info = tile + [("buf", buf_w), ("seq", 8), ("reload", 1), ("spill", 1), ("store_ds", 1)]
    record = [("rseq", 32), ("state_id", 8), ("v2", 72), ("v1", 72), ("v0", 72)]
    quad = ([("end", 1), ("first", 1)] + info +
            [("qx", quad_w), ("qy", quad_w), ("cov", 16), ("z", 384), ("state", 6),
             ("back", 1), ("rec_off", 32), ("blk_first", 1), ("blk_last", 1)])
    return {
        "bin": [("rec_valid", 1)] + record +
               [("ent_valid", 2), ("ent_group", 2), ("ent1", 16), ("ent0", 16), ("tri_last", 1)],
        "work": [("end", 1), ("first", 1)] + info + record + [("rec_off", 32)],
        "quad": quad,
        "tquad": quad + [("tag", tag_w), ("late", 1)],
        "ready": [("tag", tag_w), ("late", 1), ("buf", buf_w), ("qx", quad_w), ("qy", quad_w),
                  ("state", 6), ("back", 1), ("cov", 16), ("z", 384), ("shader_z", 96),
                  ("discard", 4), ("color", 256)],
        "blend": [("tag", tag_w), ("buf", buf_w), ("qx", quad_w), ("qy", quad_w), ("state", 6),
                  ("cov", 16), ("color", 256)],
        "info": info,
        "clear": tile + [("store_ds", 1)],
        "axi_a": [("addr", 40), ("len", 8)],
    }


# Channel: valid, ready (or None), payload, layout, and the element count
# (0 for one per shader lane, else that many; the AXI client arrays hold
# one element per client)
CHANNELS = {
    "bin": ("bin_valid", "bin_ready", "bin", "bin", 1),
    "work": ("work_valid", "work_ready", "work", "work", 1),
    "clear": ("clear_valid", "clear_ready", "clear_tile", "clear", 1),
    "quad": ("quad_valid", "quad_ready", "quad", "quad", 0),
    "tquad": ("tquad_valid", "tquad_ready", "tquad", "tquad", 0),
    "early": ("early_valid", "early_ready", "early", "tquad", 0),
    "ready": ("rdy_valid", "rdy_ready", "rdy", "ready", 0),
    "blend": ("blend_valid", "blend_ready", "blend", "blend", 0),
    "tile_start": ("tile_start_valid", None, "tile_start", "info", 1),
    "tile_end": ("tile_end_valid", None, "tile_end", "info", 1),
    "buf_free": ("buf_free_valid", None, "buf_free_id", None, 1),
    "tile_done": ("tile_done", None, None, None, 1),
    "retire": ("retire_valid", None, "retire_tag", None, 0),
    "cl_ar": ("cl_ar_valid", "cl_ar_ready", "cl_ar", "axi_a", 3),
    "cl_aw": ("cl_aw_valid", "cl_aw_ready", "cl_aw", "axi_a", 3),
}

HIDDEN = {"z", "shader_z", "color", "v0", "v1", "v2"}


def parse(path, wanted):
    """Yield (time, values) at every timestamp for the wanted top-level names."""
    ids = {}
    scope = []
    values = {}
    with open(path) as vcd:
        for line in vcd:
            line = line.strip()
            if line.startswith("$scope"):
                scope.append(line.split()[2])
            elif line.startswith("$upscope"):
                scope.pop()
            elif line.startswith("$var"):
                parts = line.split()
                name = parts[4]
                if len(scope) >= 1 and scope[-1] == "hy_tbr_top" and name in wanted:
                    ids.setdefault(parts[3], []).append(name)
            elif line.startswith("$enddefinitions"):
                break
        time = 0
        for line in vcd:
            line = line.strip()
            if not line:
                continue
            if line[0] == "#":
                yield time, values
                time = int(line[1:])
            elif line[0] == "b":
                bits, code = line[1:].split()
                for name in ids.get(code, []):
                    values[name] = int(bits.replace("x", "0").replace("z", "0"), 2)
            elif line[0] in "01xz":
                for name in ids.get(line[1:], []):
                    values[name] = 1 if line[0] == "1" else 0
        yield time, values


def decode(value, layout):
    fields = []
    position = sum(width for _, width in layout)
    for name, width in layout:
        position -= width
        field = (value >> position) & ((1 << width) - 1)
        if name not in HIDDEN:
            fields.append("%s=%s" % (name, hex(field) if width > 8 else field))
    return " ".join(fields)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("vcd")
    parser.add_argument("--small", action="store_true")
    parser.add_argument("--channels", default=",".join(c for c in CHANNELS if not c.startswith("cl_")))
    parser.add_argument("--from-clock", type=int, default=0)
    parser.add_argument("--to-clock", type=int, default=1 << 62)
    arguments = parser.parse_args()

    chosen = arguments.channels.split(",")
    lanes = 1 if arguments.small else 2
    shapes = layouts(arguments.small)
    wanted = set()
    for channel in chosen:
        valid, ready, payload, _, _ = CHANNELS[channel]
        wanted.update(name for name in (valid, ready, payload) if name)

    for time, values in parse(arguments.vcd, wanted):
        if time // 2 > arguments.to_clock:
            break
        if time % 2 or time // 2 < arguments.from_clock:
            continue
        for channel in chosen:
            valid, ready, payload, layout, single = CHANNELS[channel]
            if values.get(valid, 0) == 0 or (ready and not values.get(ready, 0)):
                continue
            count = single if single else lanes
            data = values.get(payload, 0) if payload else 0
            width = sum(w for _, w in shapes[layout]) if layout else 0
            for lane in range(count):
                if not (values[valid] >> lane) & 1:
                    continue
                if layout:
                    text = decode((data >> (lane * width)) & ((1 << width) - 1), shapes[layout])
                elif payload:
                    text = "value=%d" % (data if single == 1 else (data >> (8 * lane)) & 0xFF)
                else:
                    text = ""
                print("%8d %-10s lane %d %s" % (time // 2, channel, lane, text))


if __name__ == "__main__":
    sys.exit(main())
