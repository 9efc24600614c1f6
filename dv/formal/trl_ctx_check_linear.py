#!/usr/bin/env python3
# ctx_check_linear: trl_ctx_check's CRC row update, read from the check harness's Yosys netlist, is
# GF(2)-linear in (CRC register, row) and a bitwise CRC-32 of the row on every value: each net bit
# is evaluated as an affine form over those 608 bits, with start_i 0 and the update flag 1.
import json
import sys

POLY = 0xEDB88320
CRC_BITS = 32
ROW_BITS = 18 * 32
VARS = CRC_BITS + ROW_BITS  # j < 32: crc_q[j]; 32 + k: row bit k (word k // 32, bit k % 32)


class Form:
    """Affine form over GF(2): XOR of the variables in mask, XOR const."""
    __slots__ = ("mask", "const")

    def __init__(self, mask, const):
        self.mask = mask
        self.const = const

    def is_const(self):
        return self.mask == 0

    def __xor__(self, other):
        return Form(self.mask ^ other.mask, self.const ^ other.const)


ZERO = Form(0, 0)
ONE = Form(0, 1)


def fail(msg):
    print(f"ctx_check_linear FAIL: {msg}")
    sys.exit(1)


def bitwise_crc_column(j):
    """Image of unit vector j under the bitwise row update (the reference of ctx_check_row)."""
    crc = (1 << j) if j < CRC_BITS else 0
    row = (1 << (j - CRC_BITS)) if j >= CRC_BITS else 0
    for k in range(ROW_BITS):
        bit = (crc ^ (row >> k)) & 1
        crc = (crc >> 1) ^ (POLY if bit else 0)
    return crc


def main(netlist_json):
    mod = json.load(open(netlist_json))["modules"]["trl_formal_check"]
    nets = {name: n["bits"] for name, n in mod["netnames"].items()}
    driver = {}  # net bit -> (cell, output port, index)
    for cell in mod["cells"].values():
        for port, direction in cell["port_directions"].items():
            if direction == "output":
                for i, b in enumerate(cell["connections"][port]):
                    if isinstance(b, int):
                        driver[b] = (cell, port, i)

    def bits_of(name):
        if name not in nets:
            fail(f"net {name} not in the netlist")
        return nets[name]

    crc_q = bits_of("u_dut.crc_q")
    crc_d = bits_of("u_dut.crc_d")
    data_i = bits_of("data_i")
    fixed = {}  # bit -> value at the update cycle
    for b in bits_of("start_i"):
        fixed[b] = ZERO
    for b in bits_of("u_props.crc_update_i"):  # u_dut.s1_q.take, the update flag
        fixed[b] = ONE
    source = {(b, 0): Form(1 << j, 0) for j, b in enumerate(crc_q)}
    source.update({(b, 1): Form(1 << (CRC_BITS + k), 0) for k, b in enumerate(data_i)})
    memo = {}

    def port(cell, name, t):
        return [ev(b, t) for b in cell["connections"][name]]

    def ext(forms, width, signed):
        if len(forms) >= width:
            return forms[:width]
        pad = forms[-1] if signed and forms else ZERO
        return forms + [pad] * (width - len(forms))

    def ev(b, t):
        """Form of net bit b, t cycles before the update cycle."""
        if b in ("0", "x", "z"):
            return ZERO if b == "0" else None
        if b == "1":
            return ONE
        key = (b, t)
        if key in memo:
            return memo[key]
        memo[key] = None  # a combinational loop stays None
        if key in source:
            memo[key] = source[key]
            return memo[key]
        if t == 0 and b in fixed:
            memo[key] = fixed[b]
            return memo[key]
        if b not in driver:
            memo[key] = None  # another free input
            return None
        cell, out, i = driver[b]
        typ = cell["type"]
        par = cell.get("parameters", {})
        val = None
        if typ == "$dff":
            if t == 0:  # a plain pipeline register: its input one cycle earlier
                val = port_bit(cell, "D", i, 1)
        elif typ in ("$xor", "$xnor", "$and", "$or"):
            w = int(par["Y_WIDTH"], 2)
            a = ext(port(cell, "A", t), w, int(par["A_SIGNED"], 2))
            c = ext(port(cell, "B", t), w, int(par["B_SIGNED"], 2))
            x, y = a[i], c[i]
            if x is not None and y is not None:
                if typ == "$xor":
                    val = x ^ y
                elif typ == "$xnor":
                    val = x ^ y ^ ONE
                elif x.is_const() or y.is_const():
                    k, other = (x, y) if x.is_const() else (y, x)
                    if typ == "$and":
                        val = other if k.const else ZERO
                    else:
                        val = ONE if k.const else other
        elif typ == "$not":
            a = ext(port(cell, "A", t), int(par["Y_WIDTH"], 2), int(par["A_SIGNED"], 2))
            if a[i] is not None:
                val = a[i] ^ ONE
        elif typ == "$reduce_xor":
            if i == 0:
                val = ZERO
                for f in port(cell, "A", t):
                    if f is None:
                        val = None
                        break
                    val = val ^ f
            else:
                val = ZERO
        elif typ == "$mux":
            s = port(cell, "S", t)[0]
            a = port_bit(cell, "A", i, t)
            c = port_bit(cell, "B", i, t)
            if s is not None and s.is_const():
                val = c if s.const else a
            elif s is not None and a is not None and c is not None and a.is_const() and c.is_const():
                val = a ^ s if a.const != c.const else a  # a constant column gated by s
        memo[key] = val
        return val

    def port_bit(cell, name, i, t):
        return ev(cell["connections"][name][i], t)

    columns = [0] * VARS
    for n, b in enumerate(crc_d):
        f = ev(b, 0)
        if f is None:
            fail(f"crc_d[{n}] is not affine in the register and the row")
        if f.const:
            fail(f"crc_d[{n}] has a constant term")
        for j in range(VARS):
            if f.mask >> j & 1:
                columns[j] |= 1 << n
    for j in range(VARS):
        want = bitwise_crc_column(j)
        if columns[j] != want:
            k = j - CRC_BITS
            what = f"crc_q[{j}]" if j < CRC_BITS else f"row word {k // 32} bit {k % 32}"
            fail(f"column of {what}: update {columns[j]:08x}, bitwise CRC-32 {want:08x}")
    print(f"ctx_check_linear PASS: crc_d linear in {VARS} bits, a bitwise CRC-32 on every column")


if __name__ == "__main__":
    main(sys.argv[1])
