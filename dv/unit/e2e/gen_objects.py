#!/usr/bin/env python3
"""hd_e2e unit test vectors, with every CRC from zlib."""

import argparse
import random
import struct
import zlib

KIND = {"ok": 0, "crc": 1, "counter": 2, "id": 3, "length": 4, "axi": 5}
SLOT_STREAMS = {4, 5, 6, 7, 9}
NUM_STREAMS = 10
HEADER_BYTES = 16


def make_object(data_id, counter, length, flags, payload, bad_crc=False):
    header = struct.pack("<IHHII", data_id, counter, length, flags, 0)
    crc = zlib.crc32(header + payload) & 0xFFFFFFFF
    if bad_crc:
        crc ^= 0x00010000
    return struct.pack("<IHHII", data_id, counter, length, flags, crc) + payload


class Stream:
    def __init__(self):
        self.data_id = 0
        self.window = 1
        self.cnt_en = 1
        self.ref = 0
        self.ref_valid = 0
        self.skip = 0


class Vectors:
    def __init__(self, bus_bytes, seed):
        self.bus = bus_bytes
        self.rng = random.Random(seed)
        self.lines = []
        self.streams = [Stream() for _ in range(NUM_STREAMS)]
        self.limit = 4

    def emit(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    def config(self, stream, data_id, window, cnt_en=1):
        st = self.streams[stream]
        st.data_id, st.window, st.cnt_en = data_id, window, cnt_en
        self.emit("S", stream, f"{data_id:08x}", window, cnt_en)

    def skip_limit(self, limit):
        self.limit = limit
        self.emit("L", limit)

    def resync(self, stream):
        st = self.streams[stream]
        st.ref_valid = 0
        st.skip = 0
        self.emit("R", stream)

    def clear(self):
        for st in self.streams:
            st.ref, st.ref_valid, st.skip = 0, 0, 0
        self.emit("X")

    def reset(self):
        for st in self.streams:
            st.ref, st.ref_valid, st.skip = 0, 0, 0
        self.emit("Y")

    def idle(self, cycles):
        self.emit("I", cycles)

    def drain(self):
        self.emit("D")

    def status(self, stream):
        st = self.streams[stream]
        self.emit("Q", stream, f"{st.ref:04x}", st.skip, st.ref_valid)

    def payload(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))

    # counter rule, applied once per object in arrival order
    def check(self, stream, obj, exp_len, skip_add, err_beats, drop_from=None):
        st = self.streams[stream]
        ref_before, ref_valid_before = st.ref, st.ref_valid
        data_id, counter, length, _, crc = struct.unpack("<IHHII", obj[:HEADER_BYTES])
        body = obj[:12] + b"\0\0\0\0" + obj[HEADER_BYTES:HEADER_BYTES + exp_len]
        crc_ok = (zlib.crc32(body) & 0xFFFFFFFF) == crc
        skip_before = st.skip
        skip = min(st.skip + skip_add, self.limit)
        diff = (counter - st.ref) & 0xFFFF
        in_window = 1 <= diff <= st.window + skip
        cnt_ok = (not st.cnt_en) or (not st.ref_valid) or in_window
        jump = st.cnt_en and st.ref_valid and diff != 0 and not in_window and diff < 0x8000
        id_ok = data_id == st.data_id
        len_ok = length == exp_len
        any_err = len(err_beats) > 0
        if any_err:
            kind = "axi"
        elif not crc_ok:
            kind = "crc"
        elif not id_ok:
            kind = "id"
        elif not len_ok:
            kind = "length"
        elif not cnt_ok:
            kind = "counter"
        else:
            kind = "ok"
        if kind == "ok" or (kind == "counter" and jump):
            st.ref = counter
            st.ref_valid = int(st.ref_valid or kind == "ok")
            final_skip = 0
        else:
            final_skip = min(skip + 1, self.limit)
        st.skip = final_skip

        header_err = 0 in err_beats
        header_fault = {
            "id": not header_err and not id_ok,
            "length": not header_err and not len_ok,
            "counter": not header_err and not cnt_ok,
            "crc": False,
            "resync": skip == self.limit and skip_before != self.limit,
        }
        last_fault = {
            "id": False,
            "length": False,
            "counter": False,
            "crc": not any_err and not crc_ok,
            "resync": final_skip == self.limit and skip != self.limit,
        }
        # a one-beat object raises the resync source where either step reaches the limit
        single_resync = header_fault["resync"] or last_fault["resync"]

        # a dropped read keeps what its header raised before the drop, and changes nothing after
        if drop_from is not None:
            quiet = dict.fromkeys(last_fault, False)
            last_fault = quiet
            single_resync = False
            st.ref, st.ref_valid = ref_before, ref_valid_before
            if drop_from == 0:
                header_fault = dict(quiet)
                st.skip = skip_before
            else:
                st.skip = skip
        return kind, header_fault, last_fault, single_resync

    def send(self, stream, obj, exp_len, land=0, skip_add=0, err_beats=(), gaps=None,
             drop_from=None):
        """Queue the expected verdict, faults and words of one object, then drive it."""
        beats = -(-(HEADER_BYTES + exp_len) // self.bus)
        kind, header_fault, last_fault, single_resync = self.check(
            stream, obj, exp_len, skip_add, set(err_beats), drop_from)
        if beats == 1:
            merged = {key: header_fault[key] or last_fault[key] for key in header_fault}
            merged["resync"] = single_resync
            self.fault(stream, merged)
        else:
            self.fault(stream, header_fault)
            self.fault(stream, last_fault)
        words = self.words(obj, exp_len)
        if stream not in SLOT_STREAMS:
            for addr, word in enumerate(words):
                self.emit("W", stream, land, addr, self.hex(word, self.bus))
        self.emit("V", stream, land, KIND[kind])

        image = obj[:HEADER_BYTES + exp_len].ljust(beats * self.bus, b"\0")
        for k in range(beats):
            # bytes past the object are not covered and may be anything
            chunk = bytearray(image[k * self.bus:(k + 1) * self.bus])
            if k == beats - 1:
                end = (HEADER_BYTES + exp_len) - k * self.bus
                for b in range(end, self.bus):
                    chunk[b] = self.rng.getrandbits(8)
            if k == drop_from:
                self.emit("T", stream, land, 1)
            self.beat(stream, land, exp_len, skip_add, k == 0, k == beats - 1,
                      k in err_beats, bytes(chunk))
            if gaps and k < beats - 1:
                self.idle(gaps)
        if drop_from is not None:
            self.emit("T", stream, land, 0)
        return kind, words

    def beat(self, stream, land, exp_len, skip_add, first, last, err, chunk):
        self.emit("B", stream, land, exp_len, skip_add, int(first), int(last), int(err),
                  self.hex(chunk, self.bus))

    def fault(self, stream, bits):
        if any(bits.values()):
            self.emit("F", int(bits["crc"]), int(bits["counter"]), int(bits["id"]),
                      int(bits["length"]), int(bits["resync"]), stream)

    def words(self, obj, exp_len):
        payload = obj[HEADER_BYTES:HEADER_BYTES + exp_len]
        count = -(-exp_len // self.bus)
        return [payload[k * self.bus:(k + 1) * self.bus].ljust(self.bus, b"\0")
                for k in range(count)]

    @staticmethod
    def hex(data, size):
        return f"{int.from_bytes(data, 'little'):0{2 * size}x}"

    def object(self, stream, counter, length, bad_crc=False, data_id=None, length_field=None):
        st = self.streams[stream]
        return make_object(st.data_id if data_id is None else data_id, counter & 0xFFFF,
                           length if length_field is None else length_field,
                           self.rng.getrandbits(32), self.payload(length), bad_crc)


def build(bus_bytes, slot_bytes):
    v = Vectors(bus_bytes, seed=bus_bytes)
    v.skip_limit(4)
    for s in range(NUM_STREAMS):
        v.config(s, 0x5EED0000 + s, 2)

    # every payload length modulo the bus width, on a landing stream and a slot
    counter = 100
    for length in range(0, 3 * bus_bytes + 4, 4):
        v.send(0, v.object(0, counter, length), length)
        counter += 1
    v.drain()
    v.status(0)
    for slot, length in ((0, bus_bytes + 4), (1, 2 * bus_bytes - 4), (0, 2 * bus_bytes + 12),
                         (1, slot_bytes)):
        v.emit("C", slot)
        counter_snap = 7 + length
        _, words = v.send(4, v.object(4, counter_snap, length), length, land=slot)
        v.drain()
        v.emit("O", slot, 1, KIND["ok"])
        for addr, word in enumerate(words):
            v.emit("K", slot, addr, v.hex(word, bus_bytes))
        v.emit("E", slot)
        v.resync(4)

    # counter window edges on stream 1, window 3
    v.config(1, 0x5EED0001, 3)
    v.send(1, v.object(1, 0xFFFE, 8), 8)
    v.send(1, v.object(1, 0x0001, 8), 8)
    v.send(1, v.object(1, 0x0004, 8), 8)
    v.send(1, v.object(1, 0x0008, 8), 8)
    v.send(1, v.object(1, 0x0008, 8), 8)
    v.send(1, v.object(1, 0x0007, 8), 8)
    v.send(1, v.object(1, 0x000C, 8), 8)
    v.send(1, v.object(1, 0x000B, 8, bad_crc=True), 8)
    v.send(1, v.object(1, 0x000F, 8), 8)
    v.send(1, v.object(1, 0x0012, 8), 8, skip_add=0)
    v.send(1, v.object(1, 0x0018, 8), 8, skip_add=3)
    v.send(1, v.object(1, 0x8020, 8), 8)
    v.send(1, v.object(1, 0x0019, 8), 8)
    v.drain()
    v.status(1)

    # id, length, crc and axi faults, then recovery within the skip count
    v.config(2, 0x5EED0002, 1)
    v.send(2, v.object(2, 10, 40), 40)
    v.send(2, v.object(2, 11, 40, data_id=0x0BAD0002), 40)
    v.send(2, v.object(2, 12, 40, length_field=44), 40)
    v.send(2, v.object(2, 13, 40, bad_crc=True), 40)
    v.send(2, v.object(2, 14, 40), 40, err_beats=(1,))
    v.send(2, v.object(2, 15, 40), 40, err_beats=(0,))
    v.send(2, v.object(2, 16, 40), 40)
    v.drain()
    v.status(2)

    # skip count to its limit, resync fault, host resync
    v.send(3, v.object(3, 1, 12), 12)
    for k in range(5):
        v.send(3, v.object(3, 2 + k, 12, bad_crc=True), 12)
    v.send(3, v.object(3, 40, 12), 12)
    v.drain()
    v.status(3)
    v.resync(3)
    v.status(3)
    v.send(3, v.object(3, 50, 12), 12)
    v.drain()
    v.status(3)

    # two streams interleaved beat by beat
    rng = v.rng
    for k in range(6):
        length_a = 4 * rng.randrange(bus_bytes // 4, 4 * bus_bytes // 4)
        length_b = 4 * rng.randrange(bus_bytes // 4, 4 * bus_bytes // 4)
        obj_a = v.object(0, counter, length_a, bad_crc=(k == 3))
        counter_b = 300 + k
        obj_b = v.object(8, counter_b, length_b)
        counter += 1
        interleave(v, (0, obj_a, length_a), (8, obj_b, length_b))
    v.drain()
    v.status(0)
    v.status(8)

    # next header in the cycle after the previous last beat, same stream
    v.resync(1)
    v.config(1, 0x5EED0001, 1)
    v.send(1, v.object(1, 0x0200, 4), 4)
    v.send(1, v.object(1, 0x0200, 4), 4)
    v.send(1, v.object(1, 0x0201, 4), 4)
    v.send(1, v.object(1, 0x0202, bus_bytes + 8), bus_bytes + 8)
    v.send(1, v.object(1, 0x0202, 4), 4)
    v.send(1, v.object(1, 0x0203, bus_bytes), bus_bytes, skip_add=1)
    v.send(1, v.object(1, 0x0205, 4), 4)
    v.send(1, v.object(1, 0x0206, 4, bad_crc=True), 4)
    v.send(1, v.object(1, 0x0207, 4), 4)
    v.drain()
    v.status(1)

    # a stale object that was never read commits, the next fresh one realigns
    v.config(2, 0x5EED0002, 1)
    v.resync(2)
    v.send(2, v.object(2, 20, 8), 8)
    v.send(2, v.object(2, 21, 8), 8, skip_add=1)
    v.send(2, v.object(2, 23, 8), 8)
    v.send(2, v.object(2, 24, 8), 8)

    # a jump that fails on an error beat, its replay, then the fresh objects
    jumped = v.object(2, 28, 8)
    v.send(2, jumped, 8, err_beats=(0,))
    v.send(2, jumped, 8)
    v.send(2, v.object(2, 30, 8), 8)
    v.send(2, v.object(2, 31, 8), 8)
    v.drain()
    v.status(2)

    # counter check disabled, as on the self-test stream
    v.config(9, 0x5EED0009, 1, cnt_en=0)
    for k in range(3):
        v.emit("C", 0)
        _, words = v.send(9, v.object(9, 77, 2 * bus_bytes), 2 * bus_bytes, land=0)
        v.drain()
        v.emit("O", 0, 1, KIND["ok"])
        for addr, word in enumerate(words[:2]):
            v.emit("K", 0, addr, v.hex(word, bus_bytes))
        v.emit("E", 0)

    # failed snapshot leaves its slot done with the fault kind
    v.emit("C", 1)
    v.send(5, v.object(5, 1, 3 * bus_bytes, bad_crc=True), 3 * bus_bytes, land=1)
    v.drain()
    v.emit("O", 1, 1, KIND["crc"])
    v.emit("E", 1)

    # engine clear in mid-object, then a first object on the same stream
    v.emit("C", 0)
    v.send(6, v.object(6, 5, 8), 8)
    v.drain()
    v.emit("E", 0)
    v.emit("C", 1)
    obj = v.object(7, 9, 3 * bus_bytes)
    v.beat(7, 1, 3 * bus_bytes, 0, True, False, False, obj[:bus_bytes])
    v.idle(2)
    v.clear()
    v.idle(8)
    v.status(6)
    v.emit("G", 1)
    v.emit("C", 1)
    _, words = v.send(7, v.object(7, 11, bus_bytes), bus_bytes, land=1)
    v.drain()
    v.emit("O", 1, 1, KIND["ok"])
    v.emit("K", 1, 0, v.hex(words[0], bus_bytes))
    v.emit("E", 1)

    dropped_reads(v)
    skip_limit_reached(v, bus_bytes)

    # random interleaving of five streams with faults
    random_traffic(v, 60)

    # reset in mid-object, then traffic right after it
    v.emit("C", 0)
    obj = v.object(4, 3, 2 * bus_bytes)
    v.beat(4, 0, 2 * bus_bytes, 0, True, False, False, obj[:bus_bytes])
    v.reset()
    v.emit("G", 0)
    v.send(0, v.object(0, 500, bus_bytes), bus_bytes)
    v.send(0, v.object(0, 500, 4), 4)
    v.drain()
    v.status(0)

    # short and long records mixed, crc from zlib
    kinds = ["short"] * 12 + ["ok"] * 6 + ["singular", "none"]
    rng.shuffle(kinds)
    for kind in kinds:
        if kind == "short":
            short_record(v, rng)
        else:
            long_record(v, rng, bus_bytes, kind)
    v.emit("Z")
    return v.lines


def short_record(v, rng):
    header = struct.pack("<IHHII", rng.getrandbits(32), rng.getrandbits(16), 48,
                         rng.getrandbits(32), rng.getrandbits(32))
    payload = bytes(rng.getrandbits(8) for _ in range(48))
    record = bytearray(header + payload)
    record[12:16] = b"\0\0\0\0"
    crc = zlib.crc32(bytes(record)) & 0xFFFFFFFF
    record[12:16] = struct.pack("<I", crc)
    cmd = (rng.getrandbits(2) << 44) | (rng.getrandbits(4) << 40) | rng.getrandbits(40)
    v.emit("P", f"{cmd:012x}", Vectors.hex(header + payload, 64), Vectors.hex(bytes(record), 64))


def long_record(v, rng, bus_bytes, kind):
    """A weights record: random weights in every entry of the largest build, of which the build
    lays out its own angles and channels, and none of them unless the status is ok."""
    angles, channels = (4, 16) if bus_bytes == 32 else (3, 8)
    status = {"none": 0, "ok": 1, "singular": 2}[kind]
    exponents = [rng.getrandbits(8) for _ in range(4)]
    weights = [[rng.getrandbits(32) for _ in range(16)] for _ in range(4)]
    packed = status << 2080
    for k in range(4):
        packed |= exponents[k] << (2048 + 8 * k)
        for n in range(16):
            packed |= weights[k][n] << (32 * (16 * k + n))

    total = 64 + 4 * angles * (1 + channels)
    header = struct.pack("<IHHII", rng.getrandbits(32), rng.getrandbits(16),
                         rng.getrandbits(16), rng.getrandbits(32), rng.getrandbits(32))
    payload = bytes(rng.getrandbits(8) for _ in range(48))
    body = bytearray()
    for k in range(angles):
        body += struct.pack("<I", exponents[k])
        for n in range(channels):
            body += struct.pack("<I", weights[k][n])
    if status != 1:
        body = bytearray(len(body))
    record = bytearray(header + payload) + body
    record[6:8] = struct.pack("<H", total - 16)
    record[12:16] = b"\0\0\0\0"
    crc = zlib.crc32(bytes(record)) & 0xFFFFFFFF
    record[12:16] = struct.pack("<I", crc)
    assert len(record) == total
    beats = -(-total // bus_bytes)
    record += bytes(beats * bus_bytes - total)
    cmd = (1 << 46) | (rng.getrandbits(2) << 44) | (rng.getrandbits(4) << 40) | \
        (rng.getrandbits(31) << 9)
    v.emit("N", f"{cmd:012x}", Vectors.hex(header + payload, 64), f"{packed:0521x}",
           Vectors.hex(bytes(record[:64]), 64), Vectors.hex(bytes(record[64:]), len(record) - 64))


def dropped_reads(v):
    """Descriptor reads dropped by a DESC_CONS write while outstanding."""
    length = 48
    v.resync(0)
    v.config(0, 0x5EED0000, 1)
    v.send(0, v.object(0, 600, length), length, land=0)
    v.send(0, v.object(0, 601, length), length, land=1, drop_from=0)
    v.send(0, v.object(0, 602, length, bad_crc=True), length, land=1, drop_from=0)
    v.send(0, v.object(0, 601, length, data_id=0x0BAD0000), length, land=1, drop_from=0)
    v.drain()
    v.status(0)

    # the slot read again after the drop commits
    v.send(0, v.object(0, 601, length), length, land=0)

    # a header checked before the drop keeps its counter fault, and its jump is not taken
    v.send(0, v.object(0, 700, length), length, land=1, drop_from=1)
    v.drain()
    v.status(0)
    v.send(0, v.object(0, 602, length), length, land=0)
    v.drain()

    # a read dropped after a RESYNC leaves the reference invalid, so any counter passes next
    v.resync(0)
    v.send(0, v.object(0, 900, length), length, land=1, drop_from=0)
    v.drain()
    v.status(0)
    v.send(0, v.object(0, 602, length), length, land=0)
    v.drain()
    v.status(0)


def skip_limit_reached(v, bus_bytes):
    """The resync source fires once, where an object or a skipped job brings the count to the
    limit, also after SKIP_LIMIT is lowered below the count."""
    stream, slot = 6, 0
    start = len(v.lines)

    def snapshot(counter, length=8, **options):
        v.emit("C", slot)
        v.send(stream, v.object(stream, counter, length, bad_crc=options.pop("bad_crc", False)),
               length, land=slot, **options)
        v.drain()
        v.emit("E", slot)

    v.skip_limit(4)
    v.resync(stream)
    v.config(stream, 0x5EED0006, 1)
    snapshot(10)
    snapshot(12, skip_add=4)
    v.status(stream)
    snapshot(14, skip_add=3, bad_crc=True)
    snapshot(15, length=2 * bus_bytes, bad_crc=True)
    snapshot(16, skip_add=2, bad_crc=True)
    v.status(stream)
    snapshot(17, length=2 * bus_bytes)
    snapshot(19, length=2 * bus_bytes, skip_add=3, bad_crc=True)
    v.skip_limit(2)
    snapshot(20, bad_crc=True)
    snapshot(21, bad_crc=True)
    v.status(stream)
    snapshot(20)
    v.status(stream)
    v.skip_limit(4)

    resyncs = [line for line in v.lines[start:]
               if line.startswith("F") and line.split()[5:] == ["1", str(stream)]]
    assert len(resyncs) == 4, resyncs


def interleave(v, *objects, shuffle=False):
    """Send objects of different streams with their beats interleaved."""
    plans = []
    for stream, obj, length, *extra in objects:
        options = extra[0] if extra else {}
        saved = v.lines
        v.lines = []
        v.send(stream, obj, length, **options)
        plans.append(v.lines)
        v.lines = saved
    beats = [[line for line in plan if line.startswith("B")] for plan in plans]
    for plan in plans:
        v.lines.extend(line for line in plan if not line.startswith("B"))
    while any(beats):
        order = [queue for queue in beats if queue]
        if shuffle:
            queue = v.rng.choice(order)
            v.lines.append(queue.pop(0))
            if v.rng.random() < 0.1:
                v.idle(1)
        else:
            for queue in order:
                v.lines.append(queue.pop(0))


def random_traffic(v, rounds):
    streams = [0, 1, 2, 3, 8]
    counters = {s: 1000 * (s + 1) for s in streams}
    for s in streams:
        v.resync(s)
        v.config(s, 0x5EED0000 + s, 2)
    for _ in range(rounds):
        picked = v.rng.sample(streams, v.rng.randrange(2, len(streams) + 1))
        objects = []
        for s in picked:
            length = 4 * v.rng.randrange(0, 4 * v.bus // 4)
            roll = v.rng.random()
            step = 0 if roll < 0.05 else (3 if roll < 0.1 else 1)
            counters[s] = (counters[s] + step) & 0xFFFF
            obj = v.object(s, counters[s], length, bad_crc=0.1 <= roll < 0.2)
            beats = -(-(HEADER_BYTES + length) // v.bus)
            options = {"skip_add": 1 if 0.2 <= roll < 0.25 else 0}
            if 0.25 <= roll < 0.3:
                options["err_beats"] = (v.rng.randrange(beats),)
            objects.append((s, obj, length, options))
        interleave(v, *objects, shuffle=True)
    v.drain()
    for s in streams:
        v.status(s)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", choices=("large", "small"))
    parser.add_argument("out")
    args = parser.parse_args()
    bus_bytes, slot_bytes = (32, 4096) if args.build == "large" else (16, 1024)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(build(bus_bytes, slot_bytes)) + "\n")


if __name__ == "__main__":
    main()
