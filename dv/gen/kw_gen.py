#!/usr/bin/env python3
"""Stimulus generator"""

import argparse
import math
import os
import random
import sys

from scapy.all import IP, UDP, Dot1Q, Ether, IPOption, Raw

BEAT = 16
MIN_MSG = 16
MAX_MSGS = 8
DESCS = 16
TYPES = 16


class Framing:
    def __init__(self, hdr_len=0, len_offset=0, len_wide=1, len_be=1, len_adjust=0, type_offset=2):
        self.hdr_len = hdr_len
        self.len_offset = len_offset
        self.len_wide = len_wide
        self.len_be = len_be
        self.len_adjust = len_adjust
        self.type_offset = type_offset

    def line(self):
        return "%d %d %d %d %d %d" % (self.hdr_len, self.len_offset, self.len_wide, self.len_be,
                                      self.len_adjust, self.type_offset)

    def header_bytes(self):
        used = {self.type_offset, self.len_offset}
        if self.len_wide:
            used.add(self.len_offset + 1)
        return used


class Desc:
    def __init__(self, offset, length, big_endian=0, signed=0):
        self.offset = offset
        self.length = length
        self.big_endian = big_endian
        self.signed = signed

    @property
    def end(self):
        return self.offset + self.length - 1


class Layout:
    def __init__(self, code, key, trigger, descs):
        self.code = code
        self.key = key
        self.trigger = trigger
        self.descs = descs  # index -> Desc

    @property
    def key_end(self):
        return self.descs[self.key].end

    @property
    def trigger_end(self):
        return self.descs[self.trigger].end


class Feed:
    def __init__(self):
        self.framing = Framing()
        self.filters = []
        self.types = {}
        self.insts = {}
        self.initial_insts = None
        self.options = {}

    def write(self, path):
        with open(path, "w") as out:
            out.write("# Kawau-GBDT feed definition\n")
            out.write("framing %s\n" % self.framing.line())
            for k, (en, pen, gen, port, group) in enumerate(self.filters):
                out.write("filter %d %d %d %d %d 0x%08x\n" % (k, en, pen, gen, port, group))
            for t in sorted(self.types):
                lay = self.types[t]
                out.write("type %d 0x%02x %d %d\n" % (t, lay.code, lay.key, lay.trigger))
                for d in sorted(lay.descs):
                    ds = lay.descs[d]
                    out.write("desc %d %d %d %d %d %d\n" % (t, d, ds.offset, ds.length, ds.big_endian,
                                                           ds.signed))
            insts = self.initial_insts if self.initial_insts is not None else self.insts
            for i in sorted(insts):
                out.write("inst %d 0x%016x\n" % (i, insts[i]))
            for name in sorted(self.options):
                out.write("option %s %s\n" % (name, self.options[name]))


class Stimulus:
    def __init__(self, rng, feed):
        self.rng = rng
        self.feed = feed
        self.lines = []
        self.timestamp = rng.randrange(1 << 40)
        self.frames = 0
        self.messages = 0

    # Frame building
    def frame(self, data, gap=0, fcs=0, actions=()):
        for act in actions:
            self.lines.append(act)
        self.timestamp += self.rng.randrange(1, 5000)
        self.lines.append("frame %d %d 0x%016x %s" % (gap, fcs, self.timestamp, bytes(data).hex()))
        self.frames += 1

    def copy(self, port, start, data, fcs=0):
        # One line's copy of a datagram, with the edge of its first beat after the traffic starts
        self.timestamp += self.rng.randrange(1, 5000)
        self.lines.append("copy %d %d %d 0x%016x %s" % (port, start, fcs, self.timestamp, bytes(data).hex()))
        self.frames += 1

    def register(self, at, name, index, value):
        self.lines.append("reg %d %s %d 0x%08x" % (at, name, index, value))

    def framing(self, framing):
        self.feed_framing = framing
        self.lines.append("framing %s" % framing.line())

    def write(self, path):
        with open(path, "w") as out:
            out.write("# Kawau-GBDT frames\n")
            for line in self.lines:
                out.write(line + "\n")


# Filter setup
ACCEPT_PORT = 30001
ACCEPT_GROUP = 0xEF010101
GROUP_PORT = 30002
GROUP_ONLY = 0xEF010202


def default_filters():
    filters = [(0, 0, 0, 0, 0)] * 16
    filters[0] = (1, 1, 0, ACCEPT_PORT, 0)
    filters[3] = (1, 1, 1, GROUP_PORT, ACCEPT_GROUP)
    filters[9] = (1, 0, 1, 0, GROUP_ONLY)
    filters[12] = (0, 1, 0, 40000, 0)
    return filters


def accepted_destination(rng):
    pick = rng.randrange(3)
    if pick == 0:
        return ACCEPT_PORT, rng.choice([0x0A000001, ACCEPT_GROUP, 0xEF7F0001])
    if pick == 1:
        return GROUP_PORT, ACCEPT_GROUP
    return rng.choice([1234, 40000, ACCEPT_PORT]), GROUP_ONLY


def rejected_destination(rng):
    return rng.choice([(40000, 0x0A000002), (GROUP_PORT, 0xEF010103), (30003, ACCEPT_GROUP - 1)])


def ip_text(value):
    return "%d.%d.%d.%d" % ((value >> 24) & 255, (value >> 16) & 255, (value >> 8) & 255, value & 255)


def build_frame(rng, payload, dport=ACCEPT_PORT, dst=ACCEPT_GROUP, vlan=None, options=0,
                bad_checksum=False, fragment=None, udp_len=None, pad=0, truncate=None,
                ethertype=None, double_tag=False, protocol=None, version=None):
    """Return the frame bytes of one UDP datagram."""
    ether = Ether(dst="01:00:5e:01:01:01", src="02:00:00:00:00:01")
    layers = ether
    if double_tag:
        layers = layers / Dot1Q(vlan=7) / Dot1Q(vlan=8)
    elif vlan is not None:
        layers = layers / Dot1Q(vlan=vlan, prio=rng.randrange(8))
    ip_args = dict(src="10.0.0.9", dst=ip_text(dst), ttl=rng.randrange(1, 256),
                   id=rng.randrange(1 << 16))
    if options:
        ip_args["options"] = [IPOption(b"\x01" * (4 * options))]
    if fragment == "mf":
        ip_args["flags"] = "MF"
    elif fragment == "offset":
        ip_args["frag"] = rng.randrange(1, 1 << 13)
    if protocol is not None:
        ip_args["proto"] = protocol
    ip = IP(**ip_args)
    udp_args = dict(sport=rng.randrange(1024, 65536), dport=dport)
    if udp_len is not None:
        udp_args["len"] = udp_len
    pkt = layers / ip / UDP(**udp_args) / Raw(bytes(payload))
    data = bytearray(bytes(pkt))
    if ethertype is not None:
        data[12] = ethertype >> 8
        data[13] = ethertype & 255
    ip_start = 14 + (4 if vlan is not None and not double_tag else 0)
    if version is not None:
        data[ip_start] = (version << 4) | (data[ip_start] & 15)
    if bad_checksum:
        data[ip_start + 10] ^= 1 + rng.randrange(255)
    data += bytes(rng.randrange(256) for _ in range(pad))
    if truncate is not None:
        data = data[:truncate]
    return data


def payload_offset(vlan=None, options=0):
    return 14 + (4 if vlan is not None else 0) + 20 + 4 * options + 8


# Type layouts
def lanes_ok(descs, index):
    """Check that descriptor index always finds a lane, at any alignment."""
    end = descs[index].end
    earlier = 0
    for d, ds in descs.items():
        if d == index:
            continue
        if end - 15 <= ds.end < end or (ds.end == end and d < index):
            earlier += 1
    return earlier <= 3


def random_layout(rng, code, framing, trigger_end=None, key_len=None, extra=None, max_offset=48):
    """Draw one type layout that passes the ARM checks and always delivers key and trigger."""
    reserved = framing.header_bytes() | {0, 1, 2, 3}
    low = max(reserved) + 1
    for _ in range(1000):
        te = trigger_end if trigger_end is not None else rng.choice([15, 15, rng.randrange(15, 40)])
        tl = min(rng.randrange(1, 9), te - low + 1)
        trigger = Desc(te - tl + 1, tl, rng.randrange(2), rng.randrange(2))
        kl = key_len if key_len is not None else rng.choice([2, 4, 8, 8])
        room = trigger.offset - low
        if room < 1:
            continue
        kl = min(kl, room)
        ke = rng.randrange(low + kl - 1, trigger.offset)
        key = Desc(ke - kl + 1, kl, rng.randrange(2), rng.randrange(2))
        indices = list(range(DESCS))
        rng.shuffle(indices)
        descs = {indices[0]: key, indices[1]: trigger}
        count = extra if extra is not None else rng.randrange(2, 14)
        for d in indices[2:2 + count]:
            length = rng.randrange(1, 9)
            offset = rng.randrange(low - 2 if low > 2 else 0, max_offset)
            offset = max(offset, framing.type_offset - length + 1, 0)
            descs[d] = Desc(offset, length, rng.randrange(2), rng.randrange(2))
        if lanes_ok(descs, indices[0]) and lanes_ok(descs, indices[1]):
            return Layout(code, indices[0], indices[1], descs)
    raise RuntimeError("no layout found")


# Message building
def field_value(rng, desc):
    bits = 8 * desc.length
    pick = rng.randrange(10)
    if pick < 4:
        value = rng.randrange(-3000, 3000)
    elif pick < 7:
        value = rng.randrange(0, 70000)
    else:
        value = rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1))
    return value & ((1 << bits) - 1)


def put_field(msg, desc, value):
    raw = value.to_bytes(desc.length, "big" if desc.big_endian else "little")
    for i, b in enumerate(raw):
        if desc.offset + i < len(msg):
            msg[desc.offset + i] = b


def build_message(rng, feed, framing, layout, length, key, code=None, values=None):
    """Return message bytes with the type byte, length field and key in place."""
    msg = bytearray(rng.randrange(256) for _ in range(length))
    if layout is not None:
        for d, desc in layout.descs.items():
            if d == layout.key:
                continue
            value = values[d] if values and d in values else field_value(rng, desc)
            put_field(msg, desc, value)
        put_field(msg, layout.descs[layout.key], key & ((1 << (8 * layout.descs[layout.key].length)) - 1))
    declared = length - framing.len_adjust
    if framing.len_wide:
        raw = declared.to_bytes(2, "big" if framing.len_be else "little")
        msg[framing.len_offset] = raw[0]
        msg[framing.len_offset + 1] = raw[1]
    else:
        msg[framing.len_offset] = declared & 255
    msg[framing.type_offset] = layout.code if code is None else code
    return msg


def unused_code(feed):
    used = {lay.code for lay in feed.types.values()}
    code = 0x7F
    while code in used:
        code = (code + 1) & 255
    return code


class Profile:
    """Shared drawing helpers for all tests."""

    def __init__(self, rng, feed, stim):
        self.rng = rng
        self.feed = feed
        self.stim = stim
        self.framing = feed.framing

    def key_for(self, layout, miss=False):
        bits = 8 * layout.descs[layout.key].length
        fitting = [(i, k) for i, k in self.feed.insts.items() if k < (1 << bits)]
        if miss or not fitting:
            while True:
                key = self.rng.randrange(1 << bits)
                if key not in self.feed.insts.values():
                    return key
        return self.rng.choice(fitting)[1]

    def message(self, t=None, kind="decision", length=None):
        rng = self.rng
        if t is None:
            t = rng.choice(sorted(self.feed.types))
        layout = self.feed.types[t]
        te = layout.trigger_end
        ke = layout.key_end
        if length is None:
            if kind == "flagged" and te >= MIN_MSG:
                length = rng.randrange(max(MIN_MSG, ke + 1), te + 1)
            elif kind == "nokey" and ke >= MIN_MSG:
                length = rng.randrange(MIN_MSG, ke + 1)
            else:
                length = rng.choice([te + 1, te + 1 + rng.randrange(20), max(te + 1, rng.randrange(16, 64))])
        key = self.key_for(layout, miss=(kind == "miss"))
        code = unused_code(self.feed) if kind == "unknown" else None
        self.stim.messages += 1
        return build_message(rng, self.feed, self.framing, layout, length, key, code=code)

    def mixed_message(self):
        pick = self.rng.randrange(100)
        if pick < 70:
            return self.message()
        if pick < 78:
            return self.message(kind="miss")
        if pick < 84:
            return self.message(kind="unknown")
        if pick < 92:
            return self.message(kind="flagged")
        return self.message(kind="nokey")

    def datagram(self, messages, remnant=0, header=None):
        hdr = header if header is not None else bytes(self.rng.randrange(256)
                                                    for _ in range(self.framing.hdr_len))
        body = bytearray(hdr)
        for msg in messages:
            body += msg
        if remnant:
            body += bytes(self.rng.randrange(256) for _ in range(remnant))
        return body

    def frame(self, payload, gap=0, fcs=0, actions=(), **kw):
        if "dport" not in kw:
            kw["dport"], kw["dst"] = accepted_destination(self.rng)
        data = build_frame(self.rng, payload, **kw)
        self.stim.frame(data, gap=gap, fcs=fcs, actions=actions)
        return data


def base_feed(rng, n_types=4, framing=None, n_insts=40, key_len=None, trigger_end=None, extra=None):
    feed = Feed()
    feed.framing = framing or Framing(hdr_len=rng.randrange(0, 12), type_offset=2)
    feed.filters = default_filters()
    codes = rng.sample(range(1, 0x70), n_types)
    slots = sorted(rng.sample(range(TYPES), n_types))
    for t, code in zip(slots, codes):
        feed.types[t] = random_layout(rng, code, feed.framing, trigger_end=trigger_end, key_len=key_len,
                                      extra=extra)
    indices = rng.sample(range(256), n_insts)
    for n, i in enumerate(indices):
        feed.insts[i] = rng.randrange(1 << 16) if n % 2 == 0 else rng.randrange(1 << 64)
    # Two entries with one key: the lower index must win
    if n_insts >= 4:
        low, high = sorted(indices[:2])
        feed.insts[high] = feed.insts[low]
    return feed


# Test profiles
def gen_smoke(rng):
    feed = base_feed(rng, n_types=1, n_insts=4)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    t = next(iter(feed.types))
    prof.frame(prof.datagram([prof.message(t)]), gap=4)
    return feed, stim


def random_frames(prof, count, kinds=True, fcs_rate=0):
    rng = prof.rng
    for _ in range(count):
        pick = rng.randrange(100) if kinds else 99
        fcs = 1 if rng.randrange(100) < fcs_rate else 0
        vlan = rng.choice([None, None, rng.randrange(4096)])
        options = rng.choice([0, 0, rng.randrange(1, 11)])
        n_msgs = rng.choice([1, 2, 3, rng.randrange(1, 9), 8])
        msgs = [prof.mixed_message() if kinds else prof.message() for _ in range(n_msgs)]
        if pick < 3:
            # Runt
            prof.stim.frame(bytes(rng.randrange(256) for _ in range(rng.randrange(1, 17))), fcs=fcs)
        elif pick < 6:
            prof.frame(prof.datagram(msgs), fcs=fcs, bad_checksum=True, vlan=vlan, options=options)
        elif pick < 8:
            prof.frame(prof.datagram(msgs), fcs=fcs, fragment=rng.choice(["mf", "offset"]), vlan=vlan)
        elif pick < 10:
            dport, dst = rejected_destination(rng)
            prof.frame(prof.datagram(msgs), fcs=fcs, dport=dport, dst=dst, vlan=vlan, options=options)
        elif pick < 11:
            prof.frame(prof.datagram(msgs), fcs=fcs, ethertype=0x86DD)
        elif pick < 12:
            prof.frame(prof.datagram(msgs), fcs=fcs, double_tag=True)
        elif pick < 13:
            prof.frame(prof.datagram(msgs), fcs=fcs, protocol=6, vlan=vlan)
        elif pick < 14:
            prof.frame(prof.datagram(msgs), fcs=fcs, version=6)
        elif pick < 18:
            # Truncated datagram
            data_len = payload_offset(vlan, options) + len(prof.datagram(msgs))
            cut = rng.randrange(max(payload_offset(vlan, options) - 10, 17), data_len)
            prof.frame(prof.datagram(msgs), fcs=fcs, vlan=vlan, options=options, truncate=cut)
        elif pick < 22:
            # Short remnant or ninth message
            extra = [prof.message() for _ in range(max(0, 9 - n_msgs))] if rng.randrange(2) else []
            prof.frame(prof.datagram(msgs + extra, remnant=rng.randrange(1, 16)), fcs=fcs, vlan=vlan,
                       options=options)
        elif pick < 25:
            # Declared length under 16 ends delineation
            bad = bytearray(prof.message())
            declared = rng.randrange(0, MIN_MSG) - prof.framing.len_adjust
            fr = prof.framing
            if fr.len_wide:
                raw = (declared & 0xFFFF).to_bytes(2, "big" if fr.len_be else "little")
                bad[fr.len_offset] = raw[0]
                bad[fr.len_offset + 1] = raw[1]
            else:
                bad[fr.len_offset] = declared & 255
            prof.frame(prof.datagram(msgs[:3] + [bad] + msgs[3:]), fcs=fcs, vlan=vlan)
        elif pick < 30:
            prof.frame(prof.datagram(msgs), fcs=fcs, vlan=vlan, options=options, pad=rng.randrange(1, 40))
        else:
            prof.frame(prof.datagram(msgs), fcs=fcs, vlan=vlan, options=options)


def gen_random(rng):
    type_offset = rng.randrange(0, 6)
    len_offset = rng.choice([o for o in range(0, 6) if o != type_offset and o + 1 != type_offset])
    wide = rng.randrange(2)
    framing = Framing(hdr_len=rng.randrange(0, 20), len_offset=len_offset, len_wide=wide,
                      len_be=rng.randrange(2), len_adjust=rng.randrange(-4, 9), type_offset=type_offset)
    feed = base_feed(rng, n_types=rng.randrange(3, 9), framing=framing)
    # Give most features thresholds, which a reduced pool otherwise leaves to a few long runs
    feed.options["spread_pool"] = 1
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    random_frames(prof, 300, kinds=True, fcs_rate=5)
    return feed, stim


def gen_sweep(rng, rate=False, beats=0):
    framing = Framing(hdr_len=0, len_offset=0, len_wide=1, len_be=1, type_offset=2)
    feed = Feed()
    feed.framing = framing
    feed.filters = default_filters()
    for t, code in enumerate([0x21, 0x35]):
        feed.types[t] = random_layout(rng, code, Framing(len_offset=1, type_offset=0), trigger_end=15,
                                      extra=2, max_offset=12)
    for n, i in enumerate(rng.sample(range(256), 16)):
        feed.insts[i] = rng.randrange(1 << 16)
    feed.options["idle_max"] = 0
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    if rate:
        framing.hdr_len = (0 - 42) % BEAT
        # Frames back to back, every payload beat full of 16-byte messages
        sent = 0
        while sent < beats:
            msgs = [prof.message(length=16) for _ in range(MAX_MSGS)]
            data = prof.frame(prof.datagram(msgs), gap=0)
            sent += (len(data) + BEAT - 1) // BEAT
        return feed, stim
    for type_offset in (0, 2):
        for align in range(BEAT):
            fr = Framing(hdr_len=0, len_offset=1 if type_offset == 0 else 0, len_wide=1, len_be=1,
                         type_offset=type_offset)
            # Payload starts at byte 42; the datagram header moves the first message
            fr.hdr_len = (align - 42) % BEAT
            prof.framing = fr
            stim.framing(fr)
            for _ in range(3):
                msgs = [prof.message(length=16) for _ in range(MAX_MSGS)]
                prof.frame(prof.datagram(msgs), gap=0)
    return feed, stim


def gen_rate(rng, beats=100000):
    return gen_sweep(rng, rate=True, beats=beats)


def gen_soak(rng, messages=200000):
    feed = base_feed(rng, n_types=6)
    feed.options["idle_max"] = 20
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    while stim.messages < messages:
        n_msgs = rng.randrange(1, 9)
        msgs = [prof.mixed_message() for _ in range(n_msgs)]
        prof.frame(prof.datagram(msgs), vlan=rng.choice([None, 3]), options=rng.choice([0, 0, 2]))
    return feed, stim


def gen_swap(rng):
    feed = base_feed(rng, n_types=4)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    random_frames(prof, 400, kinds=False)
    return feed, stim


def gen_swap_under_load(rng):
    feed = base_feed(rng, n_types=4)
    feed.options["idle_max"] = 0
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(200):
        msgs = [prof.message() for _ in range(rng.randrange(4, 9))]
        prof.frame(prof.datagram(msgs), gap=0)
    return feed, stim


def shared_layouts(rng, feed):
    """Two types whose descriptor 5 sits at different offsets."""
    fr = feed.framing
    a = random_layout(rng, 0x41, fr, trigger_end=15, extra=5, max_offset=14)
    b = random_layout(rng, 0x42, fr, trigger_end=rng.randrange(17, 30), extra=5, max_offset=30)
    for lay, off in ((a, 9), (b, 12)):
        if 5 in (lay.key, lay.trigger):
            continue
        lay.descs[5] = Desc(off, 2, 0, 1)
        if not (lanes_ok(lay.descs, lay.key) and lanes_ok(lay.descs, lay.trigger)):
            del lay.descs[5]
    feed.types = {0: a, 1: b}


def gen_shared_beat(rng):
    feed = base_feed(rng, n_types=2)
    shared_layouts(rng, feed)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(150):
        msgs = []
        for _ in range(rng.randrange(2, 9)):
            t = rng.choice([0, 1])
            lay = feed.types[t]
            msgs.append(prof.message(t, length=lay.trigger_end + 1 + rng.randrange(0, 9)))
        prof.frame(prof.datagram(msgs))
    return feed, stim


def gen_field_after_trigger(rng):
    framing = Framing(hdr_len=0, type_offset=2)
    feed = Feed()
    feed.framing = framing
    feed.filters = default_filters()
    descs = {0: Desc(4, 8, 0, 0), 1: Desc(12, 2, 1, 1), 2: Desc(14, 4, 0, 1), 3: Desc(18, 2, 1, 0),
             4: Desc(24, 4, 0, 1), 5: Desc(28, 2, 0, 0)}
    feed.types[3] = Layout(0x55, 0, 3, descs)
    feed.insts[17] = 0x1122334455667788
    feed.options["equal_scores"] = 1
    feed.options["feat_pairs"] = "0x003e"
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    msg = prof.message(3, length=40)
    for align in range(BEAT):
        fr = Framing(hdr_len=(align - 42) % BEAT, type_offset=2)
        stim.framing(fr)
        prof.framing = fr
        header = bytes(fr.hdr_len)
        prof.frame(prof.datagram([msg, msg], header=header))
    return feed, stim


def gen_state_before_key(rng):
    framing = Framing(hdr_len=0, type_offset=2)
    feed = Feed()
    feed.framing = framing
    feed.filters = default_filters()
    descs = {0: Desc(4, 2, 0, 1), 2: Desc(8, 4, 0, 0), 3: Desc(12, 2, 0, 1),
             4: Desc(14, 2, 0, 0), 5: Desc(16, 4, 0, 1), 6: Desc(20, 2, 0, 0)}
    feed.types[0] = Layout(0x61, 2, 5, descs)
    for n, i in enumerate(rng.sample(range(256), 6)):
        feed.insts[i] = rng.randrange(1 << 32)
    feed.options["state_features"] = 100
    feed.options["feat_pairs"] = "0x0039"
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for start in (0, 4):
        fr = Framing(hdr_len=(start - 42) % BEAT, type_offset=2)
        stim.framing(fr)
        prof.framing = fr
        for _ in range(20):
            prof.frame(prof.datagram([prof.message(0, length=32)]))
    return feed, stim


def gen_no_feature_lanes(rng):
    framing = Framing(hdr_len=0, type_offset=2)
    feed = Feed()
    feed.framing = framing
    feed.filters = default_filters()
    feed.types[0] = Layout(0x71, 0, 1, {0: Desc(4, 4), 1: Desc(14, 2), 2: Desc(8, 2, 0, 1), 3: Desc(10, 4)})
    feed.types[1] = Layout(0x72, 12, 13, {12: Desc(4, 4), 13: Desc(16, 2), 14: Desc(20, 2)})
    for i in rng.sample(range(256), 4):
        feed.insts[i] = rng.randrange(1 << 32)
    feed.options["feat_desc_mask"] = "0x00ff"
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(60):
        order = [rng.choice([0, 1]) for _ in range(rng.randrange(2, 9))]
        prof.frame(prof.datagram([prof.message(t) for t in order]))
    return feed, stim


def long_message_actions(prof, t, kind):
    """A long message with a CAM commit or INST_ACT write issued in its middle."""
    rng = prof.rng
    feed = prof.feed
    layout = feed.types[t]
    index, key = rng.choice(sorted(feed.insts.items()))
    bits = 8 * layout.descs[layout.key].length
    while key >= (1 << bits):
        index, key = rng.choice(sorted(feed.insts.items()))
    # Long enough that two serial commits issued by the last beat of their windows finish well
    # over eight cycles before the end
    length = 1400
    msg = build_message(rng, feed, prof.framing, layout, length, key)
    start = payload_offset() + prof.framing.hdr_len
    key_beat = (start + layout.key_end) // BEAT
    # A write issued eight beats after the key beat or later is not seen by the lookup
    first = "%d %d" % (key_beat + 8, key_beat + 28)
    second = "%d %d" % (key_beat + 8, key_beat + 44)
    actions = []
    if kind in ("rewrite", "clear"):
        new_key = rng.randrange(1 << bits)
        actions.append("cam %s %d 0x%016x 1 %d" % (first, index, new_key, 1 if kind == "clear" else 0))
        feed_key = new_key
    elif kind == "recommit":
        actions.append("cam %s %d 0x%016x 1 0" % (first, index, key))
        feed_key = key
    elif kind == "twice":
        actions.append("cam %s %d 0x%016x 1 0" % (first, index, key))
        actions.append("cam %s %d 0x%016x 1 0" % (second, index, key))
        feed_key = key
    elif kind == "act":
        buy = rng.randrange(-5000, 5000)
        actions.append("act %s %d %d %d" % (first, index, buy, buy - rng.randrange(1, 3000)))
        actions.append("cam %s %d 0x%016x 1 0" % (second, index, key))
        feed_key = key
    prof.feed.insts[index] = feed_key
    prof.frame(prof.datagram([msg]), gap=8, actions=actions, dport=ACCEPT_PORT, dst=ACCEPT_GROUP)
    # Follow with short messages of the same instrument after the writes have settled
    follow = build_message(rng, feed, prof.framing, layout, layout.trigger_end + 1, feed_key)
    prof.frame(prof.datagram([follow, follow]), gap=40, dport=ACCEPT_PORT, dst=ACCEPT_GROUP)


def gen_cam_rewrite(rng):
    feed = base_feed(rng, n_types=2, n_insts=8)
    feed.options["state_features"] = 60
    feed.initial_insts = dict(feed.insts)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    t = sorted(feed.types)[0]
    for kind in ("rewrite", "clear", "twice", "recommit", "rewrite", "clear", "twice"):
        long_message_actions(prof, t, kind)
    return feed, stim


def gen_act_in_flight(rng):
    feed = base_feed(rng, n_types=2, n_insts=8)
    feed.initial_insts = dict(feed.insts)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    t = sorted(feed.types)[0]
    for _ in range(6):
        long_message_actions(prof, t, "act")
    return feed, stim


def gen_remnant_cut(rng):
    feed = base_feed(rng, n_types=2, trigger_end=15)
    feed.framing.hdr_len = (8 - 42) % BEAT
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    start = payload_offset() + feed.framing.hdr_len
    for cut in range(1, 16):
        for _ in range(2):
            # Previous message triggers in the beat where the cut message starts mid-beat
            first_len = 16 + rng.randrange(0, 8)
            t = rng.choice(sorted(feed.types))
            first = prof.message(t, length=first_len)
            second = prof.message(t, length=40)
            body = prof.datagram([first, second])
            udp_len = 8 + len(body) - (len(second) - cut)
            prof.frame(body, udp_len=udp_len)
    return feed, stim


def gen_lane_alignment(rng):
    framing = Framing(hdr_len=0, type_offset=2)
    feed = Feed()
    feed.framing = framing
    feed.filters = default_filters()
    descs = {0: Desc(4, 4, 0, 0), 1: Desc(11, 2, 0, 1), 2: Desc(13, 2, 1, 1), 3: Desc(25, 2, 0, 0),
             4: Desc(27, 2, 1, 0), 5: Desc(29, 2, 0, 1)}
    feed.types[0] = Layout(0x33, 0, 5, descs)
    feed.insts[5] = 0x0BADCAFE
    feed.options["equal_scores"] = 1
    # Put three features on each field, so that the beat of the last three fields holds nine
    # features, one more than its lanes, at both alignments
    feed.options["feat_pairs"] = "0x003e"
    feed.options["feat_per_desc"] = 3
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    msg = prof.message(0, length=31)
    for align in (0, 1):
        # The first 17-byte filler leaves the 31-byte message at alignment 1 of a shared beat
        lead = 16 + align
        fr = Framing(hdr_len=(align - lead - 42) % BEAT, type_offset=2)
        stim.framing(fr)
        prof.framing = fr
        filler = build_message(rng, feed, fr, feed.types[0], lead, 0x0BADCAFE)
        for _ in range(4):
            prof.frame(prof.datagram([filler, msg, msg], header=bytes(fr.hdr_len)))
    return feed, stim


def gen_lane_pressure(rng):
    framing = Framing(hdr_len=0, type_offset=2)
    feed = Feed()
    feed.framing = framing
    feed.filters = default_filters()
    # Place two groups of three fields of three features each, ending at 9 to 13 and 25 to 29, so
    # that a group holds nine features, one more than the lanes of a beat. The start alignment
    # puts a group in the deferred or the current half of a slot, or both groups in one slot.
    near = [Desc(8 + 2 * n, 2, n % 2, 1) for n in range(3)]
    far = [Desc(24 + 2 * n, 2, n % 2, 1) for n in range(3)]
    descs = {0: Desc(4, 4, 0, 0)}
    for d, desc in enumerate(near + far, 1):
        descs[d] = desc
    feed.types[0] = Layout(0x3C, 0, 6, descs)
    for i in rng.sample(range(256), 4):
        feed.insts[i] = rng.randrange(1 << 32)
    feed.options["feat_pairs"] = "0x007e"
    feed.options["feat_per_desc"] = 3
    feed.options["pool_pairs_only"] = 1
    # Put every node on the eighteen features, and let a share of them go by presence alone
    feed.options["node_features"] = "0x0003ffff"
    feed.options["presence_nodes"] = 40
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    lay = feed.types[0]
    for _ in range(160):
        # Vary the length from 30 to 47 bytes, which walks the start alignments through all sixteen
        msgs = []
        for _ in range(rng.randrange(1, MAX_MSGS + 1)):
            values = {d: rng.randrange(-6000, 6000) & 0xFFFF for d in range(1, 7)}
            key = rng.choice(sorted(feed.insts.values()))
            msgs.append(build_message(rng, feed, prof.framing, lay, rng.randrange(30, 48), key, values=values))
            stim.messages += 1
        prof.frame(prof.datagram(msgs))
    return feed, stim


def gen_kind(rng, kind, count=120):
    feed = base_feed(rng, n_types=4)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(count):
        msgs = [prof.message(kind=kind) if rng.randrange(3) else prof.message()
                for _ in range(rng.randrange(1, 9))]
        prof.frame(prof.datagram(msgs))
    return feed, stim


def gen_same_instrument(rng):
    feed = base_feed(rng, n_types=3, n_insts=3)
    feed.options["state_features"] = 70
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    index, key = sorted(feed.insts.items())[0]
    feed.insts = {index: key & 0xFFFF}
    others = [i for i in range(256) if i != index]
    for spacing in range(0, 12):
        for count in range(6):
            msgs = []
            for n in range(MAX_MSGS):
                t = rng.choice(sorted(feed.types))
                lay = feed.types[t]
                msgs.append(prof.message(t, length=lay.trigger_end + 1 + spacing))
            body = prof.datagram(msgs)

            # Commit another entry while the datagram's messages are in flight, which must not
            # discard or clear their updates
            actions = []
            if count % 2:
                start = payload_offset() + prof.framing.hdr_len
                other_key = rng.randrange(1 << 64)
                while other_key == feed.insts[index]:
                    other_key = rng.randrange(1 << 64)
                first, last = start // BEAT + 1, (start + len(body)) // BEAT - 2
                actions.append("cam %d %d %d 0x%016x %d %d" % (first, last, rng.choice(others), other_key,
                                                               rng.randrange(2), rng.randrange(2)))
            prof.frame(body, actions=actions)
    return feed, stim


def gen_state_forwarding(rng):
    feed = Feed()
    feed.filters = default_filters()
    # Build one-beat messages of key, two fields and trigger, and load every state word from a field
    descs = {0: Desc(4, 2, 0, 0), 1: Desc(6, 2, 0, 1), 2: Desc(10, 2, 1, 1), 3: Desc(14, 2, 0, 1)}
    feed.types[5] = Layout(0x4D, 0, 3, descs)
    indices = rng.sample(range(256), 3)
    for i in indices:
        feed.insts[i] = rng.randrange(1 << 16)
    feed.options["feat_pairs"] = "0x000e"
    feed.options["pool_pairs_only"] = 1
    feed.options["state_features"] = 100
    feed.options["node_features"] = "0x0000003f"
    feed.options["update_ops"] = "0x02"
    feed.options["update_descs"] = "0x000e"
    feed.options["idle_max"] = 0
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    lay = feed.types[5]
    others = [i for i in range(256) if i not in indices]
    start = payload_offset()
    for align in (0, 0, 7, 13):
        fr = Framing(hdr_len=(align - start) % BEAT, type_offset=2)
        stim.framing(fr)
        prof.framing = fr
        for count in range(40):
            msgs = []
            for _ in range(MAX_MSGS):
                length = MIN_MSG if rng.randrange(4) else rng.randrange(MIN_MSG + 1, 40)
                values = {d: rng.randrange(-4000, 4000) & 0xFFFF for d in (1, 2, 3)}
                key = feed.insts[rng.choice(indices)]
                msgs.append(build_message(rng, feed, fr, lay, length, key, values=values))
                stim.messages += 1
            body = prof.datagram(msgs, header=bytes(fr.hdr_len))

            # Commit another entry while a message ends in nearly every beat. Its key is wider than
            # the two-byte key field, so no message matches it.
            actions = []
            if count % 2:
                other_key = rng.randrange(1 << 16, 1 << 64)
                first, last = (start + fr.hdr_len) // BEAT, (start + fr.hdr_len + len(body)) // BEAT - 1
                actions.append("cam %d %d %d 0x%016x %d %d" % (first, last, rng.choice(others), other_key,
                                                               rng.randrange(2), rng.randrange(2)))
            prof.frame(body, actions=actions)
    return feed, stim


def gen_header_limits(rng):
    # Put a little-endian length field at offset 15, whose second byte lies beyond the 16 read
    framing = Framing(hdr_len=rng.randrange(0, 12), len_offset=15, len_wide=1, len_be=0, type_offset=2)
    feed = base_feed(rng, n_types=4, framing=framing)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for n in range(60):
        msgs = [prof.message() for _ in range(rng.randrange(1, 5))]
        if n % 3 == 0:
            # Declare a UDP length under the 8-byte UDP header
            prof.frame(prof.datagram(msgs), udp_len=rng.randrange(0, 8))
        else:
            prof.frame(prof.datagram(msgs))
    return feed, stim


def gen_saturation(rng):
    feed = base_feed(rng, n_types=3)
    feed.options["saturate"] = 1
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    random_frames(prof, 150, kinds=False)
    return feed, stim


SCORE_LOWEST = -(1 << 21)
SCORE_HIGHEST = (1 << 21) - 1
LADDER_DESC = 7


def gen_score_limits(rng):
    framing = Framing(hdr_len=rng.randrange(0, 12), type_offset=2)
    feed = Feed()
    feed.framing = framing
    feed.filters = default_filters()
    # The ladder field is one unsigned byte in one type and a signed big-endian pair in the other
    feed.types[2] = Layout(0x5A, 3, 1, {3: Desc(4, 4), LADDER_DESC: Desc(9, 1), 1: Desc(12, 4, 0, 1)})
    feed.types[9] = Layout(0x5B, 3, 12, {3: Desc(4, 8, 1, 0), LADDER_DESC: Desc(18, 2, 1, 1),
                                         12: Desc(22, 4, 1, 0), 5: Desc(14, 2)})
    for lay in feed.types.values():
        assert lanes_ok(lay.descs, lay.key) and lanes_ok(lay.descs, lay.trigger)
    feed.options["ladder_desc"] = LADDER_DESC

    # Every pair of buy and sell from the limits, one step inside and an ordinary value
    limits = [SCORE_LOWEST, SCORE_LOWEST + 1, SCORE_HIGHEST - 1, SCORE_HIGHEST, None]
    pairs = [(buy, sell) for buy in limits for sell in limits]
    indices = rng.sample(range(256), len(pairs) + 1)
    carrier = indices.pop()
    thresholds = {}
    for index, (buy, sell) in zip(indices, pairs):
        thresholds[index] = (rng.randrange(-4000, 4000) if buy is None else buy,
                             rng.randrange(-4000, 4000) if sell is None else sell)
    for index in indices + [carrier]:
        feed.insts[index] = rng.randrange(1 << 32)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)

    # Write the thresholds during a long message of an instrument that keeps its own, each in a
    # window of three beats, and let the writes settle before the next frame
    lay = feed.types[2]
    actions = ["act %d %d %d %d %d" % (4 + 3 * n, 6 + 3 * n, index, buy, sell)
               for n, (index, (buy, sell)) in enumerate(sorted(thresholds.items()))]
    msg = build_message(rng, feed, framing, lay, BEAT * (3 * len(actions) + 12), feed.insts[carrier])
    stim.messages += 1
    prof.frame(prof.datagram([msg]), gap=8, actions=actions)

    # Every bin of the ladder for every instrument, plus values past both ends of the bins
    messages = []
    for index in indices:
        ladder = list(range(32)) + [rng.randrange(32, 256), -rng.randrange(1, 32769)]
        for value in ladder:
            # Only the signed pair of type 9 can carry a value under zero
            t = 9 if value < 0 else rng.choice(sorted(feed.types))
            width = 8 * feed.types[t].descs[LADDER_DESC].length
            messages.append((t, index, value & ((1 << width) - 1)))
    rng.shuffle(messages)
    gap = 3000
    while messages:
        count = rng.randrange(1, MAX_MSGS + 1)
        batch = []
        for t, index, value in messages[:count]:
            lay = feed.types[t]
            length = lay.trigger_end + 1 + rng.randrange(0, 24)
            batch.append(build_message(rng, feed, prof.framing, lay, length, feed.insts[index],
                                       values={LADDER_DESC: value}))
            stim.messages += 1
        messages = messages[count:]
        prof.frame(prof.datagram(batch), gap=gap)
        gap = 0
    return feed, stim


def gen_missing_features(rng):
    feed = base_feed(rng, n_types=4, extra=3)
    feed.options["missing"] = 1
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(150):
        msgs = [prof.message(kind=rng.choice(["decision", "flagged", "decision"])) for _ in range(rng.randrange(1, 6))]
        prof.frame(prof.datagram(msgs))
    return feed, stim


def gen_truncated(rng):
    feed = base_feed(rng, n_types=3)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(120):
        msgs = [prof.message() for _ in range(rng.randrange(1, 5))]
        body = prof.datagram(msgs)
        end = payload_offset() + len(body)
        cut = end - rng.randrange(1, min(len(msgs[-1]) - 15, 40) + 1)
        prof.frame(body, truncate=cut, vlan=None, options=0)
    return feed, stim


def gen_retract(rng):
    feed = base_feed(rng, n_types=4)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(120):
        n_short = rng.randrange(1, 7)
        msgs = [prof.mixed_message() if rng.randrange(3) == 0 else prof.message(length=None)
                for _ in range(n_short)]
        tail = prof.message(length=rng.choice([40, 120, 200, 300]))
        prof.frame(prof.datagram(msgs + [tail]), fcs=rng.choice([1, 1, 0]))
    return feed, stim


def gen_accept_boundary(rng):
    framing = Framing(hdr_len=0, type_offset=2)
    feed = base_feed(rng, n_types=2, framing=framing, trigger_end=15)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    t = sorted(feed.types)[0]
    # Calibration train of one-beat messages starting at byte 0 of each beat
    fr = Framing(hdr_len=(0 - 42) % BEAT, type_offset=2)
    stim.framing(fr)
    prof.framing = fr
    for _ in range(24):
        prof.frame(prof.datagram([prof.message(t, length=16) for _ in range(MAX_MSGS)],
                                 header=bytes(fr.hdr_len)), gap=0)
    # Straddling messages: first bytes at beat offset 8, sixteenth byte in the next beat
    fr2 = Framing(hdr_len=(8 - 42) % BEAT, type_offset=2)
    stim.framing(fr2)
    prof.framing = fr2
    for _ in range(24):
        prof.frame(prof.datagram([prof.message(t, length=48) for _ in range(2)],
                                 header=bytes(fr2.hdr_len)), gap=0)
    return feed, stim


def gen_swap_rejected(rng):
    # Start every datagram's first message at byte 0 of beat 3
    framing = Framing(hdr_len=(0 - 42) % BEAT, type_offset=2)
    feed = base_feed(rng, n_types=2, framing=framing, trigger_end=15)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    types = sorted(feed.types)

    # Calibrate with one-beat messages, as accept_boundary does
    stim.framing(framing)
    for _ in range(24):
        prof.frame(prof.datagram([prof.message(rng.choice(types), length=16) for _ in range(MAX_MSGS)],
                                 header=bytes(framing.hdr_len)), gap=0)

    # Write each case as three frames: accepted, rejected, accepted. The first accepted message of the
    # last frame ends in the beat where the second starts, so a flip there changes context in that beat.
    stim.framing(framing)
    rejects = [(2, dict(dport=40000, dst=0x0A000002), True),
               (3, dict(dport=GROUP_PORT, dst=0xEF010103), False),
               (1, dict(bad_checksum=True), False)]
    for n, (count, args, every_edge) in enumerate(rejects):
        before = [prof.message(rng.choice(types), length=m) for m in (16, 20)]
        prof.frame(prof.datagram(before), gap=0)
        rejected = [prof.message(rng.choice(types), length=16) for _ in range(count)]
        stim.messages -= count
        data = prof.frame(prof.datagram(rejected), gap=0, **args)
        after = [prof.message(rng.choice(types), length=m) for m in (24, 40, 16)]
        prof.frame(prof.datagram(after), gap=0)

        # Place flips on the last message before, the edge before, the first beat, the beat with the
        # port and the header checksum, the first message's 16th byte, the last beat, the edge after,
        # and the first two messages after. Bit k stands for edge k - 2 of the rejected datagram.
        beats = (len(data) + BEAT - 1) // BEAT
        if every_edge:
            edges = range(-2, beats + 6)
        else:
            edges = {-2, -1, 0, 2, 3, beats - 1, beats, beats + 3, beats + 4}
        feed.options["flip_edges%d" % n] = "0x%08x" % sum(1 << (e + 2) for e in edges)
    return feed, stim


def gen_log(rng):
    feed = base_feed(rng, n_types=3)
    feed.options["idle_max"] = 0
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(150):
        msgs = [prof.message(length=16 if rng.randrange(2) else None) for _ in range(rng.randrange(4, 9))]
        prof.frame(prof.datagram(msgs), fcs=1 if rng.randrange(20) == 0 else 0)
    return feed, stim


def gen_reset(rng):
    feed = base_feed(rng, n_types=3)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    random_frames(prof, 120, kinds=True, fcs_rate=3)
    return feed, stim


def gen_long_messages(rng):
    """Long messages back to back, so that a swap drains for tens of cycles."""
    feed = base_feed(rng, n_types=3)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(160):
        msgs = [prof.message(length=rng.randrange(300, 900)) for _ in range(rng.randrange(1, 3))]
        prof.frame(prof.datagram(msgs), gap=0)
    return feed, stim


def drain_message(prof, kind=None):
    """A message whose outcome is a drop or a flagged pass twice as often as in mixed_message."""
    if kind is None:
        kind = prof.rng.choice(["decision", "decision", "miss", "unknown", "flagged", "nokey"])
    # Only a type whose trigger or key ends past byte 15 can lack it in a message of 16 bytes or more
    if kind == "flagged":
        t = prof.rng.choice([t for t, lay in sorted(prof.feed.types.items()) if lay.trigger_end >= MIN_MSG])
    elif kind == "nokey":
        t = prof.rng.choice([t for t, lay in sorted(prof.feed.types.items()) if lay.key_end >= MIN_MSG])
    else:
        t = None
    return prof.message(t, kind=kind)


def gen_swap_drain(rng):
    feed = base_feed(rng, n_types=4)
    feed.options["idle_max"] = 0
    # Two types with their key and trigger past byte 15, for flagged passes and messages without key
    for t in sorted(feed.types)[:2]:
        lay = feed.types[t]
        while lay.key_end < MIN_MSG:
            lay = random_layout(rng, lay.code, feed.framing, trigger_end=rng.randrange(24, 40))
        feed.types[t] = lay
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(260):
        pick = rng.randrange(100)
        n_msgs = rng.choice([8, 8, rng.randrange(1, 9)])
        if pick < 40:
            # Eight messages of one outcome kind, so that short kinds also meet a flip
            kind = rng.choice(["decision", "miss", "unknown", "flagged", "nokey"])
            prof.frame(prof.datagram([drain_message(prof, kind) for _ in range(MAX_MSGS)]))
        elif pick < 55:
            # Long messages of every kind that can be long, so that a flip meets them in flight
            msgs = [prof.message(kind=rng.choice(["decision", "miss", "unknown"]), length=rng.randrange(120, 700))
                    for _ in range(rng.randrange(1, 3))]
            prof.frame(prof.datagram(msgs + [drain_message(prof) for _ in range(rng.randrange(0, 4))]),
                       fcs=1 if rng.randrange(10) == 0 else 0)
        elif pick < 65:
            # Datagram cut inside its last message
            body = prof.datagram([drain_message(prof) for _ in range(n_msgs)])
            end = payload_offset() + len(body)
            prof.frame(body, truncate=end - rng.randrange(1, 16))
        elif pick < 75:
            # Short remnant or ninth message
            msgs = [drain_message(prof) for _ in range(8 + rng.randrange(2))]
            prof.frame(prof.datagram(msgs, remnant=rng.randrange(1, 16)))
        elif pick < 80:
            dport, dst = rejected_destination(rng)
            prof.frame(prof.datagram([drain_message(prof) for _ in range(n_msgs)]), dport=dport, dst=dst)
        else:
            prof.frame(prof.datagram([drain_message(prof) for _ in range(n_msgs)]),
                       fcs=1 if rng.randrange(20) == 0 else 0)
    return feed, stim


def gen_live_edges(rng):
    feed = base_feed(rng, n_types=2, n_insts=12)
    feed.options["state_features"] = 80
    feed.initial_insts = dict(feed.insts)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    keys = list(feed.insts.values())
    unique = [i for i, k in sorted(feed.insts.items()) if keys.count(k) == 1]
    start = payload_offset() + feed.framing.hdr_len
    side = {}
    for n in range(60):
        # One instrument whose key fits the type's key field
        t = sorted(feed.types)[n % 2]
        lay = feed.types[t]
        bits = 8 * lay.descs[lay.key].length
        index = rng.choice([i for i in unique if feed.insts[i] < (1 << bits)])
        key = feed.insts[index]

        # The write itself, whose edge the testbench picks from the message's beats
        kind = n % 5
        if kind in (0, 1):
            side[index] = not side.get(index, rng.randrange(2))
            limit = SCORE_HIGHEST if side[index] else SCORE_LOWEST
            action = "act %%s %d %d %d" % (index, limit, limit)
        elif kind == 2:
            action = "cam %%s %d 0x%016x 1 %d" % (index, key, rng.randrange(2))
        elif kind == 3:
            action = "cam %%s %d 0x%016x 1 0" % (index, rng.randrange(1 << 64))
        else:
            action = "cam %%s %d 0x%016x %d 1" % (index, key, rng.randrange(2))

        # A long message, followed in every third datagram by a short one of the same instrument
        length = rng.randrange(1000, 1200)
        msgs = [build_message(rng, feed, prof.framing, lay, length, key)]
        if n % 3 == 2:
            msgs.append(build_message(rng, feed, prof.framing, lay, lay.trigger_end + 1 + rng.randrange(8), key))
        stim.messages += len(msgs)
        key_beat = (start + lay.key_end) // BEAT
        last_beat = (start + length - 1) // BEAT
        prof.frame(prof.datagram(msgs), gap=8, actions=[action % ("%d %d" % (key_beat, last_beat))],
                   dport=ACCEPT_PORT, dst=ACCEPT_GROUP)

        # Short messages of the instrument after the write has settled, which read its state
        follow = [build_message(rng, feed, prof.framing, lay, lay.trigger_end + 1 + rng.randrange(16), key)
                  for _ in range(rng.randrange(2, 5))]
        stim.messages += len(follow)
        prof.frame(prof.datagram(follow), gap=40, dport=ACCEPT_PORT, dst=ACCEPT_GROUP)
    return feed, stim


def gen_registers(rng):
    feed = base_feed(rng, n_types=2, n_insts=8)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    for _ in range(10):
        prof.frame(prof.datagram([prof.message() for _ in range(3)]), gap=5)
    return feed, stim


# Header limits and errored frames back to back
LIMIT_ACCEPT = [(65535, 0x0A000001), (1234, 0xFFFFFFFF), (0, 0x00000000), (65535, 0xFFFFFFFF)]
LIMIT_REJECT = [(65534, 0x0A000001), (0, 0x00000001), (1, 0x00000000), (ACCEPT_PORT, 0xFFFFFFFE)]


def limit_filters():
    """Filter entries at the ends of the table and of the port and group ranges."""
    filters = [(0, 0, 0, 0, 0)] * 16
    filters[0] = (1, 1, 0, 65535, 0)
    filters[1] = (0, 1, 0, 65534, 0)
    filters[8] = (1, 1, 1, 0, 0x00000000)
    filters[14] = (0, 0, 1, 0, 0xFFFFFFFE)
    filters[15] = (1, 0, 1, 0, 0xFFFFFFFF)
    return filters


def ip_start(data):
    return 18 if data[12:14] == b"\x81\x00" else 14


def reseal_ip(data, ihl, adjust=0):
    """Give the IPv4 header length ihl and make its word sum 0xFFFF plus adjust by rewriting one word."""
    h = ip_start(data)
    data[h] = 0x40 | ihl
    # Balance the sum with the identification word, or the total length when the header is shorter
    balance = 2 if ihl >= 2 else 1
    total = 0
    for i in range(2 * ihl):
        if i != balance:
            total += (data[h + 2 * i] << 8) | data[h + 2 * i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    word = ((~total) + adjust) & 0xFFFF
    data[h + 2 * balance] = word >> 8
    data[h + 2 * balance + 1] = word & 255
    return data


def set_length_field(msg, framing, field):
    if framing.len_wide:
        raw = field.to_bytes(2, "big" if framing.len_be else "little")
        msg[framing.len_offset] = raw[0]
        msg[framing.len_offset + 1] = raw[1]
    else:
        msg[framing.len_offset] = field
    return msg


def limit_frame(prof, payload, accept=True, trailer=b"", **kw):
    """Send one frame to an accepted or rejected destination, with bytes after the datagram."""
    dport, dst = prof.rng.choice(LIMIT_ACCEPT if accept else LIMIT_REJECT)
    data = build_frame(prof.rng, payload, dport=dport, dst=dst, **kw)
    data += bytes(trailer)
    prof.stim.frame(data)
    return data


def gen_frame_limits(rng):
    framing = Framing(hdr_len=rng.randrange(0, 12), len_offset=0, len_wide=1, len_be=1, type_offset=2)
    feed = base_feed(rng, n_types=4, framing=framing)
    feed.filters = limit_filters()
    feed.options["idle_max"] = 0
    feed.options["spread_pool"] = 1
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    short_type = min(feed.types, key=lambda t: feed.types[t].trigger_end)
    long_type = max(feed.types, key=lambda t: feed.types[t].trigger_end)

    # Add types whose descriptors all end at or after byte 15, so that the type byte can move there:
    # one in the last table entry with code 0xFF, one whose key, trigger and type byte share byte 15,
    # and above it a decoy with the same code that must never match
    if 15 in feed.types:
        free = [t for t in range(TYPES) if t not in feed.types]
        feed.types[free[-1]] = feed.types.pop(15)
        long_type = free[-1] if long_type == 15 else long_type
        short_type = free[-1] if short_type == 15 else short_type
    free = [t for t in range(TYPES) if t not in feed.types and t != 15]
    last_byte_type, decoy_type, top_type = free[0], free[-1], 15
    feed.types[last_byte_type] = Layout(0xA5, 0, 1, {0: Desc(14, 2, 1, 0), 1: Desc(15, 1), 2: Desc(11, 5, 0, 1),
                                                     3: Desc(16, 2), 4: Desc(18, 8, 1, 1)})
    feed.types[decoy_type] = Layout(0xA5, 2, 3, {2: Desc(16, 4), 3: Desc(20, 2), 4: Desc(15, 3)})
    feed.types[top_type] = Layout(0xFF, 5, 9, {5: Desc(16, 8), 9: Desc(26, 2, 1, 1), 1: Desc(15, 1),
                                               7: Desc(20, 6, 0, 1), 12: Desc(28, 4)})
    last_byte_keys = [(rng.randrange(256) << 8) | 0xA5 for _ in range(3)]
    for key in last_byte_keys:
        feed.insts[rng.choice([i for i in range(256) if i not in feed.insts])] = key
    plain_types = sorted(t for t in feed.types if t != decoy_type)

    def some_messages(low=1, high=8):
        return [prof.message(rng.choice(plain_types)) for _ in range(rng.randrange(low, high + 1))]

    # Sweep IHL 5 to 15 with and without a tag, to every filter destination
    for options in range(11):
        for vlan in (None, rng.randrange(4096)):
            limit_frame(prof, prof.datagram(some_messages()), vlan=vlan, options=options)
            limit_frame(prof, prof.datagram(some_messages(1, 2)), accept=False, vlan=vlan, options=options)

    # Fill 40 option bytes with ones, whose header sum carries when folded, and make every third sum one off
    for n in range(24):
        vlan = rng.choice([None, rng.randrange(4096)])
        data = build_frame(rng, prof.datagram(some_messages(1, 3)), dport=65535, dst=0x0A000001, vlan=vlan,
                           options=10)
        h = ip_start(data)
        for i in range(h + 20, h + 60):
            data[i] = 0xFF
        reseal_ip(data, 15, adjust=0 if n % 3 else rng.choice([1, -1]))
        stim.frame(data)

    # Give IHL 0 to 4 a header sum that checks
    for ihl in range(5):
        for vlan in (None, 9):
            data = build_frame(rng, prof.datagram(some_messages(1, 2)), dport=65535, dst=0xFFFFFFFF, vlan=vlan)
            stim.frame(reseal_ip(data, ihl))

    # Cut frames at every length up to the first message, through Ethernet, tag, IPv4 and UDP headers
    for vlan, options in ((None, 0), (5, 0), (5, 10), (None, 10)):
        start = payload_offset(vlan, options) + prof.framing.hdr_len
        msgs = [prof.message(short_type), prof.message(long_type)]
        body = prof.datagram(msgs)
        full = build_frame(rng, body, dport=0, dst=0, vlan=vlan, options=options)
        for cut in range(1, start + len(msgs[0]) + 24):
            stim.frame(full[:cut])

    # Extend the UDP length past the IP payload, with the Ethernet padding completing the datagram
    for _ in range(8):
        msgs = some_messages(1, 4)
        tail = prof.message(rng.choice(plain_types))
        body = prof.datagram(msgs)
        limit_frame(prof, body, udp_len=8 + len(body) + len(tail), trailer=tail + bytes(rng.randrange(3)),
                    vlan=rng.choice([None, 3]), options=rng.choice([0, 10]))

    # End the UDP length short of the IP payload, before a whole message or inside the last message
    for _ in range(6):
        msgs = some_messages(1, 4)
        body = prof.datagram(msgs)
        limit_frame(prof, body + prof.message(rng.choice(plain_types)), udp_len=8 + len(body),
                    options=rng.choice([0, 10]))
    lay = feed.types[long_type]
    for keep in sorted({1, 15, 16, lay.key_end, lay.key_end + 1, lay.trigger_end, lay.trigger_end + 1}):
        head = prof.datagram(some_messages(1, 3))
        last = prof.message(long_type, length=lay.trigger_end + 1 + rng.randrange(8))
        limit_frame(prof, head + last, udp_len=8 + len(head) + keep)

    # Send payloads of 0 bytes, of the datagram header only, and with a 15 and a 16-byte remnant
    for extra in (-prof.framing.hdr_len, 0, 15, 16):
        body = prof.datagram(some_messages(1, 2))
        limit_frame(prof, body, udp_len=8 + prof.framing.hdr_len + extra)

    # Cut the largest UDP length short, with the payload end past frame byte 65,535
    for vlan, options in ((None, 0), (5, 10), (5, 10)):
        body = prof.datagram(some_messages(2, 8))
        limit_frame(prof, body, udp_len=65535, vlan=vlan, options=options)

    # Send a whole 65,527-byte payload, whose eighth message ends on its last byte. The IPv4 total length
    # cannot hold it and is written as 65,535, which the parser does not check.
    msgs = [prof.message(short_type, length=16) for _ in range(7)]
    used = prof.framing.hdr_len + sum(len(m) for m in msgs)
    msgs.append(prof.message(long_type, length=65527 - used))
    body = prof.datagram(msgs)
    data = build_frame(rng, body[:16], dport=65535, dst=0xFFFFFFFF, vlan=5, options=10, udp_len=65535)
    h = ip_start(data)
    data[h + 2] = data[h + 3] = 0xFF
    reseal_ip(data, 15)
    stim.frame(data[:payload_offset(5, 10)] + body)

    # End frames at every byte of a beat, on the trigger's last byte or one byte short of it
    lay = feed.types[long_type]
    for lead in range(16, 32):
        first = prof.message(short_type, length=lead)
        last = prof.message(long_type, length=lay.trigger_end + 1)
        limit_frame(prof, prof.datagram([first, last]))
        limit_frame(prof, prof.datagram([first, last]), truncate=payload_offset() + prof.framing.hdr_len + lead +
                    lay.trigger_end)

    # End eight messages on a beat boundary or one byte past it, with and without a ninth
    for past in (0, 1, 0, 1):
        start = payload_offset() + prof.framing.hdr_len
        msgs = [prof.message(short_type, length=16) for _ in range(7)]
        end = start + 16 * 7 + feed.types[short_type].trigger_end + 1
        fill = (-end) % BEAT + past
        msgs.append(prof.message(short_type, length=feed.types[short_type].trigger_end + 1 + fill))
        limit_frame(prof, prof.datagram(msgs + [prof.message(short_type)]))
        limit_frame(prof, prof.datagram(msgs))

    # Push the message length past 16 bits with a positive adjust, and use the most negative adjust
    for adjust, fields in ((8, (0xFFF8, 0xFFFF)), (-32768, (0x0000, 0x7FFF, 0x800F, 0x8010, 0xFFFF))):
        fr = Framing(hdr_len=prof.framing.hdr_len, len_offset=0, len_wide=1, len_be=rng.randrange(2),
                     len_adjust=adjust, type_offset=2)
        stim.framing(fr)
        prof.framing = fr
        for field in fields:
            for _ in range(2):
                msgs = some_messages(1, 3)
                odd = set_length_field(prof.message(long_type, length=64), fr, field)
                limit_frame(prof, prof.datagram(msgs + [odd] + some_messages(1, 2)))
        for _ in range(6):
            limit_frame(prof, prof.datagram(some_messages()))

    # Move the type byte to offset 15 and sweep the 16 start alignments with messages back to back
    last_byte = feed.types[last_byte_type]
    for align in range(BEAT):
        fr = Framing(hdr_len=(align - 42) % BEAT, len_offset=0, len_wide=1, len_be=1, type_offset=15)
        stim.framing(fr)
        prof.framing = fr
        for _ in range(3):
            msgs = []
            for _ in range(MAX_MSGS):
                if rng.randrange(2):
                    key = rng.choice(last_byte_keys) if rng.randrange(6) else (rng.randrange(256) << 8) | 0xA5
                    msgs.append(build_message(rng, feed, fr, last_byte, rng.choice([16, 16, 17, 31]), key))
                    stim.messages += 1
                else:
                    msgs.append(prof.message(top_type, length=rng.choice([28, 29, 40])))
            limit_frame(prof, prof.datagram(msgs))

    # Skip the longest datagram header, with payloads shorter and longer than it
    fr = Framing(hdr_len=255, len_offset=0, len_wide=1, len_be=1, type_offset=2)
    stim.framing(fr)
    prof.framing = fr
    for extra in (-1, 0, 15, 16):
        body = prof.datagram(some_messages(1, 2))
        limit_frame(prof, body, udp_len=8 + 255 + extra)
    for _ in range(6):
        limit_frame(prof, prof.datagram(some_messages()), vlan=rng.choice([None, 4095]), options=rng.choice([0, 10]))

    # Add a large adjust to a one-byte length field
    fr = Framing(hdr_len=framing.hdr_len, len_offset=0, len_wide=0, len_be=0, len_adjust=200, type_offset=2)
    stim.framing(fr)
    prof.framing = fr
    for field in (0, 255, 255):
        odd = set_length_field(prof.message(long_type, length=64), fr, field)
        limit_frame(prof, prof.datagram([odd]))
    return feed, stim


def gen_fcs_back_to_back(rng):
    # Start the datagram header at byte 42, so that 16-byte messages fill beats 3 onwards
    framing = Framing(hdr_len=(0 - 42) % BEAT, len_offset=0, len_wide=1, len_be=1, type_offset=2)
    feed = Feed()
    feed.framing = framing
    feed.filters = default_filters()
    feed.types[0] = random_layout(rng, 0x2C, framing, trigger_end=15, extra=3, max_offset=15)
    feed.types[5] = random_layout(rng, 0x3D, framing, trigger_end=24, extra=4, max_offset=30)
    for i in rng.sample(range(256), 12):
        feed.insts[i] = rng.randrange(1 << 16)
    feed.options["idle_max"] = 0
    feed.options["spread_pool"] = 1
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)

    def beat_messages(count):
        return [prof.message(0, length=16) for _ in range(count)]

    def drop_message():
        return prof.message(0, kind=rng.choice(["miss", "unknown"]), length=16)

    def send(msgs, fcs=0, **kw):
        return prof.frame(prof.datagram(msgs), gap=0, fcs=fcs, **kw)

    def short_errored_frame():
        pick = rng.randrange(6)
        if pick == 0:
            stim.frame(bytes(rng.randrange(256) for _ in range(rng.randrange(1, 17))), fcs=1)
        elif pick == 1:
            stim.frame(bytes(rng.randrange(256) for _ in range(rng.randrange(17, 33))), fcs=1)
        elif pick == 2:
            send([prof.message(0, length=16)], fcs=1)
        elif pick == 3:
            dport, dst = rejected_destination(rng)
            send(beat_messages(2), fcs=1, dport=dport, dst=dst)
        elif pick == 4:
            send(beat_messages(1), fcs=1, bad_checksum=True)
        else:
            send([prof.message(5, kind="flagged")], fcs=1)

    # Sweep the last record that leaves by E + 3 over every message of an errored frame, with drops
    # among them, and follow it at once with a short errored frame or another frame
    for k in range(10):
        for variant in range(3):
            msgs = beat_messages(7) + [prof.message(0, length=16 + 16 * k)]
            if variant == 1:
                for n in rng.sample(range(8), 3):
                    msgs[n] = drop_message()
            elif variant == 2:
                msgs = [drop_message() for _ in range(7)] + [msgs[7]]
            send(msgs, fcs=1)
            if variant == 0:
                short_errored_frame()
            send(beat_messages(rng.randrange(1, 9)), fcs=rng.randrange(2))

    # Follow a frame whose records are still due by short errored frames and runts
    for _ in range(30):
        send(beat_messages(8))
        for _ in range(rng.choice([1, 1, 2, 3])):
            short_errored_frame()
        send(beat_messages(rng.randrange(1, 9)))

    # Place two retracts as close as they can be
    for _ in range(8):
        send(beat_messages(7) + [prof.message(0, length=16 + 16 * rng.randrange(8))], fcs=1)
        send(beat_messages(8), fcs=1)
        send(beat_messages(rng.randrange(1, 9)))

    # Send a train of frames of 4 to 14 beats with runts between them, each errored or not
    for _ in range(100):
        if rng.randrange(5) == 0:
            stim.frame(bytes(rng.randrange(256) for _ in range(rng.randrange(1, 17))), fcs=rng.randrange(2))
        lead = rng.choice([[], [], beat_messages(1), [prof.message(5, kind="flagged")]])
        send(lead + [prof.message(0, length=16 + 16 * rng.randrange(11 - len(lead)))], fcs=rng.randrange(2))

    # Pad the frames, so that decisions and flagged passes leave before the errored last beat
    for pad_beats in range(11):
        for kind in ("decision", "flagged", "cut"):
            msgs = beat_messages(rng.randrange(1, 5))
            if kind == "flagged":
                msgs.append(prof.message(5, kind="flagged"))
            body = prof.datagram(msgs)
            udp_len = None
            if kind == "cut":
                # End the UDP payload inside the last message, past its 16th byte but before its trigger
                lay = feed.types[5]
                present = rng.randrange(max(MIN_MSG, lay.key_end + 1), lay.trigger_end + 1)
                udp_len = 8 + len(body) + present
                body += prof.message(5, length=lay.trigger_end + 1 + rng.randrange(8))
            prof.frame(body, gap=0, fcs=1, pad=16 * pad_beats + rng.randrange(16), udp_len=udp_len)
            send(beat_messages(rng.randrange(1, 9)))

    # Truncate errored frames inside their last message
    for _ in range(12):
        msgs = beat_messages(rng.randrange(0, 4)) + [prof.message(5, length=40)]
        body = prof.datagram(msgs)
        prof.frame(body, gap=0, fcs=1, truncate=payload_offset() + len(body) - rng.randrange(1, 40 - 16))
        send(beat_messages(rng.randrange(1, 9)))
    return feed, stim


# Two lines
# Destination of each channel, for which its filter entry is the lowest that matches
CHANNEL_DESTINATION = {0: (ACCEPT_PORT, 0x0A000001), 3: (GROUP_PORT, ACCEPT_GROUP), 9: (1234, GROUP_ONLY)}

# A 25 Gb/s line carries 8.68 bytes per 360 MHz cycle, and a frame takes 24 bytes more on the wire
LINE_BYTES_PER_CYCLE = 25e9 / 8 / 360e6
WIRE_OVERHEAD = 24


def line_rate_cycles(length):
    return math.ceil((length + WIRE_OVERHEAD) / LINE_BYTES_PER_CYCLE)


def beats_of(data):
    return (len(data) + BEAT - 1) // BEAT


class SequenceField:
    def __init__(self, offset, wide, big_endian):
        self.offset = offset
        self.wide = wide
        self.big_endian = big_endian

    @property
    def width(self):
        return 8 if self.wide else 4

    def register(self):
        return self.offset | (self.wide << 8) | (self.big_endian << 9)

    def put(self, header, number):
        raw = number.to_bytes(self.width, "big" if self.big_endian else "little")
        header[self.offset:self.offset + self.width] = raw


class TwoLines:
    """Both lines' copies of each datagram, with their first edges."""

    def __init__(self, prof, field, channels=(0, 3, 9)):
        self.prof = prof
        self.rng = prof.rng
        self.stim = prof.stim
        self.field = field
        self.free = [0, 0]
        self.cursor = 16
        self.skew = 0
        self.channels = list(channels)
        self.number = {c: self.rng.randrange(1 << 20) for c in self.channels}
        self.copies = [0, 0]
        self.beats = [0, 0]
        self.datagrams = 0

    def header(self, number):
        hdr = bytearray(self.rng.randrange(256) for _ in range(self.prof.framing.hdr_len))
        full = number | (self.rng.randrange(1 << 32) << 32 if self.field.wide else 0)
        self.field.put(hdr, full)
        return bytes(hdr)

    def frame_bytes(self, messages, channel, number, **kw):
        dport, dst = CHANNEL_DESTINATION[channel]
        payload = self.prof.datagram(messages, header=self.header(number))
        return build_frame(self.rng, payload, dport=dport, dst=dst, **kw)

    def send(self, data, lose=(0, 0), fcs=(0, 0), skew=None, idle=0, rate=True):
        """Place one datagram's copies, B skew edges after A, and move on by its time on the wire.

        A copy never starts before the line has carried the previous one at the line rate, or with
        rate off at one beat per cycle, so a skew that shrinks faster than the source pauses is
        held back by the line."""
        if skew is None:
            skew = self.skew
        want = [self.cursor + max(0, -skew), self.cursor + max(0, skew)]
        spacing = line_rate_cycles(len(data)) if rate else beats_of(data)
        starts = [None, None]
        for port in (0, 1):
            if lose[port]:
                continue
            start = max(want[port], self.free[port])
            self.free[port] = start + spacing
            self.stim.copy(port, start, data, fcs=fcs[port])
            self.copies[port] += 1
            self.beats[port] += beats_of(data)
            starts[port] = start
        self.cursor += spacing + idle
        self.datagrams += 1
        return starts

    def datagram(self, channel=None, messages=None, number=None, **kw):
        """Build and send the next datagram of a channel; return the start edge of each copy."""
        if channel is None:
            channel = self.rng.choice(self.channels)
        if number is None:
            number = self.number[channel]
            self.number[channel] = (number + 1) & 0xFFFFFFFF
        if messages is None:
            messages = [self.prof.message() for _ in range(self.rng.randrange(1, 6))]
        return self.send(self.frame_bytes(messages, channel, number), **kw)

    def long_messages(self, count=8, low=90, high=120):
        return [self.prof.message(length=self.rng.randrange(low, high)) for _ in range(count)]

    def write_in_frame(self, name, value, skew=2):
        """A register write in the middle of a long datagram on both lines, clear of every first beat."""
        starts = self.datagram(messages=self.long_messages(), skew=skew)
        at = max(start for start in starts if start is not None) + 12
        assert self.cursor > at + 40
        self.stim.register(at, name, 0, value)
        return at

    def walk(self, low, high, step=3):
        self.skew = min(high, max(low, self.skew + self.rng.randrange(-step, step + 1)))

    def later(self):
        # First edge at which both lines are idle
        return max(self.free + [self.cursor])


def ab_feed(rng, n_types=3, update_ops=None):
    field = SequenceField(rng.randrange(0, 5), rng.randrange(2), rng.randrange(2))
    framing = Framing(hdr_len=field.offset + field.width + rng.randrange(0, 5), type_offset=2)
    feed = base_feed(rng, n_types=n_types, framing=framing)
    feed.options["lines"] = 3
    feed.options["sequence_field"] = "0x%03x" % field.register()
    if update_ops is not None:
        feed.options["update_ops"] = "0x%02x" % update_ops
        feed.options["state_features"] = 60
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    return feed, stim, prof, TwoLines(prof, field)


def gen_ab_identical(rng):
    feed, stim, prof, lines = ab_feed(rng)
    feed.options["no_loss"] = 1
    # Zero skew with A leading, where no accepted copy may wait
    feed.options["no_wait_from0"] = lines.cursor
    for _ in range(40):
        lines.datagram(skew=0)
    feed.options["no_wait_to0"] = lines.cursor
    # B ahead by more than a frame takes the lead, then zero skew with B leading
    for _ in range(4):
        lines.datagram(skew=-40, idle=40)
    feed.options["no_wait_from1"] = lines.cursor
    for _ in range(40):
        lines.datagram(skew=0)
    feed.options["no_wait_to1"] = lines.cursor
    # Constant skews either way
    for skew in (3, -3, 11, -11):
        for _ in range(10):
            lines.datagram(skew=skew, idle=abs(skew))
    return feed, stim


def gen_ab_lead_change(rng):
    feed, stim, prof, lines = ab_feed(rng)
    feed.options["no_loss"] = 1
    side = 1
    for _ in range(30):
        side = -side
        for _ in range(rng.randrange(2, 7)):
            lines.datagram(skew=side * rng.randrange(20, 60), idle=rng.randrange(0, 40))
        # Pass through small skews on the way to the other side
        for _ in range(rng.randrange(0, 3)):
            lines.datagram(skew=rng.randrange(-4, 5))
    return feed, stim


def gen_ab_loss(rng):
    feed, stim, prof, lines = ab_feed(rng)
    feed.options["no_loss"] = 1
    for _ in range(300):
        lines.walk(-30, 30)
        pick = rng.randrange(100)
        lose = (1, 0) if pick < 10 else (0, 1) if pick < 20 else (1, 1) if pick < 24 else (0, 0)
        lines.datagram(lose=lose, idle=rng.randrange(0, 20))
    # Loss on both lines of more numbers than the window holds
    channel = lines.channels[0]
    for _ in range(70):
        lines.datagram(channel=channel, lose=(1, 1))
    for _ in range(20):
        lines.datagram(channel=channel)
    return feed, stim


def gen_ab_fcs_twin(rng):
    feed, stim, prof, lines = ab_feed(rng, n_types=2, update_ops=0x16)
    feed.options["no_loss"] = 1
    feed.options["check_state"] = 1
    # Few instruments, so that later messages read what the twins updated
    keys = sorted(feed.insts.items())[:4]
    feed.insts = dict(keys)
    for _ in range(200):
        case = rng.randrange(8)
        skew = rng.choice([2, 3, 5, 8])
        if case == 0:
            # First copy errored while its twin waits in the buffer
            lines.datagram(fcs=(1, 0), skew=skew)
        elif case == 1:
            # First copy errored, twin lost
            lines.datagram(fcs=(1, 0), lose=(0, 1), skew=skew)
        elif case == 2:
            # Both copies errored
            lines.datagram(fcs=(1, 1), skew=skew)
        elif case == 3:
            # Twin errored after the first copy was accepted
            lines.datagram(fcs=(0, 1), skew=skew)
        elif case == 4:
            # Errored first copy on line B, which leads for one datagram
            lines.datagram(fcs=(0, 1), skew=-skew)
        elif case == 5:
            # Line B's copy passes first and is preempted by line A's, which then ends errored
            lines.datagram(fcs=(1, 0), skew=-rng.randrange(1, 4))
        elif case == 6:
            # Long messages, so that records leave before the error and are retracted
            lines.datagram(messages=lines.long_messages(count=rng.randrange(2, 5)), fcs=(1, 0), skew=skew)
        else:
            lines.datagram(skew=skew)
    return feed, stim


def gen_ab_fcs_single(rng):
    """Line B alone with errored frames, add and increment rules and the state compared."""
    feed, stim, prof, lines = ab_feed(rng, n_types=2, update_ops=0x16)
    feed.options["lines"] = 2
    feed.options["check_state"] = 1
    keys = sorted(feed.insts.items())[:4]
    feed.insts = dict(keys)
    for _ in range(150):
        pick = rng.randrange(10)
        if pick < 2:
            messages = lines.long_messages(count=rng.randrange(2, 5))
        else:
            messages = None
        lines.datagram(messages=messages, lose=(1, 0), fcs=(0, int(pick < 4)), idle=rng.randrange(0, 10))
    return feed, stim


def gen_ab_error_burst(rng):
    feed, stim, prof, lines = ab_feed(rng)
    feed.options["no_loss"] = 1
    for _ in range(10):
        # Line A leads and corrupts a burst at line rate, with long frames
        lines.datagram(skew=6)
        for _ in range(rng.randrange(5, 15)):
            msgs = [prof.message(length=rng.randrange(100, 180)) for _ in range(8)]
            lines.datagram(messages=msgs, fcs=(1, 0), skew=6)
        for _ in range(rng.randrange(1, 5)):
            lines.datagram(skew=6)
    return feed, stim


def gen_ab_channels(rng):
    feed, stim, prof, lines = ab_feed(rng)
    a, b, c = lines.channels
    lines.number[a] = 1000000
    lines.number[b] = 2000
    # Channel c wraps at 2^32 during the run
    lines.number[c] = 0xFFFFFFFF - 20
    for _ in range(150):
        lines.walk(-20, 20)
        lines.datagram(lose=(rng.randrange(10) == 0, rng.randrange(10) == 0))
    # Stale copies: numbers from before the window, on both lines
    for _ in range(6):
        lines.datagram(channel=a, number=(lines.number[a] - rng.randrange(70, 1000)) & 0xFFFFFFFF)
        lines.datagram(channel=b)
    # Duplicates inside the window sent again later
    for _ in range(6):
        lines.datagram(channel=b, number=(lines.number[b] - rng.randrange(1, 60)) & 0xFFFFFFFF)
        lines.datagram(channel=a)
    # A sequence reset on channel b: without a resync the copies are stale, after it they seed
    lines.number[b] = 5
    for _ in range(3):
        lines.datagram(channel=b)
    at = lines.later() + 40
    stim.register(at, "RESYNC", 0, 1 << b)
    lines.cursor = at + 40
    for _ in range(30):
        lines.datagram(lose=(rng.randrange(10) == 0, 0))
    return feed, stim


def gen_ab_line_down(rng):
    feed, stim, prof, lines = ab_feed(rng)
    limit = 400
    # Set the limit just after the first beats on both lines, well below the limit
    lines.cursor = 40
    lines.datagram(skew=0)
    stim.register(60, "IDLE_LIMIT", 0, limit)
    lines.cursor = 100
    for _ in range(20):
        lines.datagram(idle=rng.randrange(0, 40))
    # Line B goes quiet past the limit, then comes back
    for _ in range(12):
        lines.datagram(lose=(0, 1), idle=40)
    for _ in range(20):
        lines.datagram()
    # Line A quiet, then both quiet, then both back
    for _ in range(12):
        lines.datagram(lose=(1, 0), idle=40)
    lines.cursor += 2 * limit
    for _ in range(10):
        lines.datagram()
    at = lines.later() + 20
    stim.register(at, "IDLE_LIMIT", 0, 0)
    return feed, stim


def gen_ab_idle_limit(rng):
    """IDLE_LIMIT written below the idle count, which sets DOWN at once, a limit of 0 that leaves
    DOWN set, LINE_CTRL clearing DOWN and restarting the count, and first beats exactly at and one
    edge past the limit."""
    feed, stim, prof, lines = ab_feed(rng)
    # Line A has been idle since reset when the limit is first written
    stim.register(0, "IDLE_LIMIT", 0, 400)
    lines.cursor = 300
    for _ in range(20):
        lines.datagram(idle=rng.randrange(0, 40))
    # A large limit, both lines quiet for longer than the next limit, then the smaller limit
    at = lines.later() + 20
    stim.register(at, "IDLE_LIMIT", 0, 5000)
    at += 1000
    stim.register(at, "IDLE_LIMIT", 0, 300)
    # Both lines down: a limit of 0 leaves DOWN set, disabling line B clears its DOWN, enabling it
    # again restarts its count, and a limit of 100 sets DOWN_B again 100 edges after the restart
    stim.register(at + 60, "IDLE_LIMIT", 0, 0)
    stim.register(at + 120, "LINE_CTRL", 0, 1)
    stim.register(at + 180, "LINE_CTRL", 0, 3)
    stim.register(at + 240, "IDLE_LIMIT", 0, 100)
    stim.register(at + 400, "IDLE_LIMIT", 0, 5000)
    lines.cursor = at + 450
    for _ in range(20):
        lines.datagram(idle=rng.randrange(0, 40))

    # Clear the line-down interrupts, then first beats of line A exactly the limit apart, which
    # keep it up, and one gap of line B one edge longer, which takes it down for one edge
    limit = 200
    edge = EdgePlacer(lines)
    at = lines.later() + 20
    stim.register(at, "IRQ_STATUS", 0, (1 << 4) | (1 << 5))
    first_a = at + 60
    first_b = at + 70
    edge.put(0, first_a, edge.sized(6))
    edge.put(1, first_b, edge.sized(6))
    stim.register(at + 100, "IDLE_LIMIT", 0, limit)
    edge.put(0, first_a + limit, edge.sized(6))
    edge.put(0, first_a + 2 * limit, edge.sized(6))
    edge.put(1, first_b + limit + 1, edge.sized(6))
    edge.put(1, first_b + 2 * limit + 1, edge.sized(6))
    stim.register(first_a + 2 * limit + 60, "IDLE_LIMIT", 0, 0)
    lines.cursor = first_a + 2 * limit + 120
    return feed, stim


def gen_ab_overflow(rng):
    """Each line's buffer filled on purpose, by frames count and by beats, a frame of more than 96
    beats on each line alone, and frames of more than 96 beats whose 97th beat comes after their
    release."""
    feed, stim, prof, lines = ab_feed(rng)
    feed.options["expect_overflow"] = 1
    edge = EdgePlacer(lines)
    edge.channel = lines.channels[1]
    other = lines.channels[2]
    for busy in (0, 1):
        for waiting_beats in (10, 60):
            # One line sends long datagrams back to back, so the stream is never free for a play,
            # while the other line's own datagrams of another channel wait until its buffer is full
            t = edge.block()
            start = t
            for _ in range(6):
                data = edge.sized(80)
                edge.put(busy, start, data)
                start += beats_of(data)
            edge.channel, kept = other, edge.channel
            start = t + 5
            while start + waiting_beats < t + 6 * 80:
                edge.put(1 - busy, start, edge.sized(waiting_beats))
                start += waiting_beats + 10
            edge.channel = kept
        # A frame longer than 96 beats on the other line alone, after both buffers have drained
        t = edge.block()
        msgs = [prof.message(length=200) for _ in range(8)]
        lines.cursor = t
        lines.datagram(messages=msgs, lose=(1 - busy, busy))
    feed.options["expect_released_overflow"] = 1
    released_overlong(edge)
    lines.cursor = edge.block()
    for _ in range(10):
        lines.datagram(skew=4)
    return feed, stim


def gen_ab_overlong(rng):
    """Dual-line frames of more than 96 beats, on each line in turn as the leading line: one that
    passes through and one that waits behind the other line's frame, each alone and with a twin."""
    feed, stim, prof, lines = ab_feed(rng, update_ops=0x16)
    feed.options["expect_overlong"] = 1
    edge = EdgePlacer(lines)

    def long_frame():
        return edge.sized(rng.randrange(100, 131), count=8)

    for lead in (0, 1):
        other = 1 - lead

        def block():
            # A datagram on the leading line alone that ends good gives it the lead
            t = edge.block()
            edge.put(lead, t, edge.sized(6))
            return t + 60

        # Passing through on the leading line, alone
        u = block()
        edge.put(lead, u, long_frame())

        # Passing through with a twin on the other line, which starts one edge earlier and is
        # preempted, starts in the same edge, or starts later and waits. The twin reaches its
        # 97th beat waiting (skew -1, 0), at the edge of its play (1), or playing (4, 9).
        for skew in (-1, 0, 1, 4, 9):
            u = block()
            twin = long_frame()
            edge.put(lead, u, twin)
            edge.put(other, u + skew, twin)

        # Waiting alone behind a 30-beat frame of the leading line, then played and cut
        u = block()
        edge.put(lead, u, edge.sized(30))
        edge.put(other, u + 10, long_frame())

        # Waiting alone behind a 96-beat frame, which is not cut, until its 97th beat (delay 0),
        # with its 97th beat at the edge of its play (1), or played before its 97th beat (2)
        for delay in (0, 1, 2):
            u = block()
            edge.put(lead, u, edge.sized(96))
            edge.put(other, u + delay, long_frame())

        # Waiting behind a 30-beat frame, with a twin that passes through on the leading line
        # when that frame ends, so it reaches its 97th beat waiting
        u = block()
        edge.put(lead, u, edge.sized(30))
        twin = long_frame()
        edge.put(other, u + 10, twin)
        edge.put(lead, u + 30, twin)

        # Waiting behind a 30-beat frame and played, with a twin on the leading line that waits
        # behind the play and is played after it
        u = block()
        edge.put(lead, u, edge.sized(30))
        twin = long_frame()
        edge.put(other, u + 10, twin)
        edge.put(lead, u + 40, twin)

    # Ordinary traffic after the long frames
    lines.cursor = edge.block()
    for _ in range(10):
        lines.datagram(skew=4)
    return feed, stim


def chain(edge, port, start, end):
    """Frames back to back on one line from edge start to the last beat at edge end, each judged new
    from the numbers that reserve() left unmarked, so the stream is never free for a play."""
    while start <= end:
        beats = end - start + 1
        if beats > 40:
            beats = edge.rng.randrange(16, 31)
            if end - start + 1 - beats < 10:
                beats = end - start + 1 - 10
        edge.put(port, start, edge.sized(beats, number=edge.unmarked.pop(0)))
        start += beats


def reserve(edge, port, t, count=24):
    """A datagram on one line alone, numbered count past the newest, so that it ends good, gives that
    line the lead and leaves the numbers before it unmarked inside the window. Those numbers are
    older than the newest, so the frames that carry them are judged new and move no lead."""
    first = edge.lines.number[edge.channel]
    edge.put(port, t, edge.sized(6, number=first + count))
    edge.lines.number[edge.channel] = first + count + 1
    edge.unmarked = list(range(first, first + count))
    return first + count


def released_overlong(edge):
    """Frames of more than 96 beats on each line whose 97th beat comes after their release: one that
    passes through and is judged new, one cut at a duplicate verdict and one at a stale verdict, and
    one that waits behind the other line's frame and is dropped as already received."""
    rng = edge.rng

    def long_frame(number):
        return edge.sized(rng.randrange(100, 131), number=number, count=8)

    for line in (0, 1):
        other = 1 - line
        t = edge.block()
        received = reserve(edge, line, t)
        edge.put(line, t + 60, long_frame(edge.unmarked.pop(0)))
        edge.put(line, edge.block(), long_frame(received))
        edge.put(line, edge.block(), long_frame((received - 200) & 0xFFFFFFFF))
        t = edge.block()
        edge.put(other, t, edge.sized(20, number=edge.unmarked.pop(0)))
        edge.put(line, t + 6, long_frame(received))


def gen_ab_play_drop(rng):
    """A waiting frame of more than 96 beats whose 97th beat arrives at an edge at which a play can
    start, as the first candidate with a frame of the other line waiting, with a first beat at that
    edge, and behind an earlier waiting frame of its own line or of the other line.

    Frames of one line pass through back to back, each judged new, so the stream is never free for
    a play while frame X and the long frame O behind it wait on the other line. When the chain ends
    at edge y, X is played from y + 2 and holds the stream to y + len(X) + 1, so the next play can
    start at c = y + len(X) + 3, at which O's 97th beat is captured."""
    feed, stim, prof, lines = ab_feed(rng)
    feed.options["expect_play_drop"] = 1
    edge = EdgePlacer(lines)
    for _ in range(6):
        lines.datagram(channel=edge.channel, skew=4)

    def long_frame():
        return edge.sized(rng.randrange(100, 131), number=edge.unmarked.pop(0), count=8)

    for lead in (0, 1):
        other = 1 - lead
        # O on the leading line: the other line waits (W), sends a first beat at c (Z), or both, and
        # O's 97th beat comes one edge before, at or one edge after c
        cases = [("waits", delta) for delta in (-1, 0, 1)] + [("first beat", 0), ("both", 0)]
        # O on the other line: a first beat of the leading line at c, or its waiting frame W ahead of O
        cases += [("lead first beat", 0), ("lead waits", 0), ("own line", 0)]
        for form, delta in cases:
            t = edge.block()
            reserve(edge, lead, t)
            u = t + 60
            x_line = lead if form in ("waits", "first beat", "both", "own line") else other
            y_line = 1 - x_line
            x_beats = rng.randrange(8, 21)
            x_start = u + 40 + delta
            if form == "own line":
                # The chain runs to c - 2, so X still waits at c and plays there ahead of O
                y = x_start + x_beats + 94
            else:
                y = x_start + 93 - delta
            c = y + x_beats + 3 if form != "own line" else y + 2
            # A frame of the chain starts six edges before X, so X's first beat comes after its verdict
            chain(edge, y_line, u, x_start - 7)
            chain(edge, y_line, x_start - 6, y)
            edge.put(x_line, x_start, edge.sized(x_beats, number=edge.unmarked.pop(0)))
            edge.put(x_line, x_start + x_beats, long_frame())
            if form in ("waits", "both"):
                edge.put(y_line, y + 2, edge.sized(6, number=edge.unmarked.pop(0)))
            if form == "lead waits":
                # After X's verdict, so that this first beat of the leading line does not preempt X
                edge.put(y_line, y + 7, edge.sized(5, number=edge.unmarked.pop(0)))
            if form in ("first beat", "both", "lead first beat"):
                edge.put(y_line, c, edge.sized(8, number=edge.unmarked.pop(0)))

    # Ordinary traffic after the long frames
    lines.cursor = edge.block()
    for _ in range(10):
        lines.datagram(skew=4)
    return feed, stim


def gen_ab_enable(rng):
    feed, stim, prof, lines = ab_feed(rng)
    feed.options["lines"] = 1
    feed.options["no_loss"] = 1
    for _ in range(20):
        lines.datagram(skew=5)
    # Enable line B in the middle of a frame, which resyncs every channel; line B's copy of that
    # frame started while it was disabled and is ignored
    lines.write_in_frame("LINE_CTRL", 3)
    for _ in range(30):
        lines.walk(-10, 10)
        lines.datagram(lose=(rng.randrange(8) == 0, rng.randrange(8) == 0))
    # Line A disabled in mid-traffic: only B's copies count from the next first beat
    lines.write_in_frame("LINE_CTRL", 2, skew=-2)
    for _ in range(20):
        lines.datagram(skew=-5)
    # Both again, then A alone
    lines.write_in_frame("LINE_CTRL", 3)
    for _ in range(20):
        lines.datagram(skew=rng.randrange(-8, 9))
    lines.write_in_frame("LINE_CTRL", 1)
    for _ in range(20):
        lines.datagram(skew=5)
    return feed, stim


class EdgePlacer:
    """Copies of chosen lengths at chosen edges, for the boundaries of the merge rules."""

    def __init__(self, lines):
        self.lines = lines
        self.rng = lines.rng
        self.channel = lines.channels[0]

    def number(self):
        value = self.lines.number[self.channel]
        self.lines.number[self.channel] = (value + 1) & 0xFFFFFFFF
        return value

    def sized(self, beats, number=None, reject=False, count=None):
        """A datagram frame of exactly this many beats, for the channel or for no filter entry.

        With count, the payload is split into that many messages of about equal length."""
        lines = self.lines
        header = lines.header(self.number() if number is None else number)
        room = BEAT * beats - self.rng.randrange(1, 9) - payload_offset() - len(header)
        messages = []
        while room >= MIN_MSG:
            if count is not None:
                length = room if len(messages) == count - 1 else room // (count - len(messages))
            else:
                length = min(room, self.rng.randrange(MIN_MSG, 150))
            if room - length < MIN_MSG:
                length = room
            messages.append(lines.prof.message(length=length))
            room -= length
        payload = lines.prof.datagram(messages, remnant=room, header=header)
        if reject:
            dport, dst = rejected_destination(self.rng)
        else:
            dport, dst = CHANNEL_DESTINATION[self.channel]
        data = build_frame(self.rng, payload, dport=dport, dst=dst)
        assert beats_of(data) == beats, (beats_of(data), beats)
        return data

    def put(self, port, start, data, fcs=0):
        assert start >= self.lines.free[port], (port, start, self.lines.free[port])
        self.lines.stim.copy(port, start, data, fcs=fcs)
        self.lines.free[port] = start + beats_of(data)
        self.lines.beats[port] += beats_of(data)

    def block(self):
        """Start of the next block, clear of everything before it."""
        return self.lines.later() + 300

    def lead_to_a(self, t):
        # A datagram on line A alone that ends good moves the lead to line A
        self.put(0, t, self.sized(6))


def gen_ab_waiting(rng):
    """Frames placed at the edges of the rules for waiting frames."""
    feed, stim, prof, lines = ab_feed(rng)
    edge = EdgePlacer(lines)

    # A frame of line B that starts the edge after the stream frees, while an earlier frame of
    # line B waits for its twin to leave the stream. Line A leads, and an errored frame of line B
    # holds the stream to u + 29. The twin is played from line A at u + 31 and leaves at u + 38,
    # so line B's copy, which met the play, is dropped as already received at u + 40.
    for delta in (0, 1, 2):
        t = edge.block()
        edge.lead_to_a(t)
        u = t + 60
        edge.put(1, u, edge.sized(30), fcs=1)
        twin = edge.sized(8)
        edge.put(0, u + 10, twin)
        edge.put(1, u + 31, twin)
        edge.put(1, u + 39 + delta, edge.sized(6))

    # A play of line A preempted by the leading line B after its errored last beat arrived: the
    # play starts at u + 21 with that beat, and its sequence beat would enter at u + 24
    for offset in (22, 23, 24, 25):
        t = edge.block()
        edge.put(1, t, edge.sized(6))
        u = t + 60
        edge.put(1, u, edge.sized(20))
        edge.put(0, u + 17, edge.sized(5), fcs=1)
        edge.put(1, u + offset, edge.sized(8))

    # A play of line B whose twin line A accepted, preempted by the leading line A at the edge of
    # its own errored last beat (u + 8) and one edge later. Its play starts at u + 6 and its
    # sequence beat is captured at u + 7. Preempted at u + 8, it still waits at u + 8 and is
    # dropped as already received at u + 9 and counted. Preempted at u + 9, it is dropped at u + 10
    # without a count.
    for offset in (8, 9):
        t = edge.block()
        edge.lead_to_a(t)
        u = t + 60
        twin = edge.sized(5)
        edge.put(0, u, twin)
        edge.put(1, u + 4, twin, fcs=1)
        edge.put(0, u + offset, edge.sized(8))
    return feed, stim


def gen_ab_edges(rng):
    """Frames placed at the edges where the merge rules change their outcome."""
    feed, stim, prof, lines = ab_feed(rng)
    edge = EdgePlacer(lines)

    # A leading first beat before, at and after the sequence beat of the other line's frame
    for offset in (2, 3, 4, 5):
        t = edge.block()
        edge.lead_to_a(t)
        both = edge.sized(10)
        edge.put(1, t + 60, both)
        edge.put(0, t + 60 + offset, both)

    # A leading first beat one edge before, at and after the start of a play of line B
    for delta in (-1, 0, 1):
        t = edge.block()
        edge.lead_to_a(t)
        edge.put(0, t + 60, edge.sized(30), fcs=1)
        edge.put(1, t + 65, edge.sized(40))
        edge.put(0, t + 91 + delta, edge.sized(8))

    # First beats of both lines one and two edges after a last beat that moves the lead
    for delta in (0, 1):
        t = edge.block()
        edge.lead_to_a(t)
        edge.put(1, t + 60, edge.sized(8))
        both = edge.sized(6)
        edge.put(0, t + 68 + delta, both)
        edge.put(1, t + 68 + delta, both)

    # A waiting frame whose errored last beat arrives before or at the start of its play
    for length in (24, 25, 27, 28):
        t = edge.block()
        edge.put(1, t, edge.sized(30), fcs=1)
        edge.put(0, t + 5, edge.sized(length), fcs=1)

    # Frames without a channel: on both lines, waiting, playing, and runts
    t = edge.block()
    stray = edge.sized(8, reject=True)
    edge.put(0, t, stray)
    edge.put(1, t, stray)
    t = edge.block()
    edge.put(0, t, edge.sized(20))
    edge.put(1, t + 5, edge.sized(8, reject=True))
    t = edge.block()
    edge.put(0, t, edge.sized(12))
    edge.put(1, t + 11, edge.sized(8, reject=True))
    t = edge.block()
    runt = bytes(rng.randrange(256) for _ in range(rng.randrange(8, 17)))
    edge.put(0, t, runt)
    edge.put(1, t, runt)
    edge.put(0, t + 20, edge.sized(12))
    edge.put(1, t + 25, runt)
    t = edge.block()
    other = bytearray(edge.sized(7))
    other[12:14] = b"\x86\xdd"
    edge.put(0, t, bytes(other))
    edge.put(1, t + 2, bytes(other))
    return feed, stim


def gen_ab_traffic(rng, count=200):
    """Skew that wanders, independent loss and FCS errors, for reset and swap tests."""
    feed, stim, prof, lines = ab_feed(rng)
    for _ in range(count):
        lines.walk(-25, 25)
        pick = rng.randrange(100)
        lose = (1, 0) if pick < 5 else (0, 1) if pick < 10 else (0, 0)
        fcs = (1, 0) if pick in (10, 11) else (0, 1) if pick in (12, 13) else (0, 0)
        lines.datagram(lose=lose, fcs=fcs, idle=rng.randrange(0, 30))
    return feed, stim


def gen_ab_swap(rng):
    feed, stim = gen_ab_traffic(rng)
    feed.options["no_loss"] = 1
    return feed, stim


# Largest skew of the A/B rate target, 2 us at 360 MHz
RATE_SKEW = 720


def gen_ab_rate(rng, beats=100000):
    """Identical datagrams of 16-byte messages at the 25 Gb/s line rate on both lines for a number of
    beats per line, a skew that moves between 0 and 2 us either way, and 1% independent loss."""
    feed, stim, prof, lines = ab_feed(rng, n_types=2)
    feed.types = {t: feed.types[t] for t in sorted(feed.types)[:2]}
    feed.options["no_loss"] = 1
    # Open at the largest skew, so that every run reaches it, then move at random
    target = RATE_SKEW * rng.choice((-1, 1))
    opening = True
    skew = 0
    widest = 0
    while min(lines.beats) < beats:
        opening = opening and skew != target
        if not opening and rng.randrange(150) == 0:
            target = rng.randrange(-RATE_SKEW, RATE_SKEW + 1)
        step = max(-8, min(8, target - skew))
        # A line whose delay shrinks can only catch up while the source pauses
        lines.cursor += max(0, max(0, -skew) - max(0, -(skew + step)), max(0, skew) - max(0, skew + step))
        skew += step
        widest = max(widest, abs(skew))
        msgs = [prof.message(t=rng.choice(sorted(feed.types)), length=16) for _ in range(MAX_MSGS)]
        lines.datagram(messages=msgs, lose=(rng.random() < 0.01, rng.random() < 0.01), skew=skew)
    print("kw_gen: %d datagrams, %d and %d beats on lines A and B, skew up to %d cycles" %
          (lines.datagrams, *lines.beats, widest), flush=True)
    return feed, stim


# Datagram w of ab_starve and the gap of line A that frames every 10 cycles leave
STARVE_BEFORE = 12
STARVE_AFTER = 48
STARVE_SKEW = 60


def gen_ab_starve(rng):
    """Line A at the line rate with minimum-size frames, one datagram w whose IPv4 options put its
    sequence beat at beat 5, and line A losing w and w + 4. Line B sends every datagram 60 cycles
    after line A."""
    field = SequenceField(0, 0, 0)
    framing = Framing(hdr_len=field.width, type_offset=2)
    feed = base_feed(rng, n_types=2, framing=framing, trigger_end=MIN_MSG - 1)
    feed.options["lines"] = 3
    feed.options["sequence_field"] = "0x%03x" % field.register()
    feed.options["no_loss"] = 1
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    lines = TwoLines(prof, field, channels=(0,))
    first = lines.number[0]
    starved = (first + STARVE_BEFORE) & 0xFFFFFFFF
    feed.options["starve_number"] = starved
    feed.options["expect_preemption_refused"] = 1

    # One 16-byte message per datagram, whose trigger is the frame's last byte
    for n in range(STARVE_BEFORE + 1 + STARVE_AFTER):
        number = (first + n) & 0xFFFFFFFF
        options = 6 if number == starved else 0
        data = lines.frame_bytes([prof.message(length=MIN_MSG)], 0, number, options=options)
        assert len(data) == (86 if options else 62), len(data)
        assert line_rate_cycles(len(data)) == (13 if options else 10)
        lost = number in (starved, (starved + 4) & 0xFFFFFFFF)
        lines.number[0] = (number + 1) & 0xFFFFFFFF
        lines.send(data, lose=(int(lost), 0), skew=STARVE_SKEW)
    print("kw_gen: %d datagrams, w = %d lost on line A with w + 4, line B %d cycles behind" %
          (lines.datagrams, starved, STARVE_SKEW), flush=True)
    return feed, stim


# Most messages in a datagram of ab_line_rate that a line loses or corrupts
LINE_RATE_MESSAGES = 2


def gen_ab_line_rate(rng, count=600):
    """Both lines at the line rate with a random skew, datagrams of random size with IPv4 options
    and 802.1Q tags, and isolated losses and FCS errors on either line."""
    feed, stim, prof, lines = ab_feed(rng)
    feed.options["no_loss"] = 1
    feed.options["expect_places_out_of_order"] = 1
    quiet = 0
    events = {"lost": [0, 0], "errored": [0, 0], "options": 0, "tagged": 0, "minimum": 0, "long": 0}
    sizes = []
    while lines.datagrams < count:
        # Runs of random sizes, of minimum-size frames, or of short frames that end in long ones
        if not sizes:
            kind = rng.randrange(3)
            if kind == 0:
                sizes = ["random"] * rng.randrange(4, 12)
            elif kind == 1:
                sizes = ["minimum"] * rng.randrange(6, 20)
            else:
                sizes = ["minimum"] * rng.randrange(3, 7) + ["long"] * rng.randrange(1, 3)
        size = sizes.pop(0)

        # A skew that wanders, with a jump now and then
        if rng.randrange(40) == 0:
            lines.skew = rng.randrange(-120, 121)
        else:
            lines.walk(-120, 120, step=6)

        if size == "minimum":
            messages = [prof.message(length=MIN_MSG)]
            events["minimum"] += 1
        elif size == "long":
            messages = [prof.message(length=rng.randrange(80, 120)) for _ in range(MAX_MSGS)]
            events["long"] += 1
        else:
            messages = [prof.message(length=rng.randrange(MIN_MSG, 120)) for _ in range(rng.randrange(1, MAX_MSGS + 1))]
        options = rng.choice([0, rng.randrange(1, 11)])
        vlan = rng.randrange(4096) if rng.randrange(4) == 0 else None
        events["options"] += options > 0
        events["tagged"] += vlan is not None

        # One loss or FCS error on one line, with at least three good datagrams between two of them.
        # Only short datagrams are lost or corrupted, because the copy that is then played holds the
        # stream while the other line's frames wait, and 4 frame places cannot hold the frames that
        # a line delivers during a long play.
        lose = [0, 0]
        fcs = [0, 0]
        quiet += 1
        if quiet > 3 and size != "long" and len(messages) <= LINE_RATE_MESSAGES and rng.randrange(4) == 0:
            port = rng.randrange(2)
            if rng.randrange(3):
                lose[port] = 1
                events["lost"][port] += 1
            else:
                fcs[port] = 1
                events["errored"][port] += 1
            quiet = 0
        channel = rng.choice(lines.channels)
        number = lines.number[channel]
        lines.number[channel] = (number + 1) & 0xFFFFFFFF
        data = lines.frame_bytes(messages, channel, number, options=options, vlan=vlan)
        lines.send(data, lose=tuple(lose), fcs=tuple(fcs))
    print("kw_gen: %d datagrams, %d and %d beats on lines A and B, %d with IPv4 options, %d tagged, %d of minimum size, "
          "%d long, lost %d and %d, errored %d and %d" %
          (lines.datagrams, *lines.beats, events["options"], events["tagged"], events["minimum"], events["long"],
           *events["lost"], *events["errored"]), flush=True)
    return feed, stim


def frame_of_beats(lines, beats, number, options=0, vlan=None):
    """A datagram frame of channel 0 with exactly this many beats, its payload split into messages
    of at least 16 bytes."""
    rng = lines.rng
    fixed = payload_offset(vlan, options) + lines.prof.framing.hdr_len
    low = max(BEAT * (beats - 1) + 1 - fixed, MIN_MSG)
    high = BEAT * beats - fixed
    assert low <= high, (beats, options, vlan)
    total = rng.randrange(low, high + 1)
    count = rng.randrange(1, min(MAX_MSGS, total // MIN_MSG) + 1)
    lengths = [MIN_MSG] * count
    for _ in range(total - MIN_MSG * count):
        lengths[rng.randrange(count)] += 1
    messages = [lines.prof.message(length=length) for length in lengths]
    data = lines.frame_bytes(messages, 0, number, options=options, vlan=vlan)
    assert beats_of(data) == beats, (beats_of(data), beats)
    return data


def single_channel_feed(rng, trigger_end=None):
    """Both lines on channel 0, with a 4-byte sequence number at the start of a short datagram
    header, so that a 7-beat frame with the longest IPv4 header still holds a message."""
    field = SequenceField(rng.randrange(0, 3), 0, rng.randrange(2))
    framing = Framing(hdr_len=field.offset + field.width, type_offset=2)
    feed = base_feed(rng, n_types=3, framing=framing, trigger_end=trigger_end)
    feed.options["lines"] = 3
    feed.options["sequence_field"] = "0x%03x" % field.register()
    feed.options["no_loss"] = 1
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    return feed, stim, prof, TwoLines(prof, field, channels=(0,))


# Range of the skew of ab_skew_options, line B behind line A
SKEW_OPTIONS_LOW = 96
SKEW_OPTIONS_HIGH = 105


def gen_ab_skew_options(rng, count=300):
    """Identical datagrams of channel 0 on both lines at the 25 Gb/s line rate, line B about 100
    cycles behind line A, in rounds. A round opens with datagram n, whose IPv4 options (IHL 15)
    make it 7 beats long with its sequence beat at beat 6. Line A then carries 5-beat frames, one
    of 4 or 5 beats starting 1 or 2 edges after line B's copy of n, and the next one at the line
    rate after it. Between rounds come 1 to 4 datagrams of random size."""
    feed, stim, prof, lines = single_channel_feed(rng)
    feed.options["records_at_latency"] = 1
    feed.options["no_delay_counters"] = 1
    feed.options["expect_exposed_cut"] = 1
    feed.options["no_wait_from0"] = 0
    lines.skew = rng.randrange(SKEW_OPTIONS_LOW, SKEW_OPTIONS_HIGH + 1)
    events = {"options": 0, "tagged": 0, "rounds": 0}

    def send(data):
        lines.number[0] = (lines.number[0] + 1) & 0xFFFFFFFF
        return lines.send(data)

    def sized(beats, options=0, vlan=None):
        events["options"] += options > 0
        events["tagged"] += vlan is not None
        return send(frame_of_beats(lines, beats, lines.number[0], options=options, vlan=vlan))

    def tag():
        return rng.randrange(4096) if rng.randrange(4) == 0 else None

    def filler():
        vlan = tag()
        return sized(5, options=rng.choice([0, 0, 1, 2, 3]), vlan=vlan)

    while lines.datagrams < count:
        # Datagrams of random size between rounds
        for _ in range(rng.randrange(1, 5)):
            messages = [prof.message(length=rng.randrange(MIN_MSG, 120))
                        for _ in range(rng.randrange(1, MAX_MSGS + 1))]
            options = rng.choice([0, rng.randrange(1, 11)])
            vlan = tag()
            events["options"] += options > 0
            events["tagged"] += vlan is not None
            send(lines.frame_bytes(messages, 0, lines.number[0], options=options, vlan=vlan))

        # Move the skew; a line whose delay shrinks catches up while both lines pause
        skew = rng.randrange(SKEW_OPTIONS_LOW, SKEW_OPTIONS_HIGH + 1)
        lines.cursor += max(0, lines.skew - skew)
        lines.skew = skew

        # Datagram n, then line A's frames up to the one that meets line B's copy of n
        starts = sized(7, options=10, vlan=tag())
        beats = rng.choice([4, 5, 5])
        at = starts[1] + (1 if beats == 5 else rng.choice([1, 2]))
        while at - lines.cursor > 12:
            filler()
        assert at >= lines.cursor, (at, lines.cursor)
        lines.cursor = at
        if beats == 5:
            filler()
        else:
            sized(4)

        # The next frame of line A, at the line rate
        filler()
        events["rounds"] += 1
    feed.options["no_wait_to0"] = lines.later() + 1
    print("kw_gen: %d datagrams, %d and %d beats on lines A and B, %d rounds, %d with IPv4 options, %d tagged, "
          "skew %d to %d cycles" % (lines.datagrams, *lines.beats, events["rounds"], events["options"], events["tagged"],
                                    SKEW_OPTIONS_LOW, SKEW_OPTIONS_HIGH), flush=True)
    return feed, stim


# Rounds of ab_runt_preempt at each edge of the runt after line B's first beat
RUNT_ROUNDS = 4
RUNT_OFFSETS = 5


def gen_ab_runt_preempt(rng):
    """Rounds in which line A leads and line B alone carries a dual-line frame of 4 to 6 beats,
    sequence beat 3, on a free stream, while line A delivers a one-beat frame of 14 to 16 bytes 0 to
    4 edges after its first beat. A datagram of line A alone before each round brings the lead back
    to line A."""
    feed, stim, prof, lines = single_channel_feed(rng, trigger_end=MIN_MSG - 1)
    feed.options["runt_rounds"] = 1
    edge = EdgePlacer(lines)
    offsets = [offset for offset in range(RUNT_OFFSETS) for _ in range(RUNT_ROUNDS)]
    rng.shuffle(offsets)
    for offset in offsets:
        t = edge.block()
        edge.put(0, t, frame_of_beats(lines, 6, edge.number()))
        if rng.randrange(2):
            edge.put(0, t + 20, frame_of_beats(lines, rng.randrange(4, 7), edge.number()))
        u = t + 60
        data = frame_of_beats(lines, rng.randrange(4, 7), edge.number())
        edge.put(1, u, data)
        # A runt of line A: the first bytes of that frame
        edge.put(0, u + offset, data[:rng.randrange(14, 17)])
    print("kw_gen: %d rounds, runts %d to %d edges after line B's first beat, %d of each" %
          (len(offsets), 0, RUNT_OFFSETS - 1, RUNT_ROUNDS), flush=True)
    return feed, stim


def state_feed(rng, n_insts=3):
    """Two types whose fields before and after the trigger drive every update op."""
    feed = Feed()
    feed.framing = Framing(hdr_len=rng.randrange(0, 8), type_offset=2)
    feed.filters = default_filters()
    # Key 0, fields 1 and 2 and the trigger 4 fit one beat of four lanes; fields 3 and 5 end after it
    feed.types[2] = Layout(0x21, 0, 4, {0: Desc(4, 2), 1: Desc(6, 2, 0, 1), 2: Desc(8, 4, 1, 0),
                                        4: Desc(12, 4), 3: Desc(16, 4, 0, 1), 5: Desc(20, 8)})
    feed.types[9] = Layout(0x32, 0, 4, {0: Desc(4, 2), 1: Desc(6, 2), 2: Desc(8, 4, 0, 1),
                                        3: Desc(16, 4, 1, 1), 4: Desc(20, 2), 5: Desc(24, 8, 0, 1)})
    for i in rng.sample(range(256), n_insts):
        feed.insts[i] = rng.randrange(1 << 16)
    feed.options["state_features"] = 100
    feed.options["spread_pool"] = 1
    feed.options["update_ops"] = "0x3e"
    feed.options["update_descs"] = "0x002e"
    feed.options["idle_max"] = 2
    return feed


def state_message(prof, index, kind="decision", length=None):
    """A message of instrument index with small field values, so that state words stay in range."""
    rng = prof.rng
    edge = {prof.feed.options.get("edge_writer"), prof.feed.options.get("edge_reader")}
    t = rng.choice([t for t in sorted(prof.feed.types) if t not in edge])
    lay = prof.feed.types[t]
    if kind == "flagged":
        t = 9
        lay = prof.feed.types[t]
        length = rng.randrange(MIN_MSG, lay.trigger_end + 1)
    elif length is None:
        length = rng.choice([MIN_MSG, lay.trigger_end + 1, 28, rng.randrange(16, 48)])
        length = max(length, lay.trigger_end + 1)
    values = {d: rng.randrange(-2000, 2000) & ((1 << (8 * ds.length)) - 1) for d, ds in lay.descs.items()}
    key = prof.feed.insts[index]
    code = unused_code(prof.feed) if kind == "unknown" else None
    if kind == "miss":
        key = prof.key_for(lay, miss=True)
    prof.stim.messages += 1
    return build_message(rng, prof.feed, prof.framing, lay, length, key, code=code, values=values)


def gen_fcs_state(rng):
    feed = state_feed(rng)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    insts = sorted(feed.insts)

    def some(index, count):
        return [state_message(prof, index) for _ in range(count)]

    def send(msgs, fcs=0, gap=0):
        return prof.frame(prof.datagram(msgs), gap=gap, fcs=fcs, dport=ACCEPT_PORT, dst=ACCEPT_GROUP)

    for _ in range(70):
        a = rng.choice(insts)
        b = rng.choice([i for i in insts if i != a])
        pick = rng.randrange(6)
        if pick == 0:
            # Errored frame, then a good one on the same instrument with no idle beat between
            send(some(a, rng.randrange(1, 5)), fcs=1)
            send(some(a, rng.randrange(1, 4)))
        elif pick == 1:
            # Records leave before the error and are retracted; later messages read the frame's updates
            tail = state_message(prof, rng.choice([a, b]), length=rng.choice([120, 200, 300]))
            send(some(a, rng.randrange(2, 6)) + [tail], fcs=1)
            send(some(a, rng.randrange(1, 4)))
        elif pick == 2:
            # Every outcome suppressed: the last beat follows the triggers closely
            send(some(a, rng.randrange(1, 4)), fcs=1)
            send(some(a, 1) + some(b, 1))
        elif pick == 3:
            # Errored frames back to back, then good ones, all on one instrument
            send(some(a, rng.randrange(1, 4)), fcs=1)
            send(some(a, rng.randrange(1, 4)), fcs=1)
            send(some(a, rng.randrange(1, 3)))
            send(some(a, rng.randrange(1, 3)))
        elif pick == 4:
            # Flagged passes and drops inside an errored frame
            msgs = some(a, 1) + [state_message(prof, a, kind="flagged"),
                                 state_message(prof, a, kind=rng.choice(["miss", "unknown"])),
                                 state_message(prof, a, kind="flagged")]
            tail = state_message(prof, a, length=rng.choice([40, 200]))
            send(msgs + [tail], fcs=1)
            send(some(a, 2))
        else:
            # Good frame, errored frame, good frame, mixing two instruments
            send(some(a, 2) + some(b, 2))
            send(some(b, 1) + some(a, 3), fcs=1)
            send(some(a, 1) + some(b, 1), gap=rng.randrange(0, 3))
    return feed, stim


EDGE_WRITER = 12
EDGE_READER = 13
EDGE_WORD = 7
EDGE_DESC = 7


def edge_feed(feed):
    """Add the two types of the edge frames, which share a layout on descriptors of their own."""
    descs = {6: Desc(4, 2), EDGE_DESC: Desc(8, 2, 1, 1), 8: Desc(12, 4)}
    feed.types[EDGE_WRITER] = Layout(0x43, 6, 8, dict(descs))
    feed.types[EDGE_READER] = Layout(0x54, 6, 8, dict(descs))
    feed.options["edge_writer"] = EDGE_WRITER
    feed.options["edge_reader"] = EDGE_READER
    feed.options["edge_word"] = EDGE_WORD
    feed.options["edge_desc"] = EDGE_DESC


def edge_message(prof, index, t, value):
    """A message of an edge type whose edge field carries value."""
    rng = prof.rng
    lay = prof.feed.types[t]
    length = rng.choice([MIN_MSG, 28, rng.randrange(16, 48)])
    values = {d: rng.randrange(-2000, 2000) & ((1 << (8 * ds.length)) - 1) for d, ds in lay.descs.items()}
    values[EDGE_DESC] = value
    prof.stim.messages += 1
    return build_message(rng, prof.feed, prof.framing, lay, length, prof.feed.insts[index], values=values)


def gen_fcs_state_cam(rng):
    feed = state_feed(rng)
    edge_feed(feed)
    stim = Stimulus(rng, feed)
    prof = Profile(rng, feed, stim)
    insts = sorted(feed.insts)
    start = payload_offset() + feed.framing.hdr_len
    for n in range(32):
        a = insts[n % len(insts)]
        b = insts[(n + 1) % len(insts)]
        variant = (n // 2) % 4
        fcs = (n // 8) % 2
        clear = n % 2
        # Short messages of instrument a, a long one of another instrument during which the commit
        # lands, and in variant 3 a message of a after the commit
        first = [state_message(prof, a)]
        if variant == 2:
            first.append(state_message(prof, a))
        filler = state_message(prof, b, length=640)
        last = [state_message(prof, a)] if variant == 3 else []
        offset = start + sum(len(m) for m in first)
        key_beat = (offset + 5) // BEAT
        # Issued 8 beats after the filler's key or later, the commit is seen by no lookup before it
        # and lands long before the filler ends
        window = "%d %d" % (key_beat + 8, key_beat + 10)
        if variant == 1:
            # A commit to another instrument must not discard the update of a
            action = "cam %s %d 0x%016x 1 %d" % (window, b, feed.insts[b], clear)
        else:
            action = "cam %s %d 0x%016x 1 %d" % (window, a, feed.insts[a], clear)
        prof.frame(prof.datagram(first + [filler] + last), gap=8, fcs=fcs, actions=[action],
                   dport=ACCEPT_PORT, dst=ACCEPT_GROUP)
        # Messages of a after the commit has settled read its state
        follow = [state_message(prof, a) for _ in range(rng.randrange(1, 4))]
        prof.frame(prof.datagram(follow), gap=40, dport=ACCEPT_PORT, dst=ACCEPT_GROUP)

    # A later message of a in the frame looks up just before the commit that discards the first
    # message's update (w = k + 8), or, past a 400-byte message of b, just after it (b = k - 8). The
    # testbench places each commit on its edge. The first message is of the edge writer type, whose
    # update increments the edge word, and the later one of the edge reader type, whose edge field
    # holds the threshold of the edge feature, so the lookup's side decides the feature's bin.
    value = rng.randrange(1, 2000)
    feed.options["edge_value"] = value
    for n in range(12):
        a = insts[n % len(insts)]
        b = insts[(n + 1) % len(insts)]
        after = n % 2
        clear = (n // 2) % 2
        writer = edge_message(prof, a, EDGE_WRITER, rng.randrange(1, 2000))
        reader = edge_message(prof, a, EDGE_READER, value)
        if after:
            msgs = [writer, state_message(prof, b, length=400), reader]
        else:
            msgs = [writer, reader, state_message(prof, b, length=640)]
        edge = "cam_edge %d %s %d 0x%016x 1 %d" % (2 if after else 1, "after" if after else "before", a,
                                                  feed.insts[a], clear)
        prof.frame(prof.datagram(msgs), gap=8, actions=[edge], dport=ACCEPT_PORT, dst=ACCEPT_GROUP)
        follow = [state_message(prof, a) for _ in range(rng.randrange(1, 4))]
        prof.frame(prof.datagram(follow), gap=40, dport=ACCEPT_PORT, dst=ACCEPT_GROUP)
    return feed, stim


TESTS = {
    "smoke": gen_smoke,
    # The model self-check reads no stimulus, but the runner always generates one
    "model_selfcheck": gen_smoke,
    "registers": gen_registers,
    "random": gen_random,
    "latency_sweep": gen_sweep,
    "swap": gen_swap,
    "shared_beat": gen_shared_beat,
    "field_after_trigger": gen_field_after_trigger,
    "state_before_key": gen_state_before_key,
    "no_feature_lanes": gen_no_feature_lanes,
    "cam_rewrite": gen_cam_rewrite,
    "act_in_flight": gen_act_in_flight,
    "remnant_cut": gen_remnant_cut,
    "lane_alignment": gen_lane_alignment,
    "cam_miss": lambda rng: gen_kind(rng, "miss"),
    "unknown_type": lambda rng: gen_kind(rng, "unknown"),
    "same_instrument": gen_same_instrument,
    "lane_pressure": gen_lane_pressure,
    "state_forwarding": gen_state_forwarding,
    "header_limits": gen_header_limits,
    "saturation": gen_saturation,
    "score_limits": gen_score_limits,
    "missing_features": gen_missing_features,
    "truncated": gen_truncated,
    "retract": gen_retract,
    "accept_boundary": gen_accept_boundary,
    "swap_rejected": gen_swap_rejected,
    "log": gen_log,
    "reset": gen_reset,
    "reset_idle": gen_reset,
    "reset_frame": gen_reset,
    "reset_datagram": gen_reset,
    "reset_scan": gen_reset,
    "reset_drain": gen_long_messages,
    "reset_axil": gen_reset,
    "reset_log": gen_log,
    "reset_first_cycle": gen_reset,
    "reset_pulse": gen_reset,
    "axil_handshake": gen_long_messages,
    "arm_pool": gen_reset,
    "rate": gen_rate,
    "latency_soak": gen_soak,
    "swap_under_load": gen_swap_under_load,
    "frame_limits": gen_frame_limits,
    "fcs_back_to_back": gen_fcs_back_to_back,
    "fcs_state": gen_fcs_state,
    "fcs_state_cam": gen_fcs_state_cam,
    "swap_drain": gen_swap_drain,
    "live_edges": gen_live_edges,
    "config_ordering": gen_registers,
    "ab_identical": gen_ab_identical,
    "ab_lead_change": gen_ab_lead_change,
    "ab_loss": gen_ab_loss,
    "ab_fcs_twin": gen_ab_fcs_twin,
    "ab_fcs_single": gen_ab_fcs_single,
    "ab_error_burst": gen_ab_error_burst,
    "ab_channels": gen_ab_channels,
    "ab_edges": gen_ab_edges,
    "ab_waiting": gen_ab_waiting,
    "ab_line_down": gen_ab_line_down,
    "ab_idle_limit": gen_ab_idle_limit,
    "ab_overflow": gen_ab_overflow,
    "ab_overlong": gen_ab_overlong,
    "ab_play_drop": gen_ab_play_drop,
    "ab_enable": gen_ab_enable,
    "ab_reset": gen_ab_traffic,
    "ab_swap": gen_ab_swap,
    "ab_rate": gen_ab_rate,
    "ab_starve": gen_ab_starve,
    "ab_line_rate": gen_ab_line_rate,
    "ab_skew_options": gen_ab_skew_options,
    "ab_runt_preempt": gen_ab_runt_preempt,
}


def main():
    parser = argparse.ArgumentParser(description="Kawau-GBDT stimulus generator")
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--size", type=int, default=0,
                        help="beats for rate, messages for latency_soak (0 keeps the full size)")
    args, extra = parser.parse_known_args()
    # Simulation plusargs may follow; +SIZE=n sets the size
    for item in extra:
        if item.startswith("+SIZE="):
            args.size = int(item.split("=", 1)[1])
        elif not item.startswith("+"):
            parser.error("unknown argument %s" % item)
    rng = random.Random(args.seed * 7919 + sum(map(ord, args.test)))
    print("kw_gen: test %s seed %d" % (args.test, args.seed), flush=True)
    if args.test == "rate" and args.size:
        feed, stim = gen_rate(rng, beats=args.size)
    elif args.test == "latency_soak" and args.size:
        feed, stim = gen_soak(rng, messages=args.size)
    elif args.test == "ab_rate" and args.size:
        feed, stim = gen_ab_rate(rng, beats=args.size)
    elif args.test == "ab_line_rate" and args.size:
        feed, stim = gen_ab_line_rate(rng, count=args.size)
    else:
        feed, stim = TESTS[args.test](rng)
    os.makedirs(args.out, exist_ok=True)
    feed.write(os.path.join(args.out, "feed.txt"))
    stim.write(os.path.join(args.out, "frames.txt"))
    print("kw_gen: wrote %d frames, %d messages to %s" % (stim.frames, stim.messages, args.out), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
