"""GF(64) LDPC codes: the field, team-made random codes, systematic encoding and the layered
min-max decoder, bit-exact in fixed point and in double precision."""

from dataclasses import dataclass
from functools import cached_property

import numpy as np

GF_POLY = 0b1000011
GF_BITS = 6
GF_SIZE = 64
GF_ORDER = GF_SIZE - 1
GF_VALUE_MAX = 63
GF_SOFT_MAX = 7
GF_COLUMNS_MAX = 200
GF_ROWS_MAX = 100
GF_INFO_MAX = 128
GF_DEGREE_MIN = 2
GF_DEGREE_MAX = 8
GF_ENTRIES_MAX = 512
STANDARD_CODES = ((200, 100), (88, 44), (96, 48))

ENTRY_COLUMN_MASK = 0x7FF
ENTRY_LAST_SHIFT = 11
ENTRY_COEF_SHIFT = 12


# field tables

def _tables():
    exp = np.zeros(2 * GF_ORDER, dtype=np.int64)
    log = np.full(GF_SIZE, -1, dtype=np.int64)
    value = 1
    for power in range(GF_ORDER):
        exp[power] = exp[power + GF_ORDER] = value
        log[value] = power
        value <<= 1
        if value & GF_SIZE:
            value ^= GF_POLY
    if sorted(exp[:GF_ORDER]) != list(range(1, GF_SIZE)):
        raise ValueError("the field polynomial is not primitive")

    mul = np.zeros((GF_SIZE, GF_SIZE), dtype=np.int64)
    for a in range(1, GF_SIZE):
        for b in range(1, GF_SIZE):
            mul[a, b] = exp[log[a] + log[b]]
    inverse = np.zeros(GF_SIZE, dtype=np.int64)
    inverse[1:] = exp[(GF_ORDER - log[1:]) % GF_ORDER]
    return exp, log, mul, inverse


EXP, LOG, MUL, INVERSE = _tables()
ELEMENTS = np.arange(GF_SIZE)
XOR = ELEMENTS[:, None] ^ ELEMENTS[None, :]
BIT_WEIGHTS = 1 << np.arange(GF_BITS - 1, -1, -1)
# element bits, bit 5 first, as (64, 6)
ELEMENT_BITS = (ELEMENTS[:, None] >> np.arange(GF_BITS - 1, -1, -1)[None, :]) & 1


def gf_mul(a, b):
    return int(MUL[a, b])


def gf_exp(k):
    return int(EXP[k % GF_ORDER])


def gf_log(a):
    if not 0 < a < GF_SIZE:
        raise ValueError("the log of an element is defined for 1 to 63")
    return int(LOG[a])


def gf_inverse(a):
    if not 0 < a < GF_SIZE:
        raise ValueError("0 has no inverse")
    return int(INVERSE[a])


# codes

@dataclass
class GfCode:
    n: int
    m: int
    rows: list

    @property
    def k(self):
        return self.n - self.m

    @property
    def entries(self):
        return sum(len(row) for row in self.rows)

    def check(self):
        """Raise on a list outside the specification's limits."""
        if not (0 < self.m < self.n <= GF_COLUMNS_MAX and self.m <= GF_ROWS_MAX
                and self.k <= GF_INFO_MAX):
            raise ValueError(f"a ({self.n}, {self.k}) code is outside the limits")
        if len(self.rows) != self.m:
            raise ValueError(f"the list has {len(self.rows)} rows, not {self.m}")
        if self.entries > GF_ENTRIES_MAX:
            raise ValueError(f"the list has {self.entries} entries")
        for r, row in enumerate(self.rows):
            columns = [column for column, _ in row]
            if not GF_DEGREE_MIN <= len(row) <= GF_DEGREE_MAX:
                raise ValueError(f"row {r} has {len(row)} entries")
            if len(set(columns)) != len(columns) or max(columns) >= self.n:
                raise ValueError(f"row {r} names a column twice or beyond n")
            if not all(0 < coef < GF_SIZE for _, coef in row):
                raise ValueError(f"row {r} has a zero coefficient")

    @cached_property
    def matrix(self):
        matrix = np.zeros((self.m, self.n), dtype=np.int64)
        for r, row in enumerate(self.rows):
            for column, coef in row:
                matrix[r, column] = coef
        return matrix

    @cached_property
    def parity_map(self):
        """(m, k) matrix that gives the parity symbols from the information symbols."""
        augmented = np.concatenate([self.matrix[:, self.k:], self.matrix[:, :self.k]], axis=1)
        reduced, pivots = row_reduce(augmented, self.m)
        if pivots != list(range(self.m)):
            raise ValueError("the parity part of the code is singular")
        return reduced[:, self.m:]

    @cached_property
    def plan(self):
        return DecodePlan(self)


def row_reduce(matrix, columns):
    """Reduced row echelon form over the field, pivoting on the first `columns` columns in
    order, and the pivot columns."""
    work = np.array(matrix, dtype=np.int64)
    pivots = []
    row = 0
    for column in range(columns):
        found = np.nonzero(work[row:, column])[0]
        if not len(found):
            continue
        pivot = row + found[0]
        work[[row, pivot]] = work[[pivot, row]]
        work[row] = MUL[INVERSE[work[row, column]], work[row]]
        for other in np.nonzero(work[:, column])[0]:
            if other != row:
                work[other] ^= MUL[work[other, column], work[row]]
        pivots.append(column)
        row += 1
        if row == work.shape[0]:
            break
    return work, pivots


def _grow_edges(n, capacities, column_degrees, rng):
    """Progressive edge growth: each new edge of a column goes to a row with room that is
    farthest from the column in the graph so far, the least loaded on a tie."""
    m = len(capacities)
    rows_of = [[] for _ in range(n)]
    columns_of = [[] for _ in range(m)]
    for column in rng.permutation(n):
        column = int(column)
        for _ in range(column_degrees[column]):
            open_rows = [r for r in range(m) if len(columns_of[r]) < capacities[r]
                         and r not in rows_of[column]]
            if not open_rows:
                return None
            depth = _row_depths(column, rows_of, columns_of, m)
            unreached = [r for r in open_rows if depth[r] is None]
            if unreached:
                candidates = unreached
            else:
                farthest = max(depth[r] for r in open_rows)
                candidates = [r for r in open_rows if depth[r] == farthest]
            least = min(len(columns_of[r]) for r in candidates)
            candidates = [r for r in candidates if len(columns_of[r]) == least]
            row = int(rng.choice(candidates))
            rows_of[column].append(row)
            columns_of[row].append(column)
    if any(len(columns_of[r]) != capacities[r] for r in range(m)):
        return None
    return columns_of


def _row_depths(column, rows_of, columns_of, m):
    depth = [None] * m
    frontier = list(rows_of[column])
    seen_columns = {column}
    level = 0
    while frontier:
        following = []
        for r in frontier:
            if depth[r] is None:
                depth[r] = level
                for other in columns_of[r]:
                    if other not in seen_columns:
                        seen_columns.add(other)
                        following.extend(rows_of[other])
        frontier = [r for r in following if depth[r] is None]
        level += 1
    return depth


def _finish_code(n, m, columns_of, rng, attempts):
    """Random coefficients and a column order that puts an invertible parity part last."""
    for _ in range(attempts):
        matrix = np.zeros((m, n), dtype=np.int64)
        for r, columns in enumerate(columns_of):
            matrix[r, columns] = rng.integers(1, GF_SIZE, len(columns))
        shuffled = rng.permutation(n)
        _, pivots = row_reduce(matrix[:, shuffled], n)
        if len(pivots) < m:
            continue
        pivot_columns = [int(shuffled[p]) for p in pivots]
        chosen = set(pivot_columns)
        order = [int(column) for column in shuffled if column not in chosen] + pivot_columns
        position = {column: index for index, column in enumerate(order)}
        rows = [sorted((position[column], int(matrix[r, column])) for column in columns)
                for r, columns in enumerate(columns_of)]
        code = GfCode(n, m, rows)
        return code
    return None


def make_code(n, m, seed, row_weight=4, attempts=20):
    """Random code whose rows have `row_weight` entries and whose columns share the entries
    evenly (weight 2 for the standard sizes), with large cycles and non-zero coefficients."""
    rng = np.random.default_rng(seed)
    total = m * row_weight
    base, extra = divmod(total, n)
    for _ in range(attempts):
        degrees = [base + 1] * extra + [base] * (n - extra)
        degrees = [degrees[index] for index in rng.permutation(n)]
        columns_of = _grow_edges(n, [row_weight] * m, degrees, rng)
        if columns_of is None:
            continue
        code = _finish_code(n, m, columns_of, rng, attempts)
        if code is not None:
            code.check()
            return code
    raise RuntimeError(f"no ({n}, {n - m}) code of row weight {row_weight} in {attempts} "
                       "attempts")


def make_random_code(n, m, seed, degree_min=GF_DEGREE_MIN, degree_max=GF_DEGREE_MAX,
                     attempts=50):
    """Random code with row weights drawn from `degree_min` to `degree_max` and at most the
    specification's number of entries."""
    rng = np.random.default_rng(seed)
    for _ in range(attempts):
        weights = [int(weight) for weight in rng.integers(degree_min, degree_max + 1, m)]
        if sum(weights) > GF_ENTRIES_MAX:
            continue
        base, extra = divmod(sum(weights), n)
        degrees = [base + 1] * extra + [base] * (n - extra)
        degrees = [degrees[index] for index in rng.permutation(n)]
        columns_of = _grow_edges(n, weights, degrees, rng)
        if columns_of is None:
            continue
        code = _finish_code(n, m, columns_of, rng, attempts)
        if code is not None:
            code.check()
            return code
    raise RuntimeError(f"no random ({n}, {n - m}) code in {attempts} attempts")


def code_entries(code):
    return [column | (index == len(row) - 1) << ENTRY_LAST_SHIFT | coef << ENTRY_COEF_SHIFT
            for row in code.rows for index, (column, coef) in enumerate(row)]


def code_from_entries(entries, n, m):
    """Code of a list read from the code memory, row 0 first, `last` ending each row."""
    rows = []
    row = []
    for word in entries:
        row.append((word & ENTRY_COLUMN_MASK, word >> ENTRY_COEF_SHIFT & GF_VALUE_MAX))
        if word >> ENTRY_LAST_SHIFT & 1:
            rows.append(row)
            row = []
            if len(rows) == m:
                break
    return GfCode(n, m, rows)


# encoding

def encode_batch(code, info):
    """Codewords of every row of a (frames, k) array of information symbols."""
    info = np.asarray(info, dtype=np.int64)
    if info.shape[-1] != code.k:
        raise ValueError(f"a ({code.n}, {code.k}) code takes {code.k} information symbols")
    if info.min(initial=0) < 0 or info.max(initial=0) >= GF_SIZE:
        raise ValueError("an information symbol is not a field element")
    products = MUL[code.parity_map[None, :, :], info[:, None, :]]
    parity = np.bitwise_xor.reduce(products, axis=2)
    return np.concatenate([info, parity], axis=1)


def encode(code, info):
    return [int(symbol) for symbol in encode_batch(code, [list(info)])[0]]


def syndrome_zero_batch(code, symbols):
    plan = code.plan
    products = MUL[plan.entry_coefs[None, :], np.asarray(symbols)[:, plan.entry_columns]]
    checks = np.bitwise_xor.reduceat(products, plan.row_starts, axis=1)
    return ~checks.any(axis=1)


def syndrome_zero(code, symbols):
    return bool(syndrome_zero_batch(code, [list(symbols)])[0])


def symbols_to_bits(symbols):
    return [int(bit) for bit in ELEMENT_BITS[np.asarray(symbols, dtype=np.int64)].reshape(-1)]


def bits_to_symbols(bits):
    """Field symbols of a bit list, six a symbol, bit 5 first."""
    grouped = np.asarray(bits, dtype=np.int64).reshape(-1, GF_BITS)
    return [int(symbol) for symbol in grouped @ BIT_WEIGHTS]


def symbols_to_bits_batch(symbols):
    symbols = np.asarray(symbols, dtype=np.int64)
    return ELEMENT_BITS[symbols].reshape(symbols.shape[0], -1).astype(np.int8)


def info_bits(code, decisions):
    return symbols_to_bits(list(decisions)[:code.k])


# decoding

class DecodePlan:
    """Rows grouped into steps that share no column, each row after the earlier rows it shares
    a column with, and split by weight. Row updates on disjoint columns commute, so the steps in
    order give exactly the result of the rows in list order."""

    def __init__(self, code):
        code.check()
        level_of_column = {}
        levels = []
        for r, row in enumerate(code.rows):
            level = 1 + max(level_of_column.get(column, 0) for column, _ in row)
            for column, _ in row:
                level_of_column[column] = level
            if level > len(levels):
                levels.append([])
            levels[level - 1].append(r)

        # each group holds entry-major arrays (weight, rows) and its share of the messages
        self.groups = []
        offset = 0
        for level in levels:
            for weight in sorted({len(code.rows[r]) for r in level}):
                chosen = [r for r in level if len(code.rows[r]) == weight]
                columns = np.array([[column for column, _ in code.rows[r]] for r in chosen]).T
                coefs = np.array([[coef for _, coef in code.rows[r]] for r in chosen]).T
                base = GF_SIZE * np.arange(coefs.size).reshape(coefs.shape)[..., None]

                # U(y) = Q(y / c) and R(x) = V(c x) as gathers of (entry, element) rows
                divide = base + MUL[INVERSE[coefs][..., None], ELEMENTS]
                multiply = base + MUL[coefs[..., None], ELEMENTS]
                self.groups.append((columns.copy(), divide.reshape(-1), multiply.reshape(-1),
                                    slice(offset, offset + coefs.size)))
                offset += coefs.size
        self.messages = offset

        self.entry_columns = np.array([column for row in code.rows for column, _ in row])
        self.entry_coefs = np.array([coef for row in code.rows for _, coef in row])
        self.row_starts = np.cumsum([0] + [len(row) for row in code.rows[:-1]])


CHUNK_BYTES = 1 << 21

# index of y(a xor c) over c: y with the bit axes of a's set bits reversed, so no gather is needed
XOR_VIEWS = [(slice(None),) + tuple(slice(None, None, -1) if a >> (GF_BITS - 1 - axis) & 1
                                    else slice(None) for axis in range(GF_BITS))
             for a in range(GF_SIZE)]


def minmax(x, y):
    """Z(c) = min over a of max(X(a), Y(a xor c)) on (rows, 64, frames) arrays."""
    if x.shape[0] * x.shape[2] <= 16:
        return np.maximum(x[:, None], y[:, XOR]).min(axis=2)

    # frames are taken in chunks that keep the working arrays in the core's cache
    chunk = max(1, CHUNK_BYTES // (y.shape[0] * GF_SIZE * y.itemsize))
    if y.shape[2] > chunk:
        return np.concatenate([minmax(x[:, :, first:first + chunk], y[:, :, first:first + chunk])
                               for first in range(0, y.shape[2], chunk)], axis=2)

    rows, frames = y.shape[0], y.shape[2]
    y_bits = np.ascontiguousarray(y).reshape((rows,) + (2,) * GF_BITS + (frames,))
    x_wide = x.reshape((rows, GF_SIZE) + (1,) * (GF_BITS - 1) + (frames,))
    z = np.maximum(y_bits, x_wide[:, :1])
    term = np.empty_like(z)
    for a in range(1, GF_SIZE):
        np.maximum(y_bits[XOR_VIEWS[a]], x_wide[:, a:a + 1], out=term)
        np.minimum(z, term, out=z)
    return z.reshape(y.shape)


def row_messages(u):
    """V of every entry from the U of all entries, (weight, rows, 64, frames), by forward and
    backward partial combinations."""
    weight = u.shape[0]
    forward = [None, u[0]]
    for index in range(2, weight):
        forward.append(minmax(forward[-1], u[index - 1]))
    backward = [None] * weight
    backward[weight - 2] = u[weight - 1]
    for index in range(weight - 3, -1, -1):
        backward[index] = minmax(u[index + 1], backward[index + 1])
    v = np.empty_like(u)
    v[0] = backward[0]
    v[weight - 1] = forward[weight - 1]
    for index in range(1, weight - 1):
        v[index] = minmax(forward[index], backward[index])
    return v


def channel_costs(code, values):
    """L(j, x) as (n, 64, frames) from (frames, 6n) soft values or LLRs."""
    values = np.asarray(values)
    grouped = values.reshape(values.shape[0], code.n, GF_BITS)
    magnitude = np.abs(grouped)
    hard = grouped < 0
    costs = np.zeros(grouped.shape[:2] + (GF_SIZE,), dtype=values.dtype)
    for bit in range(GF_BITS):
        differs = ELEMENT_BITS[:, bit].astype(bool) != hard[:, :, bit, None]
        costs += differs * magnitude[:, :, bit, None]
    return np.ascontiguousarray(costs.transpose(1, 2, 0))


def _decode(code, costs, iter_limit, fixed):
    """Layered min-max decoding of (n, 64, frames) channel costs: the decisions (frames, n),
    syndrome_zero and the iterations of each frame."""
    plan = code.plan
    frames = costs.shape[2]
    value_type = np.int16 if fixed else np.float64
    posterior = np.ascontiguousarray(costs, dtype=value_type)
    messages = np.zeros((plan.messages, GF_SIZE, frames), dtype=value_type)

    active = np.arange(frames)
    done = np.zeros(frames, dtype=bool)
    iterations = np.zeros(frames, dtype=np.int64)
    decisions = np.zeros((frames, code.n), dtype=np.int64)

    for iteration in range(1, iter_limit + 1):
        count = len(active)
        part = posterior[:, :, active]
        part_messages = messages[:, :, active]
        for columns, divide, multiply, share in plan.groups:
            shape = columns.shape + (GF_SIZE, count)

            # step 1
            extrinsic = part[columns] - part_messages[share].reshape(shape)
            extrinsic -= extrinsic.min(axis=2, keepdims=True)
            if fixed:
                np.minimum(extrinsic, GF_VALUE_MAX, out=extrinsic)

            # steps 2 and 3
            u = extrinsic.reshape(-1, count)[divide].reshape(shape)
            v = row_messages(u.astype(np.uint8) if fixed else u)

            # step 4
            message = v.reshape(-1, count)[multiply].astype(value_type)
            part_messages[share] = message.reshape(-1, GF_SIZE, count)
            total = extrinsic + message.reshape(shape)
            total -= total.min(axis=2, keepdims=True)
            if fixed:
                np.minimum(total, GF_VALUE_MAX, out=total)
            part[columns] = total

        posterior[:, :, active] = part
        messages[:, :, active] = part_messages
        iterations[active] = iteration

        # argmin takes the smallest x among the zeros
        hard = np.argmin(part, axis=1).T
        zero = syndrome_zero_batch(code, hard)
        decisions[active] = hard
        done[active[zero]] = True
        active = active[~zero]
        if not len(active):
            break
    return decisions, done, iterations


def decode_fixed_batch(code, soft, iter_limit):
    soft = np.asarray(soft, dtype=np.int64)
    if soft.shape[-1] != GF_BITS * code.n:
        raise ValueError(f"a codeword of n = {code.n} has {GF_BITS * code.n} soft values")
    if np.abs(soft).max(initial=0) > GF_SOFT_MAX:
        raise ValueError("a soft value is outside -7 to 7")
    return _decode(code, channel_costs(code, soft.astype(np.int16)), iter_limit, fixed=True)


def decode_double_batch(code, llr, iter_limit):
    llr = np.asarray(llr, dtype=np.float64)
    if llr.shape[-1] != GF_BITS * code.n:
        raise ValueError(f"a codeword of n = {code.n} has {GF_BITS * code.n} values")
    return _decode(code, channel_costs(code, llr), iter_limit, fixed=False)


def decode_fixed(code, soft, iter_limit):
    """Decisions d(0) to d(n-1), syndrome_zero and the iterations run."""
    decisions, zero, iterations = decode_fixed_batch(code, [list(soft)], iter_limit)
    return [int(symbol) for symbol in decisions[0]], bool(zero[0]), int(iterations[0])


def decode_double(code, llr, iter_limit):
    decisions, zero, iterations = decode_double_batch(code, [list(llr)], iter_limit)
    return [int(symbol) for symbol in decisions[0]], bool(zero[0]), int(iterations[0])
