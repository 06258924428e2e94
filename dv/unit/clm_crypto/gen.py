#!/usr/bin/env python3
"""Write crypto unit stimuli and expected results from the reference model."""

import os
import pathlib
import random
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from model import crypto  # noqa: E402
from model import frames as fr  # noqa: E402

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
GROUP_SLOTS = 4
TX, RX = 0, 1
STATUS_OK, STATUS_MIC_FAIL, STATUS_NO_KEY, STATUS_KEY_CHANGED = 0, 1, 2, 3
CIPHER_CODE = {crypto.CCMP_128: 0, crypto.GCMP_256: 1}


def read_case(name):
    """Key-value lines of a typed-in vector file."""
    values = {}
    for line in (CASES / name).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            key, value = line.split(None, 1)
            values[key] = value.strip()
    return values


def beats(data):
    """64-bit beats, octet 0 in bits 7:0, with the octet count of each."""
    out = []
    for i in range(0, len(data), 8):
        chunk = data[i:i + 8]
        out.append((int.from_bytes(chunk.ljust(8, b"\0"), "little"), len(chunk)))
    return out


class Writer:
    def __init__(self, seed, slots):
        self.lines = []
        self.rng = random.Random(seed)
        self.slots = slots
        self.keys = crypto.KeyCache(slots)
        self.frames = 0

    def emit(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def key(self, slot, cipher, key, tx_pn, spp=False, valid=True):
        self.keys.write(slot, cipher, key, tx_pn, spp, valid)
        self.emit("KEY", slot, CIPHER_CODE[cipher], int(spp), int(valid), f"{tx_pn:012x}",
                  f"{int.from_bytes(key.ljust(32, bytes(1)), 'little'):064x}")

    def state(self, slot):
        written, valid, cipher, spp, gen, tx_pn = self.keys.state(slot)
        self.emit("STATE", slot, int(written), int(valid), CIPHER_CODE[cipher], int(spp), gen,
                  f"{tx_pn:012x}")

    def frame(self, direction, slot, gen, key_id, pn, length, header, body_in, body_out,
              status, out_gen, compare=True):
        hdr_beats = beats(header)
        ins = [(d, n, 1) for d, n in hdr_beats] + [(d, n, 0) for d, n in beats(body_in)]
        outs = [(d, n, 1) for d, n in beats(bytes(out_header(direction, header)))]
        outs += [(d, n, 0) for d, n in beats(body_out)]
        self.emit("FRAME", direction, slot, gen, key_id, f"{pn:012x}", length, len(ins), len(outs),
                  status, out_gen, int(compare))
        for index, (data, count, is_header) in enumerate(ins):
            self.emit("I", f"{data:016x}", count, is_header, int(index == len(ins) - 1))
        for index, (data, count, is_header) in enumerate(outs):
            self.emit("O", f"{data:016x}", count, is_header, int(index == len(outs) - 1))
        self.frames += 1

    def tx(self, slot, header, body, gen=None, key_id=None, status=STATUS_OK, compare=True):
        """Transmit frame, with the PN taken from the model's key cache."""
        keys = self.keys
        valid, current_gen, pn = keys.take_pn(slot)
        self.emit("TAKE", slot, int(valid), current_gen, f"{pn or 0:012x}")
        if not valid:
            pn = self.rng.getrandbits(48)
        cipher = keys.cipher[slot] if valid else crypto.CCMP_128
        key_id = slot & 1 if key_id is None else key_id
        sealed = crypto.protect(cipher, keys.key[slot][:crypto.KEY_LEN[cipher]], header, body, pn,
                                key_id, keys.spp[slot])
        self.frame(TX, slot, current_gen if gen is None else gen, key_id, pn, len(body), header,
                   body, sealed[len(header):], status, current_gen, compare)
        return pn

    def rx(self, slot, header, body, pn, flip=None, status=STATUS_OK):
        """Receive frame protected by the model; flip names a bit of the
        encrypted data and MIC to corrupt."""
        keys = self.keys
        cipher = keys.cipher[slot]
        header = bytearray(header)
        header[1] |= fr.FLAG_PROTECTED
        header = bytes(header)
        sealed = crypto.protect(cipher, keys.key[slot][:crypto.KEY_LEN[cipher]], header, body, pn,
                                slot & 1, keys.spp[slot])
        data = bytearray(sealed[len(header) + crypto.SECURITY_HEADER_LEN:])
        plain = bytearray(body)
        if flip is not None:
            data[flip // 8] ^= 1 << (flip % 8)
            if flip // 8 < len(body):
                plain[flip // 8] ^= 1 << (flip % 8)
            status = STATUS_MIC_FAIL
        # The receive engine takes the body length with its MIC
        self.frame(RX, slot, 0, 0, pn, len(data), header, bytes(data), bytes(plain), status,
                   keys.gen[slot], status != STATUS_NO_KEY)


def out_header(direction, header):
    header = bytearray(header)
    if direction == TX:
        header[1] |= fr.FLAG_PROTECTED
    return header


def random_header(rng, kind):
    """Data header of one of the kinds the unit takes."""
    ra, ta, a3 = (f"02:00:00:00:{rng.randrange(256):02x}:{i:02x}" for i in range(3))
    sn = rng.randrange(4096)
    four = kind in ("data4", "qos4", "qos4_htc")
    qos = kind.startswith("qos")
    htc = kind.endswith("htc")
    if qos:
        header = bytearray(fr.qos_data_header(ra, ta, a3, sn, rng.randrange(16),
                                              duration=rng.randrange(65536),
                                              amsdu=rng.random() < 0.5, retry=rng.random() < 0.5,
                                              ht_control=htc))
        header[24] |= rng.choice([0, 0x10, 0x60])
        if four:
            header[24:24] = fr.mac(f"02:00:00:00:00:{rng.randrange(256):02x}")
    else:
        header = bytearray(fr.data_header(ra, ta, a3, sn, duration=rng.randrange(65536),
                                          retry=rng.random() < 0.5))
        if four:
            header += fr.mac(f"02:00:00:00:00:{rng.randrange(256):02x}")
    header[22] = (header[22] & 0xF0) | rng.randrange(16)
    header[1] |= (fr.FLAG_TO_DS | fr.FLAG_FROM_DS) if four else 0
    header[1] |= rng.choice([0, 0x10, 0x20, 0x30])
    assert len(header) == crypto.header_len(bytes(header))
    return bytes(header)


KINDS = ["data", "qos", "data4", "qos4", "qos_htc", "qos4_htc"]


def random_length(rng):
    pick = rng.random()
    if pick < 0.3:
        return rng.randrange(1, 49)
    if pick < 0.4:
        return rng.randrange(2280, 2305)
    return rng.randrange(1, 2305)


def known_answers(w):
    """Typed-in standard vectors."""
    for line in (CASES / "aes_fips197.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, key, plain, cipher = line.split()
            w.emit("AES", int(len(key) == 64), key.ljust(64, "0"), plain, cipher)
    gcm = read_case("gcm_256.txt")
    aad = bytes.fromhex(gcm["aad"])
    plain = bytes.fromhex(gcm["plaintext"])
    w.emit("GCM", gcm["key"], gcm["iv"], len(aad), aad.ljust(32, b"\0").hex(), len(plain),
           plain.ljust(64, b"\0").hex(), bytes.fromhex(gcm["ciphertext"]).ljust(64, b"\0").hex(),
           gcm["tag"])

    # Standard CCMP vector through the transmit engine, checked against the model first
    ccmp = read_case("ccmp_128.txt")
    key = bytes.fromhex(ccmp["key"])
    header = bytes.fromhex(ccmp["header"])
    pn = int(ccmp["pn"], 16)
    plain = bytes.fromhex(ccmp["plaintext"])
    sealed = crypto.protect(crypto.CCMP_128, key, header, plain, pn, int(ccmp["key_id"]))
    assert sealed[len(header):].hex() == ccmp["body"], "model disagrees with the CCMP vector"
    w.key(3, crypto.CCMP_128, key, pn)
    w.emit("SYNC")
    got = w.tx(3, header, plain)
    assert got == pn


def main(small=False):
    """Stimuli for the large build, or the small one with its 8 stations."""
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    stations = 8 if small else 128
    group = 2 * stations
    w = Writer(11, group + GROUP_SLOTS)
    rng = w.rng
    known_answers(w)

    # Keys of both ciphers, pairwise and group, one slot with SPP A-MSDU
    pair = 4 if small else 40
    slots = {0: crypto.CCMP_128, 1: crypto.GCMP_256, pair: crypto.GCMP_256,
             pair + 1: crypto.CCMP_128, group - 1: crypto.CCMP_128, group: crypto.GCMP_256,
             group + 3: crypto.CCMP_128}
    spp_slots = {pair + 1, group}
    for slot, cipher in slots.items():
        w.key(slot, cipher, rng.randbytes(crypto.KEY_LEN[cipher]), rng.randrange(1, 1 << 40),
              spp=slot in spp_slots)
    w.emit("SYNC")
    w.emit("BP", 30, 30)

    # Random MPDUs of every kind in both directions
    rx_pn = {}
    spare = 10 if small else 100
    for batch in range(3):
        for index in range(60):
            # Write an unused slot while frames of other slots are in flight
            if index == 30:
                w.key(spare, crypto.GCMP_256, rng.randbytes(32), batch + 1)
            slot = rng.choice(list(slots))
            header = random_header(rng, rng.choice(KINDS))
            body = rng.randbytes(random_length(rng))
            w.tx(slot, header, body)
            rx_slot = rng.choice(list(slots))
            rx_pn[rx_slot] = rx_pn.get(rx_slot, 0) + rng.randrange(1, 1000)
            body = rng.randbytes(random_length(rng))
            tag_len = crypto.MIC_LEN[w.keys.cipher[rx_slot]]
            flip = rng.randrange(8 * (len(body) + tag_len)) if rng.random() < 0.2 else None
            w.rx(rx_slot, random_header(rng, rng.choice(KINDS)), body, rx_pn[rx_slot], flip)

        # Rewrite two keys between frames, the generation steps
        w.emit("SYNC")
        for slot in rng.sample(sorted(slots), 2):
            cipher = rng.choice([crypto.CCMP_128, crypto.GCMP_256])
            slots[slot] = cipher
            w.key(slot, cipher, rng.randbytes(crypto.KEY_LEN[cipher]), 1, spp=slot in spp_slots)
        w.emit("SYNC")

    valid, gen, pn = w.keys.take_pn(spare)
    w.emit("TAKE", spare, int(valid), gen, f"{pn or 0:012x}")

    # PN taken under an older generation, and a slot without a key
    w.tx(0, random_header(rng, "qos"), rng.randbytes(100),
         gen=(w.keys.gen[0] - 1) % crypto.GEN_MOD,
         status=STATUS_KEY_CHANGED)
    w.tx(7, random_header(rng, "qos"), rng.randbytes(100), status=STATUS_NO_KEY, compare=False)
    w.rx(7, random_header(rng, "qos4"), rng.randbytes(100), 5, status=STATUS_NO_KEY)
    w.emit("SYNC")

    # PN allocation and replay check
    for _ in range(40):
        slot = rng.choice(list(slots) + [7, 300])
        valid, gen, pn = w.keys.take_pn(slot)
        w.emit("TAKE", slot, int(valid), gen, f"{pn or 0:012x}")
    for _ in range(4):
        valid, gen, pn = w.keys.take_pn(1)
        w.emit("TAKE", 1, int(valid), gen, f"{pn or 0:012x}")

    # Slot state read back after the takes, the key itself never
    w.emit("SYNC")
    for slot in sorted(set(slots) | {7, spare}):
        w.state(slot)

    # Back-to-back checks of one counter: a replay leaves it alone
    gen = w.keys.gen[1]
    for pn in (2000, 2000, 1999, 2000, 2001, 1500, 2005, 2005):
        w.emit("REPLAY", 1, 5, gen, f"{pn:012x}", w.keys.replay(1, 5, gen, pn))
    counters = {}
    for _ in range(300):
        slot = rng.choice(list(slots) + [7])
        tid = rng.randrange(16)
        base = counters.get((slot, tid), 1000)
        pn = base + rng.randrange(-3, 6)
        gen = w.keys.gen[slot] if rng.random() < 0.9 else (w.keys.gen[slot] + 1) % crypto.GEN_MOD
        answer = w.keys.replay(slot, tid, gen, pn)
        if answer == crypto.REPLAY_PASS:
            counters[(slot, tid)] = pn
        w.emit("REPLAY", slot, tid, gen, f"{pn:012x}", answer)
    w.emit("SYNC")

    # A slot written once a frame of it has started: the frame keeps its key
    for direction, slot in ((TX, 0), (RX, 1)):
        header = random_header(rng, "qos")
        if direction == TX:
            w.tx(slot, header, rng.randbytes(2000))
        else:
            w.rx(slot, header, rng.randbytes(2000), 1)
        w.emit("STARTED", direction)
        w.key(slot, w.keys.cipher[slot], rng.randbytes(crypto.KEY_LEN[w.keys.cipher[slot]]), 50)
        w.emit("SYNC")
        if direction == TX:
            w.tx(slot, header, rng.randbytes(100))
        else:
            w.rx(slot, header, rng.randbytes(100), 2)
        w.emit("SYNC")

    # A rewrite clears the slot's replay counters
    w.key(0, crypto.CCMP_128, rng.randbytes(16), 1)
    w.emit("SYNC")
    for tid in range(3):
        w.emit("REPLAY", 0, tid, w.keys.gen[0], f"{5:012x}", w.keys.replay(0, tid, w.keys.gen[0], 5))
        w.emit("REPLAY", 0, tid, w.keys.gen[0], f"{5:012x}", w.keys.replay(0, tid, w.keys.gen[0], 5))
    w.emit("SYNC")

    # Reset in mid-traffic, then a table write in the first cycle after it
    for _ in range(4):
        slot = rng.choice([s for s in slots if w.keys.valid[s]])
        w.tx(slot, random_header(rng, "qos"), rng.randbytes(rng.randrange(1, 2305)))
        w.rx(slot, random_header(rng, "qos"), rng.randbytes(rng.randrange(1, 2305)), 1)
    w.emit("RESET", 300)
    w.keys = crypto.KeyCache(w.slots)
    w.key(pair, crypto.GCMP_256, rng.randbytes(32), 77)
    w.emit("SYNC")
    w.tx(pair, random_header(rng, "qos"), rng.randbytes(300))
    w.rx(pair, random_header(rng, "data"), rng.randbytes(300), 9)
    for slot in (0, 1, pair + 1):
        valid, gen, pn = w.keys.take_pn(slot)
        w.emit("TAKE", slot, int(valid), gen, f"{pn or 0:012x}")
    w.emit("SYNC")

    # Throughput without backpressure
    w.emit("BP", 0, 0)
    for slot, cipher in ((0, crypto.CCMP_128), (1, crypto.GCMP_256)):
        w.key(slot, cipher, rng.randbytes(crypto.KEY_LEN[cipher]), 1)
        w.emit("SYNC")
        for size in (1500, 64):
            for direction in (TX, RX):
                name = f"{'tx' if direction == TX else 'rx'}_{cipher}_{size}"
                w.emit("MEASURE", name)
                for _ in range(12):
                    header = random_header(rng, "qos")
                    if direction == TX:
                        w.tx(slot, header, rng.randbytes(size))
                    else:
                        rx_pn[slot] = rx_pn.get(slot, 0) + 1
                        w.rx(slot, header, rng.randbytes(size), rx_pn[slot])
                w.emit("SYNC")
    w.emit("END")
    path = pathlib.Path(out) / "stim.txt"
    path.write_text("\n".join(w.lines) + "\n")
    print(f"gen: {w.frames} frames, {len(w.lines)} lines in {path}")


if __name__ == "__main__":
    main()
