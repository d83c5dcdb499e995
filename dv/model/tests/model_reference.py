# scalar transcription of the decoder, slow on purpose, to check the vectorized model

CORR = [3, 2, 2, 2, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0]
KNOWN = [0] + [-1024] * 15
UNIFORM = [0] * 16


def parity(value):
    return bin(value).count("1") & 1


def wrap(value):
    value %= 1 << 14
    return value - (1 << 14) if value >= 1 << 13 else value


def sat(value, bits):
    limit = (1 << (bits - 1)) - 1
    return max(-limit, min(limit, value))


def ceil_div(a, b):
    return -(-a // b)


class Half:
    def __init__(self, g0, g1, algorithm, lsa, lz, tail, carried, num_engines, window, ext_scale):
        self.g0, self.g1 = g0, g1
        self.corr = CORR if algorithm == 0 else [0] * 16
        self.lsa = [int(v) for v in lsa]
        self.lz = [int(v) for v in lz]
        self.tail = tail
        self.carried = carried or {}
        self.length = len(lsa)
        self.window = window
        self.segment = window * ceil_div(self.length, num_engines * window)
        self.ext_scale = ext_scale

    def maxstar(self, p, q):
        d = wrap(p - q)
        m = p if d >= 0 else q
        return wrap(m + self.corr[min(abs(d), 15)])

    def branch(self, k, s, a):
        u = a ^ parity((self.g0 >> 1) & 0xF & s)
        c = ((self.g1 & 1) & a) ^ parity((self.g1 >> 1) & 0xF & s)
        nxt = ((s << 1) | a) & 0xF
        gamma = (self.lsa[k] if u == 0 else 0) + (self.lz[k] if c == 0 else 0)
        gammac = self.lz[k] if c == 0 else 0
        return u, nxt, gamma, gammac

    def alpha_step(self, k, alpha):
        candidates = [[] for _ in range(16)]
        for s in range(16):
            for a in (0, 1):
                _, nxt, gamma, _ = self.branch(k, s, a)
                candidates[nxt].append(wrap(alpha[s] + gamma))
        return [self.maxstar(*pair) for pair in candidates]

    def beta_step(self, k, beta):
        out = []
        for s in range(16):
            values = []
            for a in (0, 1):
                _, nxt, gamma, _ = self.branch(k, s, a)
                values.append(wrap(beta[nxt] + gamma))
            out.append(self.maxstar(*values))
        return out

    def beta_end(self):
        if self.tail is None:
            return list(UNIFORM)
        beta = list(KNOWN)
        for t in range(3, -1, -1):
            lb, lc = int(self.tail[2 * t]), int(self.tail[2 * t + 1])
            new = []
            for s in range(16):
                gt = (lb if parity((self.g0 >> 1) & 0xF & s) == 0 else 0) + (
                    lc if parity((self.g1 >> 1) & 0xF & s) == 0 else 0
                )
                new.append(wrap(beta[(s << 1) & 0xF] + gt))
            beta = new
        return beta

    def extrinsic(self, k, alpha, beta):
        totals = []
        for u in (0, 1):
            t = []
            for s in range(16):
                a = u ^ parity((self.g0 >> 1) & 0xF & s)
                _, nxt, _, gammac = self.branch(k, s, a)
                t.append(wrap(alpha[s] + gammac + beta[nxt]))
            while len(t) > 1:
                t = [self.maxstar(t[2 * i], t[2 * i + 1]) for i in range(len(t) // 2)]
            totals.append(t[0])
        return wrap(totals[0] - totals[1])

    def run(self):
        length, size, width = self.length, self.segment, self.window
        segments = ceil_div(length, size)
        stored = {"alpha": {}, "beta": {}}
        alphas = [None] * length
        for p in range(segments):
            alpha = list(KNOWN) if p == 0 else list(self.carried.get("alpha", {}).get(p * size, UNIFORM))
            for k in range(p * size, min((p + 1) * size, length)):
                alphas[k] = alpha
                alpha = self.alpha_step(k, alpha)
            if p + 1 < segments:
                stored["alpha"][(p + 1) * size] = [sat(wrap(v - alpha[0]), 10) for v in alpha]

        end_beta = self.beta_end()
        le = [0] * length
        for m in range(ceil_div(length, width)):
            end = min((m + 1) * width, length)
            if end == length:
                beta = end_beta
            else:
                ahead = min(end + width, length)
                beta = end_beta if ahead == length else list(self.carried.get("beta", {}).get(ahead, UNIFORM))
                for k in range(ahead - 1, end - 1, -1):
                    beta = self.beta_step(k, beta)
            for k in range(end - 1, m * width - 1, -1):
                le[k] = self.extrinsic(k, alphas[k], beta)
                beta = self.beta_step(k, beta)
            stored["beta"][m * width] = [sat(wrap(v - beta[0]), 10) for v in beta]

        app = [self.lsa[k] + le[k] for k in range(length)]
        les = [sat((v * self.ext_scale + 8) // 16, 10) for v in le]
        return le, app, les, stored


def crc_register(bits, degree, poly, init):
    mask = (1 << degree) - 1
    register = init & mask
    for bit in bits:
        feedback = ((register >> (degree - 1)) & 1) ^ int(bit)
        register = (register << 1) & mask
        if feedback:
            register ^= poly & mask
    return register


def decode(job, x, z1, z2, tail, pi, num_engines, window):
    length = job.block_len
    x = [int(v) for v in x]
    tails = (list(tail[:8]), list(tail[8:])) if job.terminated else (None, None)
    carried = [{}, {}]
    xm = [0] * length
    y_ext = [0] * length
    y_dec = [0] * length
    result, hard, soft = 1, None, None
    for h in range(2 * job.iter_cap + 1):
        if h % 2 == 0:
            la = [0] * length if h == 0 else y_ext
            lsa = [sat(x[k] + la[k], 10) for k in range(length)]
            half = Half(job.g0, job.g1, job.algorithm, lsa, z1, tails[0], carried[0], num_engines, window, job.ext_scale)
            le, app, les, carried[0] = half.run()
            xm = [sat(x[k] + les[k], 10) for k in range(length)]
            if h >= 2:
                hard = [int(v < 0) for v in app]
                soft = [sat(v, 8) for v in app]
                no_zero = all(v != 0 for v in app)
                stable = job.stab_en and no_zero and hard == y_dec
                crc_ok = job.crc_en and no_zero and crc_register(hard, job.crc_degree, job.crc_poly, job.crc_init) == 0
                if stable or crc_ok:
                    result = 0
                    break
        else:
            lsa = [xm[pi[j]] for j in range(length)]
            half = Half(job.g0, job.g1, job.algorithm, lsa, z2, tails[1], carried[1], num_engines, window, job.ext_scale)
            le, app, les, carried[1] = half.run()
            for j in range(length):
                y_ext[pi[j]] = les[j]
                y_dec[pi[j]] = int(app[j] < 0)
    crc_pass = bool(job.crc_en) and crc_register(hard, job.crc_degree, job.crc_poly, job.crc_init) == 0
    return hard, soft, h + 1, result, crc_pass
