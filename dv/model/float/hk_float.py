"""Floating-point turbo code reference: the code definition of the interface
specification with exact log-MAP decoding over the whole block."""

import numpy as np

FILLER_LLR = 1.0e3


def xor_bits(value):
    return bin(value).count("1") & 1


def crc_remainder(bits, poly, length):
    if length == 0:
        return 0
    mask = (1 << length) - 1
    top = 1 << (length - 1)
    state = 0
    for bit in bits:
        feedback = (1 if state & top else 0) ^ int(bit)
        state = (state << 1) & mask
        if feedback:
            state ^= poly & mask
    return state


def crc_pass(bits, poly, length):
    return length > 0 and crc_remainder(bits, poly, length) == 0


class Code:
    """One job's code: constituent code, QPP, filler, CRC, rate matching and
    constellation. Field names follow the decode descriptor."""

    def __init__(self, k, nu=3, fb=0b1011, ff=0b1101, term=1, f1=31, f2=64, filler=0,
                 crc_len=24, crc_poly=0x864CFB, e=None, k0=0, modulation=0, rr=128,
                 amp=512, labels=None, perm=None):
        self.k = k
        self.nu = nu
        self.fb = fb
        self.ff = ff
        self.term = term
        self.f1 = f1
        self.f2 = f2
        self.filler = filler
        self.crc_len = crc_len
        self.crc_poly = crc_poly
        self.k0 = k0
        self.modulation = modulation
        self.rr = rr
        self.amp = amp
        self.qm = (2, 3, 4)[modulation]
        self.points = 1 << self.qm
        self.labels = list(range(16)) if labels is None else list(labels)
        self.perm = list(range(32)) if perm is None else list(perm)
        self.tail_len = (4 * nu + 2) // 3 if term else 0
        self.stream_len = k + self.tail_len
        self.rows = 8 * ((self.stream_len + 255) // 256)
        self.ncb = 96 * self.rows
        self.e = self.nonnull_count() if e is None else e
        steps = np.arange(k, dtype=np.int64)
        self.pi = (f1 * steps + f2 * steps * steps) % k
        self.states = 1 << nu
        mask = self.states - 1
        self.next_state = np.zeros((self.states, 2), dtype=np.int64)
        self.parity = np.zeros((self.states, 2), dtype=np.int64)
        for s in range(self.states):
            for u in range(2):
                a = u ^ xor_bits(fb & s & mask)
                self.next_state[s, u] = (a << (nu - 1)) | (s >> 1)
                self.parity[s, u] = (((ff >> nu) & 1) & a) ^ xor_bits(ff & s & mask)
        # two predecessors of every state
        self.prev_state = np.zeros((self.states, 2), dtype=np.int64)
        self.prev_input = np.zeros((self.states, 2), dtype=np.int64)
        count = np.zeros(self.states, dtype=np.int64)
        for s in range(self.states):
            for u in range(2):
                target = self.next_state[s, u]
                self.prev_state[target, count[target]] = s
                self.prev_input[target, count[target]] = u
                count[target] += 1
        assert np.all(count == 2)

    # code definition

    def is_null(self, s, n):
        if n < self.k:
            return s < 2 and n < self.filler
        return 3 * (n - self.k) + s >= 4 * self.nu

    def nonnull_count(self):
        return sum(not self.is_null(s, n) for s in range(3) for n in range(self.stream_len))

    def make_block(self, payload):
        payload = [int(b) for b in payload]
        assert len(payload) == self.k - self.filler - self.crc_len
        remainder = crc_remainder(payload, self.crc_poly, self.crc_len)
        crc_bits = [(remainder >> (self.crc_len - 1 - j)) & 1 for j in range(self.crc_len)]
        return np.array([0] * self.filler + payload + crc_bits, dtype=np.int64)

    def encode(self, u):
        def run(bits):
            state = 0
            parity = []
            for bit in bits:
                parity.append(self.parity[state, bit])
                state = self.next_state[state, bit]
            tail = []
            if self.term:
                for _ in range(self.nu):
                    bit = xor_bits(self.fb & state & (self.states - 1))
                    tail += [bit, self.parity[state, bit]]
                    state = self.next_state[state, bit]
                assert state == 0
            return parity, tail

        parity1, tail1 = run(u)
        parity2, tail2 = run(u[self.pi])
        tail = tail1 + tail2
        streams = [list(u), parity1, parity2]
        for s in range(2):
            for n in range(self.filler):
                streams[s][n] = -1
        for j in range(self.tail_len):
            for s in range(3):
                streams[s].append(tail[3 * j + s] if 3 * j + s < 4 * self.nu else -1)
        return [np.array(d, dtype=np.int64) for d in streams]

    def circular(self, streams):
        w = []
        for d in streams:
            for read_col in range(32):
                for r in range(self.rows):
                    n = 32 * r + self.perm[read_col]
                    w.append(d[n] if n < self.stream_len else -1)
        return np.array(w, dtype=np.int64)

    def transmit(self, w):
        bits = []
        pos = []
        index = self.k0
        for _ in range(self.e):
            while w[index % self.ncb] < 0:
                index += 1
            bits.append(w[index % self.ncb])
            pos.append(index % self.ncb)
            index += 1
        return np.array(bits, dtype=np.int64), np.array(pos, dtype=np.int64)

    def to_labels(self, bits):
        groups = bits.reshape(-1, self.qm)
        weights = 1 << np.arange(self.qm - 1, -1, -1)
        return groups @ weights

    # constellation

    def angle(self, point):
        if self.modulation == 0:
            return 45 + 90 * point
        if self.modulation == 1:
            return 45 * point
        return 45 + 90 * point if point < 4 else 15 + 30 * (point - 4)

    def ideal_points(self):
        result = []
        for point in range(self.points):
            radius = float(self.amp)
            if self.modulation == 2 and point < 4:
                radius = self.amp * self.rr / 256.0
            phase = np.deg2rad(self.angle(point))
            result.append(radius * np.exp(1j * phase))
        return np.array(result)

    def symbol_energy(self):
        return float(np.mean(np.abs(self.ideal_points()) ** 2))

    def modulate(self, lbl):
        point_of = np.zeros(16, dtype=np.int64)
        for point in range(self.points - 1, -1, -1):
            point_of[self.labels[point]] = point
        return self.ideal_points()[point_of[lbl]]

    def demap(self, y, sigma2):
        """Exact bit LLRs, positive favours 0; y is [..., symbols] complex."""
        pts = self.ideal_points()
        metric = -np.abs(y[..., None] - pts) ** 2 / (2.0 * sigma2)
        out = []
        for q in range(self.qm):
            bit = np.array([(self.labels[p] >> (self.qm - 1 - q)) & 1 for p in range(self.points)])
            zero = np.logaddexp.reduce(metric[..., bit == 0], axis=-1)
            one = np.logaddexp.reduce(metric[..., bit == 1], axis=-1)
            out.append(zero - one)
        return np.stack(out, axis=-1).reshape(*y.shape[:-1], -1)

    def positions(self):
        streams = [np.array([-1 if self.is_null(s, n) else 0 for n in range(self.stream_len)])
                   for s in range(3)]
        return self.transmit(self.circular(streams))[1]

    def load(self, image):
        """Decoder inputs from images [B, Ncb]."""
        batch = image.shape[0]
        index = np.zeros((3, self.stream_len), dtype=np.int64)
        inverse = np.zeros(32, dtype=np.int64)
        for read_col, col in enumerate(self.perm):
            inverse[col] = read_col
        for s in range(3):
            for n in range(self.stream_len):
                index[s, n] = s * 32 * self.rows + self.rows * inverse[n % 32] + n // 32
        streams = image[:, index]
        for s in range(3):
            for n in range(self.stream_len):
                if s == 0 and n < self.filler:
                    streams[:, s, n] = FILLER_LLR
                elif self.is_null(s, n):
                    streams[:, s, n] = 0.0
        ls = streams[:, 0, :self.k]
        lp1 = streams[:, 1, :self.k]
        lp2 = streams[:, 2, :self.k]
        lt = np.zeros((batch, 4 * self.nu if self.term else 0))
        for m in range(lt.shape[1]):
            lt[:, m] = streams[:, m % 3, self.k + m // 3]
        return ls, lp1, lp2, lt

    # decoder

    def crc_matrix(self):
        """Remainder of every single bit of u_F .. u_K-1, so that a batch is
        checked by one product modulo 2."""
        length = self.k - self.filler
        if self.crc_len == 0:
            return None
        mask = (1 << self.crc_len) - 1
        power = (1 << self.crc_len) & mask ^ (self.crc_poly & mask)
        powers = []
        for _ in range(length):
            powers.append(power)
            carry = power >> (self.crc_len - 1)
            power = (power << 1) & mask
            if carry:
                power ^= self.crc_poly & mask
        rows = [powers[length - 1 - i] for i in range(length)]
        return np.array([[(r >> j) & 1 for j in range(self.crc_len)] for r in rows],
                        dtype=np.int64)

    def crc_ok(self, hd, matrix):
        if matrix is None:
            return np.zeros(hd.shape[0], dtype=bool)
        return ~np.any((hd[:, self.filler:] @ matrix) % 2, axis=1)

    def map_decode(self, ls, la, lp, tail_ls, tail_lp):
        """Exact log-MAP over the whole block, returns extrinsic and LLR [B, K]."""
        batch, steps = ls.shape
        states = self.states
        a_value = ls + la
        zero_input = np.array([1.0, 0.0])
        zero_parity = (self.parity == 0).astype(float)
        parity_term = lp.T[:, :, None, None] * zero_parity[None, None, :, :]
        gamma = a_value.T[:, :, None, None] * zero_input + parity_term
        gamma_in = gamma[:, :, self.prev_state, self.prev_input]

        alpha = np.empty((steps + 1, batch, states))
        alpha[0] = -np.inf
        alpha[0][:, 0] = 0.0
        for x in range(steps):
            cand = alpha[x][:, self.prev_state] + gamma_in[x]
            nxt = np.logaddexp(cand[:, :, 0], cand[:, :, 1])
            alpha[x + 1] = nxt - nxt.max(axis=1, keepdims=True)

        beta = np.empty((steps + 1, batch, states))
        if self.term:
            end = np.full((batch, states), -np.inf)
            end[:, 0] = 0.0
            for i in range(self.nu - 1, -1, -1):
                tail_gamma = (tail_ls[:, i, None, None] * zero_input
                              + tail_lp[:, i, None, None] * zero_parity)
                cand = tail_gamma + end[:, self.next_state]
                end = np.logaddexp(cand[:, :, 0], cand[:, :, 1])
            beta[steps] = end - end.max(axis=1, keepdims=True)
        else:
            beta[steps] = 0.0
        for x in range(steps - 1, -1, -1):
            cand = gamma[x] + beta[x + 1][:, self.next_state]
            prev = np.logaddexp(cand[:, :, 0], cand[:, :, 1])
            beta[x] = prev - prev.max(axis=1, keepdims=True)

        total = alpha[:steps, :, :, None] + parity_term + beta[1:][:, :, self.next_state]
        metric = np.logaddexp.reduce(total, axis=2)
        extrinsic = (metric[:, :, 0] - metric[:, :, 1]).T
        return extrinsic, a_value + extrinsic

    def decode(self, ls, lp1, lp2, lt, max_half=16, stop_crc=True, stop_stab=False, scale=1.0):
        """Turbo decoding of a batch; returns hard decisions [B, K] and
        half-iterations used per frame."""
        batch = ls.shape[0]
        ext_a = np.zeros((batch, self.k))
        ext_b = np.zeros((batch, self.k))
        hd_out = np.zeros((batch, self.k), dtype=np.int64)
        half_out = np.zeros(batch, dtype=np.int64)
        done = np.zeros(batch, dtype=bool)
        previous = None
        nu = self.nu
        tail = lt if self.term else np.zeros((batch, 4 * nu))
        matrix = self.crc_matrix()
        for h in range(1, max_half + 1):
            live = ~done
            if h % 2 == 1:
                extrinsic, llr = self.map_decode(ls[live], ext_a[live], lp1[live],
                                                 tail[live, 0:2 * nu:2], tail[live, 1:2 * nu:2])
                ext_b[live] = scale * extrinsic
                hd_live = (llr < 0).astype(np.int64)
            else:
                extrinsic, llr = self.map_decode(ls[live][:, self.pi], ext_b[live][:, self.pi],
                                                 lp2[live], tail[live, 2 * nu::2],
                                                 tail[live, 2 * nu + 1::2])
                rows = np.flatnonzero(live)
                ext_a[rows[:, None], self.pi[None, :]] = scale * extrinsic
                hd_live = np.zeros((rows.size, self.k), dtype=np.int64)
                hd_live[:, self.pi] = (llr < 0).astype(np.int64)
            hd = np.zeros((batch, self.k), dtype=np.int64)
            hd[live] = hd_live
            crc_ok = self.crc_ok(hd, matrix)
            stable = (np.all(hd == previous, axis=1) if previous is not None
                      else np.zeros(batch, dtype=bool))
            stop = live & ((stop_crc & crc_ok) | (stop_stab & stable) | (h == max_half))
            hd_out[stop] = hd[stop]
            half_out[stop] = h
            done |= stop
            previous = hd
            if done.all():
                break
        return hd_out, half_out

    def encode_batch(self, blocks):
        """Streams [B, 3, D] of a batch of K-bit blocks, -1 at null positions."""
        batch = blocks.shape[0]
        mask = self.states - 1

        def run(bits):
            state = np.zeros(batch, dtype=np.int64)
            parity = np.empty((batch, self.k), dtype=np.int64)
            for step in range(self.k):
                parity[:, step] = self.parity[state, bits[:, step]]
                state = self.next_state[state, bits[:, step]]
            tail = []
            if self.term:
                feedback = np.array([xor_bits(self.fb & s & mask) for s in range(self.states)])
                for _ in range(self.nu):
                    bit = feedback[state]
                    tail += [bit, self.parity[state, bit]]
                    state = self.next_state[state, bit]
            return parity, tail

        parity1, tail1 = run(blocks)
        parity2, tail2 = run(blocks[:, self.pi])
        tail = tail1 + tail2
        streams = np.full((batch, 3, self.stream_len), -1, dtype=np.int64)
        streams[:, 0, :self.k] = blocks
        streams[:, 1, :self.k] = parity1
        streams[:, 2, :self.k] = parity2
        streams[:, 0:2, :self.filler] = -1
        for j in range(self.tail_len):
            for s in range(3):
                if 3 * j + s < 4 * self.nu:
                    streams[:, s, self.k + j] = tail[3 * j + s]
        return streams

    def stream_index(self):
        """Stream slot (s * D + n) of every transmitted bit."""
        slot = np.array([s * self.stream_len + n for s in range(3)
                         for n in range(self.stream_len)])
        streams = [np.where([self.is_null(s, n) for n in range(self.stream_len)], -1,
                            slot[s * self.stream_len:(s + 1) * self.stream_len])
                   for s in range(3)]
        return self.transmit(self.circular(streams))[0]


def random_payloads(code, batch, rng):
    return rng.integers(0, 2, size=(batch, code.k - code.filler - code.crc_len))


def simulate_frames(code, batch, ebn0_db, rng, max_half=16, stop_crc=True, stop_stab=False):
    """Frames through AWGN and the float decoder; returns the number of frame
    errors (decoded block other than the sent block) and half-iterations."""
    positions = code.positions()
    slots = code.stream_index()
    info = code.k - code.filler
    esn0 = 10.0 ** (ebn0_db / 10.0) * info * code.qm / code.e
    sigma2 = code.symbol_energy() / (2.0 * esn0)
    blocks = np.array([code.make_block(p) for p in random_payloads(code, batch, rng)])
    bits = code.encode_batch(blocks).reshape(batch, -1)[:, slots]
    weights = 1 << np.arange(code.qm - 1, -1, -1)
    symbols = code.modulate(bits.reshape(batch, -1, code.qm) @ weights)
    noise = rng.normal(0.0, np.sqrt(sigma2), size=(2,) + symbols.shape)
    llr = code.demap(symbols + noise[0] + 1j * noise[1], sigma2)
    image = np.zeros((batch, code.ncb))
    for b in range(batch):
        np.add.at(image[b], positions, llr[b])
    ls, lp1, lp2, lt = code.load(image)
    hd, half = code.decode(ls, lp1, lp2, lt, max_half=max_half, stop_crc=stop_crc,
                           stop_stab=stop_stab)
    errors = np.any(hd[:, code.filler:] != blocks[:, code.filler:], axis=1)
    return int(errors.sum()), half
