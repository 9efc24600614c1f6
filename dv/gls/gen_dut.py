#!/usr/bin/env python3
# Writes the DUT part of tb_netlist.sv for one netlist (a routed block, flat, or a synthesized top,
# hierarchical): NUM_DUTS instances on one stimulus, outputs as words, tasks on the copy flops.
import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / 'syn'))
from check_tmr import FLOP, parse  # noqa: E402

RESETS = {'clk_i': 'clk', 'rst_ni': 'rst_n', 'rst_tmr_ni': 'rst_tmr_n'}
# Top-level pins the bench drives by protocol (fast-command lock, idle I2C bus), not at random.
TOP_PINS = {'fc_strobe_i': 'fc_strobe', 'fc_code_i': 'fc_code', 'i2c_scl_i': 'i2c_scl',
            'i2c_sda_i': 'i2c_sda', 'i2c_addr_i': 'i2c_addr'}
# An I2C target block (trl_i2c_target): its pins carry the bench's transfers to the strap address and
# its register bus is answered by the bench's responder, so that transfers reach it.
I2C_PINS = {'i2c_scl_i': 'i2c_scl', 'i2c_sda_i': 'i2c_sda', 'i2c_addr_i': 'i2c_addr',
            'bus.rsp_valid': 'bus_rsp_valid', 'bus.rsp_ok': 'bus_rsp_ok', 'bus.rsp_err': 'bus_rsp_err',
            'bus.rsp_rdata': 'bus_rsp_rdata'}
# the reference's outputs the I2C block's bench reads, with their widths; tied low in other blocks
I2C_OUTS = {'bus.req_valid': ('ref_req_valid', 1), 'bus.req_write': ('ref_req_write', 1),
            'bus.req_addr': ('ref_req_addr', 16), 'bus.req_wdata': ('ref_req_wdata', 32),
            'err_valid_o': ('ref_err_valid', 1), 'err_code_o': ('ref_err_code', 8),
            'err_addr_o': ('ref_err_addr', 16), 'i2c_sda_oe_o': ('ref_sda_oe', 1)}
I2C_IN_BITS = {'bus.rsp_err': 8, 'bus.rsp_rdata': 32, 'i2c_addr_i': 7}
PLAIN = re.compile(r'^[A-Za-z_][A-Za-z0-9_$]*$')
# Output payloads that mean something only with their bundle's valid (trl_desc_if): datapath flops
# without reset, loaded with a valid descriptor, so unknown until the first one after reset.
QUALIFIED = {'desc.desc': 'desc.valid'}
# Without a mismatch output (trl_health) a block reports its own upsets here: ERR_STATUS.VOTER (bit 3)
# and alarm_o (Interface specification, Registers); the flipped twin may show them, the reference not.
OWN_REPORT = {'health.err_status': 1 << 3, 'alarm_o': 1}


def ident(name):
    return name if PLAIN.match(name) else f'\\{name} '


def copy_flops(mods, mod, path):
    """(instance path, output pin, module) of every flop of a triplicated register below mod: every
    flop of a kept trl_tmr_reg, or a flop named copy_q where the netlist is flat."""
    tmr = mod.split('$', 1)[0] == 'trl_tmr_reg'
    for cell, inst in mods[mod][1]:
        seg = path + [inst.lstrip('\\')]
        if cell in mods:
            yield from copy_flops(mods, cell, seg)
        elif FLOP.match(cell) and (tmr or 'copy_q' in inst):
            yield seg, 'QN' if 'QN' in cell or cell.startswith('ASYNC') else 'Q', mod


def check_own_d_nets(text, flops):
    """Fails unless the D net of each flop is that flop's alone (its driver and its D pin, no port,
    assign or other load): forcing it across one clock edge then upsets this copy only."""
    bodies = {}
    for mod in {m for _, _, m in flops}:
        found = re.search(r'\bmodule\s+\\?' + re.escape(mod) + r'\s*\(.*?\);(.*?)\bendmodule\b', text, re.S)
        body = re.sub(r'/\*.*?\*/|\(\*.*?\*\)|//[^\n]*', '', found[1], flags=re.S)
        bodies[mod] = re.sub(r'(^|;)\s*wire\b[^;]*', r'\1', body)  # declarations are no use
    for seg, _, mod in flops:
        body, inst = bodies[mod], seg[-1]
        cell = re.search(r'\s\\?' + re.escape(inst) + r'\s*\((.*?)\);', body, re.S)
        pin = cell and re.search(r'\.D\s*\(\s*(\S+?)\s*\)', cell[1])
        if not pin:
            sys.exit(f'{".".join(seg)}: no D pin: no upset method for this cell')
        uses = len(re.findall(r'(?<![\w\\$])' + re.escape(pin[1]) + r'(?![\w\[$])', body))
        if uses != 2:
            sys.exit(f'{".".join(seg)}: D net {pin[1]} has {uses} uses, not a driver and this D pin: '
                     'a force on it would upset more than this copy')


def register(seg):
    """The triplicated register a copy flop belongs to: its trl_tmr_reg, or copy_q's prefix (flat)."""
    return '.'.join(seg[:-1] + [seg[-1].split('copy_q')[0]])


def copy_index(seg):
    found = re.search(r'copy_q\[(\d+)\]', seg[-1])
    return int(found[1]) if found else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('netlist')
    ap.add_argument('top')
    ap.add_argument('--upset', default='', help='regex on the flop path: the copy flops flipped')
    ap.add_argument('--max', type=int, default=0, help='at most this many of them, evenly spaced')
    ap.add_argument('--control', default='',
                    help='regex on the flop path: the first such flip is the two-copy control (the top)')
    ap.add_argument('--duts', type=int, choices=(1, 2), default=2,
                    help='2: a reference and a flipped twin; 1: flips on the one, against a recorded run')
    args = ap.parse_args()
    text = Path(args.netlist).read_text()
    mods = parse(text)
    ports = mods[args.top][0]
    top_level = all(p in ports for p in TOP_PINS)
    i2c_block = not top_level and all(p in ports for p in list(I2C_PINS) + list(I2C_OUTS))
    if i2c_block:
        widths = {**{p: w for p, (_, w) in I2C_OUTS.items()}, **I2C_IN_BITS}
        wrong = [p for p, w in widths.items() if ports[p][1] != w]
        if wrong:
            sys.exit(f'{args.top}: I2C port {wrong[0]} is {ports[wrong[0]][1]} bits, '
                     f'the bench takes {widths[wrong[0]]}')
    protocol = TOP_PINS if top_level else I2C_PINS if i2c_block else {}
    ins = [(n, w) for n, (d, w) in ports.items()
           if d == 'input' and n not in RESETS and n not in protocol]
    outs = [(n, w) for n, (d, w) in ports.items() if d == 'output' and 'mismatch' not in n]
    mms = [(n, w) for n, (d, w) in ports.items() if d == 'output' and 'mismatch' in n]
    flops = list(copy_flops(mods, args.top, []))
    upsets = [f for f in flops if re.search(args.upset, '.'.join(f[0]))]
    # registers: copy_q[c W + b] of a trl_tmr_reg (bit b of copy c), in index order
    regs = {}
    for f in upsets:
        regs.setdefault(register(f[0]), []).append(f)
    for fs in regs.values():
        fs.sort(key=lambda f: copy_index(f[0]))
    partners = {}
    for fs in regs.values():  # the same bit of the next copy, for the two-copy (majority) control
        for f in fs:
            partners[id(f)] = fs[(copy_index(f[0]) + len(fs) // 3) % len(fs)] if len(fs) % 3 == 0 else None
    if args.max and len(upsets) > args.max:
        # every register flipped, its share evenly spaced over its copies and bits; registers in turn
        share = {r: 0 for r in regs}
        while sum(share.values()) < args.max:
            for r in regs:
                if share[r] < len(regs[r]) and sum(share.values()) < args.max:
                    share[r] += 1
        picks = [[fs[j * len(fs) // share[r]] for j in range(share[r])] for r, fs in regs.items()]
        upsets = [p[j] for j in range(max(map(len, picks))) for p in picks if j < len(p)]
    # a block with no triplicated state (trl_mac_l1) runs X-start on its outputs; its upset run fails
    if (not ins and not i2c_block) or not outs or (flops and not upsets):
        sys.exit(f'{args.netlist}: inputs {len(ins)}, outputs {len(outs)}, copy flops {len(flops)}, '
                 f'flipped {len(upsets)}: inputs, outputs and (with copy flops) flips must be non-zero')

    def slices(group, word):
        pos, conns = 0, []
        for name, w in group:
            conns.append(f'        .{ident(name)}({word}[{pos + w - 1}:{pos}])')
            pos += w
        return conns

    def bit_of(group, port):
        return sum(w for name, w in group[:[n for n, _ in group].index(port)])

    def ref(k, seg, pin):
        return f'g_dut[{k}].u_dut.' + '.'.join(ident(s) for s in seg) + f'.{pin}'

    print(f'// Generated by dv/gls/gen_dut.py from {args.netlist}.')
    print(f'localparam int NUM_DUTS = {args.duts};')
    print(f'localparam bit TOP_LEVEL = {int(top_level)};')
    print(f'localparam bit I2C_BLOCK = {int(i2c_block)};')
    # an I2C block has no random input: one unused stimulus bit
    print(f'localparam int IN_BITS = {max(1, sum(w for _, w in ins))};')
    print(f'localparam int OUT_BITS = {sum(w for _, w in outs)};')
    # trl_health and the top have no mismatch output: 1 bit tied low, flips judged on the outputs only
    print(f'localparam bit HAS_MISMATCH = {int(bool(mms))};')
    print(f'localparam int MISMATCH_BITS = {max(1, sum(w for _, w in mms))};')
    print(f'localparam int NUM_COPY_FLOPS = {len(flops)};')
    print(f'localparam int NUM_UPSET_FLOPS = {len(upsets)};')
    control = [i for i, f in enumerate(upsets) if args.control and re.search(args.control, '.'.join(f[0]))]
    if top_level and args.control and not control:
        sys.exit(f'no flipped copy flop matches --control {args.control}')
    print(f'localparam int CONTROL_FLIP = {control[0] if control else 0};')
    print(f'localparam int SDA_OE_BIT = {bit_of(outs, "i2c_sda_oe_o") if top_level or i2c_block else 0};')
    print(f'localparam int SOF_BIT = {bit_of(outs, "lane_sof_o") if top_level else 0};')
    print(f'localparam int LANE_BIT = {bit_of(outs, "lane_data_o") if top_level else 0};')
    report = 0 if mms or top_level else sum(OWN_REPORT[n] << bit_of(outs, n) for n, _ in outs if n in OWN_REPORT)
    print(f"localparam logic [OUT_BITS-1:0] REPORT_BITS = OUT_BITS'('h{report:x});")
    print('logic [IN_BITS-1:0] stim;')
    print('for (genvar k = 0; k < NUM_DUTS; k++) begin : g_dut')
    print('  logic [OUT_BITS-1:0] outs;')
    print('  logic [MISMATCH_BITS-1:0] mismatch;')
    # outs_checked, not outs & care: Icarus 13 gives $isunknown(a & b) = 1 for known a, b of 34 to 40 bits
    print('  wire [OUT_BITS-1:0] outs_checked;  // outs, a payload zeroed while its valid is low')
    for name, w in outs:
        lo = bit_of(outs, name)
        valid = QUALIFIED.get(name)
        mask = f' & {{{w}{{outs[{bit_of(outs, valid)}]}}}}' if valid else ''
        print(f'  assign outs_checked[{lo + w - 1}:{lo}] = outs[{lo + w - 1}:{lo}]{mask};')
    conns = [f'        .{p}({s})' for p, s in RESETS.items() if p in ports]
    conns += [f'        .{ident(p)}({s})' for p, s in protocol.items()]
    conns += slices(ins, 'stim') + slices(outs, 'outs')
    if mms:
        conns += slices(mms, 'mismatch')
    else:
        print("  assign mismatch = '0;")
    print(f'  {args.top} u_dut (\n' + ',\n'.join(conns) + '\n  );')
    print('end')
    for port, (name, w) in I2C_OUTS.items():
        word = f'g_dut[0].outs[{bit_of(outs, port) + w - 1}:{bit_of(outs, port)}]' if i2c_block else "'0"
        print(f'wire [{w - 1}:0] {name} = {word};')
    print('task automatic check_copies_known();')
    for seg, pin, _ in flops:
        print(f'  if ($isunknown({ref(0, seg, pin)})) begin')
        print(f'    $display("ERROR unknown after reset: %s", "{".".join(seg)}");')
        print('    errors++;\n  end')
    print('endtask')
    # the flip: the copy's own D net forced to the inverse across one rising edge (the bench times it)
    twins = [partners[id(f)] for f in upsets]
    check_own_d_nets(text, upsets + [t for t in twins if t])
    print('task automatic show_upset(input int i, input bit two);\n  case (i)')
    for i, (seg, _, _) in enumerate(upsets):
        other = f' and {".".join(twins[i][0])}' if twins[i] else ' (no other copy found)'
        print(f'    {i}: $display("FLIP %0d {".".join(seg)}%s", i, two ? "{other}" : "");')
    print('    default: ;\n  endcase\nendtask')
    print('task automatic flip_copy(input int i, input bit two);\n  case (i)')
    for i, (seg, _, _) in enumerate(upsets):
        d = ref(args.duts - 1, seg, 'D')
        body = f'flip_val = ~{d}; force {d} = flip_val;'
        if twins[i]:
            d2 = ref(args.duts - 1, twins[i][0], 'D')
            body += f' if (two) begin flip_val2 = ~{d2}; force {d2} = flip_val2; end'
        print(f'    {i}: begin {body} end')
    print('    default: ;\n  endcase\nendtask')
    print('task automatic release_copy(input int i);\n  case (i)')
    for i, (seg, _, _) in enumerate(upsets):
        body = f'release {ref(args.duts - 1, seg, "D")};'
        if twins[i]:
            body += f' release {ref(args.duts - 1, twins[i][0], "D")};'
        print(f'    {i}: begin {body} end')
    print('    default: ;\n  endcase\nendtask')
    print('function automatic bit has_other_copy(input int i);\n  case (i)')
    for i in range(len(upsets)):
        print(f'    {i}: return {int(bool(twins[i]))};')
    print('    default: return 0;\n  endcase\nendfunction')


if __name__ == '__main__':
    main()
