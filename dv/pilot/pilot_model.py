"""Pilot estimator reference: preamble reference, phase terms and corrected pilots, from the interface specification and the unit's phase rule."""
import numpy as np


def sequence(init, count=840):
    c = list(init)
    while len(c) < count:
        n = len(c) - 9
        c.append(c[n + 4] ^ c[n])
    return np.array(c[:count])


PREAMBLE = sequence([1] * 9)
PILOT = sequence([1, 0, 1, 0, 0, 1, 0, 1, 0])


def used(nfft):
    return 840 if nfft == 1024 else 420


def bin_of(k, nu):
    k = np.asarray(k)
    return np.where(k < nu // 2, k - nu // 2, k - nu // 2 + 1)


def even_carriers(nu):
    k = np.arange(nu)
    return k[bin_of(k, nu) % 2 == 0]


def preamble_symbol(nu):
    """Value of every even used carrier, indexed by carrier."""
    x = np.zeros(nu, complex)
    for m, k in enumerate(even_carriers(nu)):
        x[k] = (1 - 2 * PREAMBLE[2 * m]) + 1j * (1 - 2 * PREAMBLE[2 * m + 1])
    return x


def pilot_carriers(sym, nu):
    return np.arange(3 * (sym % 4), nu, 12)


def preamble_reference(y_pre, nu):
    """Least squares on the grid points; odd bins take the mean of the even
    bins around them, bin +1 takes bin +2 alone."""
    x = preamble_symbol(nu)
    ls = np.zeros(nu, complex)
    ev = even_carriers(nu)
    ls[ev] = y_pre[ev] * np.conj(x[ev]) / 2
    grid = nu // 3
    ref = np.zeros(grid, complex)
    for g in range(grid):
        k = 3 * g
        b = bin_of(k, nu)
        if b % 2 == 0:
            ref[g] = ls[k]
        elif b == 1:
            ref[g] = ls[k + 1]
        else:
            ref[g] = (ls[k - 1] + ls[k + 1]) / 2
    return ref


def wrap16(x):
    return int((int(x) + 32768) % 65536 - 32768)


def track(y_pre, y_data, nfft, mask):
    """y_pre[a][k], y_data[m][a][k]. Returns per symbol the corrected pilots
    c[a][g], cpe and slope codes, following the shared-reference rule."""
    nu = used(nfft)
    ants = [a for a in range(len(y_pre)) if (mask >> a) & 1]
    anchor = {a: preamble_reference(y_pre[a], nu) for a in ants}
    state = {a: anchor[a].copy() for a in ants}
    slope_prev = 0
    out = []
    for m, y in enumerate(y_data):
        ks = pilot_carriers(m, nu)
        gs = ks // 3
        b = bin_of(ks, nu)
        sign = 1 - 2 * PILOT[ks]
        pre_turn = np.exp(-2j * np.pi * slope_prev * 2.0 ** -22 * b)
        low = 0
        high = 0
        moment = 0
        ls = {}
        for a in ants:
            ls[a] = y[a][ks] * sign
            ref = (anchor[a][gs] + state[a][gs]) / 2
            z = ls[a] * np.conj(ref) * pre_turn
            low += np.sum(z[ks < nu // 2])
            high += np.sum(z[ks >= nu // 2])
            moment += np.sum(z * b)
        step = int(np.clip(np.round(np.angle(high * np.conj(low)) / (2 * np.pi) / (nu // 2) * 2 ** 22), -2048, 2047))
        slope = int(np.clip(slope_prev + ((step + 1) >> 1), -32768, 32767))
        common = low + high - 1j * ((step + 1) >> 1) * 2 * np.pi * 2.0 ** -22 * moment
        cpe = wrap16(np.round(np.angle(common) / (2 * np.pi) * 2 ** 16))
        theta = 2 * np.pi * (cpe * 2.0 ** -16 + slope * 2.0 ** -22 * b)
        corrected = {}
        for a in ants:
            c = ls[a] * np.exp(-1j * theta)
            corrected[a] = c
            state[a][gs] = (state[a][gs] + c) / 2
        out.append(dict(cpe=cpe, slope=slope, grid=gs, c=corrected, ls=ls))
        slope_prev = slope
    return out


def track_previous_pilot(y_pre, y_data, nfft, mask):
    """The rule this unit replaces: each carrier against its own previous
    pilot (or the preamble reference for its first). Returns corrected pilots."""
    nu = used(nfft)
    ants = [a for a in range(len(y_pre)) if (mask >> a) & 1]
    last = {a: preamble_reference(y_pre[a], nu) for a in ants}
    out = []
    for m, y in enumerate(y_data):
        ks = pilot_carriers(m, nu)
        gs = ks // 3
        b = bin_of(ks, nu)
        sign = 1 - 2 * PILOT[ks]
        total = 0
        pairs = 0
        ls = {a: y[a][ks] * sign for a in ants}
        for a in ants:
            z = ls[a] * np.conj(last[a][gs])
            total += np.sum(z)
            pairs += np.sum(z[1:] * np.conj(z[:-1]))
        slope = np.angle(pairs) / 12
        cpe = np.angle(total * np.exp(-1j * slope * np.mean(b)))
        theta = cpe + slope * (b - np.mean(b))
        corrected = {}
        for a in ants:
            corrected[a] = ls[a] * np.exp(-1j * theta)
            last[a][gs] = corrected[a]
        out.append(dict(grid=gs, c=corrected))
    return out
