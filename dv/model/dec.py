"""Bit-exact symbol decoder: scaling, the K = 7 Viterbi engine, the layered binary LDPC engine
and team-made random LDPC codes."""

from collections import deque

import numpy as np

MASK24 = (1 << 24) - 1
SOFT_MAX = 7
MEAN_SHIFT = 4
SCALE_WEIGHT = 4

VIT_STATES = 64
VIT_TAIL = 6
VIT_METRIC_MAX = (1 << 13) - 1
VIT_START_METRIC = 128
VIT_DEPTH = 64
VIT_BLOCK_BITS_MAX = 506
VIT_WINDOW_MAX = 448
VIT_WINDOW_MIN = 65
G0_171 = 0x79
G1_133 = 0x5B

LDPC_P_MAX = 127
LDPC_MAG_MAX = 31
LDPC_DEGREE_MAX = 32
LDPC_LOAD_SHIFT = 2


def parity(value):
    return bin(value).count("1") & 1


def signed24(value):
    value &= MASK24
    return value - (1 << 24) if value >> 23 else value


# scaling

def scale_step(value, mean):
    """Soft value of link value `value` and the next running mean; `mean` None after a flush."""
    magnitude = abs(signed24(value))
    used = magnitude if mean is None else mean
    if mean is None:
        mean = magnitude
    else:
        mean = (mean + ((magnitude - mean) >> MEAN_SHIFT)) & MASK24

    top = used.bit_length() - 1 if used > 1 else 0
    below = (used >> (top - 1)) & 1 if top else 0
    weight = SCALE_WEIGHT - below
    scaled = (2 * weight * magnitude + (1 << top)) >> (top + 1)
    soft = min(SOFT_MAX, max(1, scaled))
    return (-soft if signed24(value) < 0 else soft), mean


def scale_symbols(values, mean=None):
    """Soft values of a stream's link values from a flush (or from running mean `mean`)."""
    result = []
    for value in values:
        soft, mean = scale_step(value, mean)
        result.append(soft)
    return result


def scale_batch(values):
    """scale_symbols on every row of a 2-D array of signed link values, each row from a flush."""
    values = np.asarray(values, dtype=np.int64)
    magnitude = np.abs(values)
    soft = np.empty(values.shape, dtype=np.int64)
    mean = magnitude[:, 0].copy()
    for column in range(values.shape[1]):
        used = mean if column else magnitude[:, 0]
        if column:
            mean = mean + ((magnitude[:, column] - mean) >> MEAN_SHIFT)
        top = np.where(used > 1, np.frexp(used.astype(np.float64))[1] - 1, 0)
        below = np.where(top > 0, (used >> np.maximum(top - 1, 0)) & 1, 0)
        weight = SCALE_WEIGHT - below
        scaled = (2 * weight * magnitude[:, column] + (1 << top)) >> (top + 1)
        column_soft = np.clip(scaled, 1, SOFT_MAX)
        soft[:, column] = np.where(values[:, column] < 0, -column_soft, column_soft)
    return soft


# convolutional code

def branch_outputs(g0, g1, inv0, inv1):
    """(o0, o1) of every 7-bit register value r."""
    return [(parity(r & g0) ^ inv0, parity(r & g1) ^ inv1) for r in range(2 * VIT_STATES)]


def conv_encode(bits, g0, g1, inv0, inv1, tail=True):
    outputs = branch_outputs(g0, g1, inv0, inv1)
    state = 0
    symbols = []
    for bit in list(bits) + ([0] * VIT_TAIL if tail else []):
        register = 64 * (bit & 1) + state
        symbols.extend(outputs[register])
        state = register >> 1
    return symbols


def symbol_cost(soft, output):
    return max(soft, 0) if output else max(-soft, 0)


def viterbi_step(metrics, soft0, soft1, outputs):
    """One add-compare-select step: the new metrics and the decisions."""
    new_metrics = [0] * VIT_STATES
    decisions = [0] * VIT_STATES
    for state in range(VIT_STATES):
        best = None
        for x in (0, 1):
            register = 2 * state + x
            o0, o1 = outputs[register]
            total = metrics[register % VIT_STATES] + symbol_cost(soft0, o0) \
                + symbol_cost(soft1, o1)
            if best is None or total < best:
                best, decisions[state] = total, x
        if best > VIT_METRIC_MAX:
            raise OverflowError(f"path metric {best} exceeds 13 bits")
        new_metrics[state] = best
    return new_metrics, decisions


def traceback(decisions, state, steps):
    """Bits of steps 0 to `steps - 1`, tracing back from `state` after the last step."""
    bits = [0] * len(decisions)
    for step in range(len(decisions) - 1, -1, -1):
        bits[step] = state >> 5
        state = (2 * state + decisions[step][state]) % VIT_STATES
    return bits[:steps]


def viterbi_block(q, k, g0, g1, inv0, inv1):
    """Bits b(0) to b(k-1) and the status cost of a tailed codeword of 2(k + 6) soft values."""
    if len(q) != 2 * (k + VIT_TAIL):
        raise ValueError(f"a codeword of k = {k} has {2 * (k + VIT_TAIL)} soft values")
    outputs = branch_outputs(g0, g1, inv0, inv1)
    metrics = [0] + [VIT_START_METRIC] * (VIT_STATES - 1)
    decisions = []
    for step in range(k + VIT_TAIL):
        metrics, chosen = viterbi_step(metrics, q[2 * step], q[2 * step + 1], outputs)
        decisions.append(chosen)
    return traceback(decisions, 0, k), metrics[0]


def viterbi_window(q, W, D, g0, g1, inv0, inv1, start_metrics=None):
    """Bits of steps 0 to W-1, the window cost and the 64 saved metrics of one continuous window
    of 2(W + D) soft values, already paired."""
    if len(q) != 2 * (W + D):
        raise ValueError(f"a window of W = {W}, D = {D} has {2 * (W + D)} soft values")
    outputs = branch_outputs(g0, g1, inv0, inv1)
    metrics = list(start_metrics) if start_metrics is not None else [0] * VIT_STATES
    decisions = []
    cost = saved = None
    for step in range(W + D):
        metrics, chosen = viterbi_step(metrics, q[2 * step], q[2 * step + 1], outputs)
        decisions.append(chosen)
        if step == W - 1:
            cost = min(metrics)
            saved = [metric - cost for metric in metrics]
    best = min(metrics)
    return traceback(decisions, metrics.index(best), W), cost, saved


def viterbi_batch(soft, k, g0, g1, inv0, inv1):
    """viterbi_block on every row of a 2-D array; float rows run the same search in doubles."""
    soft = np.asarray(soft)
    batch = soft.shape[0]
    table = np.array(branch_outputs(g0, g1, inv0, inv1))
    registers = 2 * np.arange(VIT_STATES)[:, None] + np.arange(2)[None, :]
    o0 = table[registers, 0]
    o1 = table[registers, 1]
    predecessors = registers % VIT_STATES
    # a double-precision search starts the other states out of reach instead
    start = VIT_START_METRIC if np.issubdtype(soft.dtype, np.integer) else 1e9
    metrics = np.full((batch, VIT_STATES), start, dtype=soft.dtype)
    metrics[:, 0] = 0
    decisions = np.empty((k + VIT_TAIL, batch, VIT_STATES), dtype=np.int8)
    rows = np.arange(batch)

    for step in range(k + VIT_TAIL):
        first = soft[:, 2 * step][:, None, None]
        second = soft[:, 2 * step + 1][:, None, None]
        cost0 = np.where(o0[None], np.maximum(first, 0), np.maximum(-first, 0))
        cost1 = np.where(o1[None], np.maximum(second, 0), np.maximum(-second, 0))
        totals = metrics[:, predecessors] + cost0 + cost1
        chosen = (totals[:, :, 1] < totals[:, :, 0]).astype(np.int8)
        decisions[step] = chosen
        metrics = np.where(chosen.astype(bool), totals[:, :, 1], totals[:, :, 0])

    bits = np.empty((batch, k + VIT_TAIL), dtype=np.int8)
    state = np.zeros(batch, dtype=np.int64)
    for step in range(k + VIT_TAIL - 1, -1, -1):
        bits[:, step] = state >> 5
        state = (2 * state + decisions[step][rows, state]) % VIT_STATES
    return bits[:, :k], metrics[:, 0]


# binary LDPC

def ldpc_make_code(n, m, rng, info_weights=((3, 0.2), (4, 0.8)), parity_extra=0.6,
                   attempts=50):
    """Rows of a random parity-check matrix, free of 4-cycles, with info columns 0 to k-1 of
    degree profile `info_weights` and a lower-triangular parity part: parity column k + r is on
    rows r and r + 1 and, with probability `parity_extra`, on one more row below them. The rows
    are listed even ones first."""
    k = n - m
    if not 0 < m < n:
        raise ValueError("a code needs 0 < m < n")
    for _ in range(attempts):
        rows = _try_code(n, m, k, rng, info_weights, parity_extra)
        if rows is not None:
            return rows
    raise RuntimeError(f"no 4-cycle-free ({n}, {k}) code in {attempts} attempts")


def _place(rows, column, candidates, chosen, rng):
    """Add `column` to the least loaded candidate row that closes no 4-cycle with `chosen`."""
    neighbours = set().union(*(rows[row] for row in chosen)) if chosen else set()
    allowed = [row for row in candidates if row not in chosen and not (rows[row] & neighbours)]
    if not allowed:
        return None
    least = min(len(rows[row]) for row in allowed)
    row = int(rng.choice([row for row in allowed if len(rows[row]) == least]))
    rows[row].add(column)
    chosen.append(row)
    return row


def _try_code(n, m, k, rng, info_weights, parity_extra):
    rows = [set() for _ in range(m)]

    # dual diagonal
    for r in range(m):
        rows[r].add(k + r)
        if r + 1 < m:
            rows[r + 1].add(k + r)

    # extra parity entries stay below the diagonal so that encoding solves row by row
    for r in range(m - 2):
        if rng.random() < parity_extra:
            chosen = [r, r + 1]
            if _place(rows, k + r, range(r + 2, m), chosen, rng) is None:
                return None

    weights = [weight for weight, _ in info_weights]
    shares = np.array([share for _, share in info_weights], dtype=float)
    degrees = rng.choice(weights, size=k, p=shares / shares.sum())
    for column in rng.permutation(k):
        chosen = []
        for _ in range(int(degrees[column])):
            if _place(rows, int(column), range(m), chosen, rng) is None:
                return None

    # even rows first, so that neighbours on the dual diagonal are not decoded back to back
    result = [sorted(rows[r]) for r in list(range(0, m, 2)) + list(range(1, m, 2))]
    if max(len(row) for row in result) > LDPC_DEGREE_MAX:
        return None
    return result


def ldpc_encode_order(rows, n, m):
    """(row, parity column) pairs that solve every parity bit from the info bits, one unknown
    column a row, found by peeling."""
    k = n - m
    unknown = [sum(1 for column in row if column >= k) for row in rows]
    rows_of = {}
    for r, row in enumerate(rows):
        for column in row:
            rows_of.setdefault(column, []).append(r)
    ready = deque(r for r in range(m) if unknown[r] == 1)
    solved = set()
    order = []
    while ready:
        r = ready.popleft()
        columns = [column for column in rows[r] if column >= k and column not in solved]
        if len(columns) != 1:
            continue
        column = columns[0]
        solved.add(column)
        order.append((r, column))
        for other in rows_of[column]:
            unknown[other] -= 1
            if unknown[other] == 1:
                ready.append(other)
    if len(solved) != m:
        raise ValueError("the parity part cannot be solved row by row")
    return order


def ldpc_encode(info, rows, n, m):
    """Codeword bits of `info` (columns 0 to k-1)."""
    k = n - m
    if len(info) != k:
        raise ValueError(f"a ({n}, {k}) code takes {k} info bits")
    bits = [int(bit) & 1 for bit in info] + [0] * m
    for r, column in ldpc_encode_order(rows, n, m):
        bits[column] = sum(bits[other] for other in rows[r] if other != column) & 1
    if not ldpc_syndrome_zero(bits, rows):
        raise ValueError("the parity part has a dependent row")
    return bits


def ldpc_encode_batch(info, rows, n, m, order=None):
    """ldpc_encode on every row of a 2-D array of info bits."""
    order = order or ldpc_encode_order(rows, n, m)
    bits = np.zeros((info.shape[0], n), dtype=np.int8)
    bits[:, :n - m] = info
    for r, column in order:
        others = [other for other in rows[r] if other != column]
        bits[:, column] = np.bitwise_xor.reduce(bits[:, others], axis=1)
    return bits


def ldpc_syndrome_zero(bits, rows):
    return all(sum(bits[column] for column in row) % 2 == 0 for row in rows)


def saturate(value, limit=LDPC_P_MAX):
    return max(-limit, min(limit, value))


def ldpc_decode(q, rows, n, m, iter_limit):
    """Hard decisions h(0) to h(k-1), syndrome_zero and the iterations run."""
    if len(q) != n:
        raise ValueError(f"a codeword of n = {n} has {n} soft values")
    k = n - m
    posterior = [saturate(int(value) << LDPC_LOAD_SHIFT) for value in q]
    messages = [[0] * len(row) for row in rows]
    iterations = 0
    syndrome_zero = False

    while iterations < iter_limit and not syndrome_zero:
        for r, row in enumerate(rows):
            extrinsic = [saturate(posterior[column] - message)
                         for column, message in zip(row, messages[r])]
            magnitudes = [min(abs(value), LDPC_MAG_MAX) for value in extrinsic]
            signs = [1 if value < 0 else 0 for value in extrinsic]

            min1 = min(magnitudes)
            first = magnitudes.index(min1)
            min2 = min((value for index, value in enumerate(magnitudes) if index != first),
                       default=LDPC_MAG_MAX)
            total_sign = sum(signs) & 1

            for index, column in enumerate(row):
                magnitude = min2 if index == first else min1
                magnitude -= magnitude >> 2
                message = -magnitude if total_sign ^ signs[index] else magnitude
                messages[r][index] = message
                posterior[column] = saturate(extrinsic[index] + message)

        iterations += 1
        hard = [1 if value < 0 else 0 for value in posterior]
        syndrome_zero = ldpc_syndrome_zero(hard, rows)

    hard = [1 if value < 0 else 0 for value in posterior]
    return hard[:k], syndrome_zero, iterations


def ldpc_levels(rows):
    """Rows grouped so that each group's rows share no column and every row comes after the
    earlier rows it shares a column with. Updates on disjoint columns commute, so decoding the
    groups in order gives exactly the result of the rows in list order."""
    level_of_column = {}
    levels = []
    for r, row in enumerate(rows):
        level = 1 + max(level_of_column.get(column, 0) for column in row)
        for column in row:
            level_of_column[column] = level
        if level > len(levels):
            levels.append([])
        levels[level - 1].append(r)
    return levels


def ldpc_decode_batch(q, rows, n, m, iter_limit, fixed=True, factor=0.75):
    """ldpc_decode on every row of a 2-D array. With `fixed` False the same layered min-sum runs
    on doubles with messages scaled by `factor` and no saturation or magnitude cap. Returns the
    hard decisions of all n columns, syndrome_zero and the iterations of each row."""
    q = np.asarray(q)
    batch = q.shape[0]
    dtype = np.int16 if fixed else np.float64
    pad = LDPC_MAG_MAX + 1 if fixed else np.inf
    if fixed:
        posterior = np.clip(q.astype(np.int64) << LDPC_LOAD_SHIFT, -LDPC_P_MAX,
                            LDPC_P_MAX).astype(dtype)
    else:
        posterior = q.astype(dtype)

    groups = []
    for level in ldpc_levels(rows):
        width = max(len(rows[r]) for r in level)
        columns = np.zeros((len(level), width), dtype=np.int64)
        valid = np.zeros((len(level), width), dtype=bool)
        for index, r in enumerate(level):
            columns[index, :len(rows[r])] = rows[r]
            valid[index, :len(rows[r])] = True
        groups.append((columns, valid, columns[valid]))
    messages = [np.zeros((batch,) + columns.shape, dtype=dtype) for columns, _, _ in groups]
    entry_columns = np.concatenate([np.array(row, dtype=np.int64) for row in rows])
    row_starts = np.cumsum([0] + [len(row) for row in rows[:-1]])

    active = np.arange(batch)
    done = np.zeros(batch, dtype=bool)
    iterations = np.zeros(batch, dtype=np.int64)
    final = np.empty_like(posterior)

    for iteration in range(1, iter_limit + 1):
        part = posterior[active]
        for group, (columns, valid, flat) in enumerate(groups):
            message = messages[group][active]
            extrinsic = part[:, columns] - message
            if fixed:
                extrinsic = np.clip(extrinsic, -LDPC_P_MAX, LDPC_P_MAX)
                magnitude = np.minimum(np.abs(extrinsic), LDPC_MAG_MAX)
            else:
                magnitude = np.abs(extrinsic)
            magnitude = np.where(valid, magnitude, pad)
            negative = (extrinsic < 0) & valid

            # argmin returns the first entry in list order on a tie
            first = np.argmin(magnitude, axis=2)[..., None]
            min1 = np.take_along_axis(magnitude, first, axis=2)
            others = magnitude.copy()
            np.put_along_axis(others, first, pad, axis=2)
            min2 = others.min(axis=2, keepdims=True)
            if fixed:
                min2 = np.minimum(min2, LDPC_MAG_MAX)
            total_sign = np.bitwise_xor.reduce(negative, axis=2, keepdims=True)

            use = np.repeat(min1, columns.shape[1], axis=2)
            np.put_along_axis(use, first, min2, axis=2)
            use = use - (use >> 2) if fixed else factor * use
            new_message = np.where(valid, np.where(negative ^ total_sign, -use, use), 0)
            new_message = new_message.astype(dtype)
            messages[group][active] = new_message
            updated = extrinsic + new_message
            if fixed:
                updated = np.clip(updated, -LDPC_P_MAX, LDPC_P_MAX)
            part[:, flat] = updated[:, valid]
        posterior[active] = part

        iterations[active] = iteration
        hard = (part < 0).astype(np.int64)
        checks = np.add.reduceat(hard[:, entry_columns], row_starts, axis=1)
        zero = ~(checks & 1).any(axis=1)
        done[active[zero]] = True
        final[active[zero]] = part[zero]
        active = active[~zero]
        if len(active) == 0:
            break

    final[active] = posterior[active]
    return (final < 0).astype(np.int8), done, iterations
