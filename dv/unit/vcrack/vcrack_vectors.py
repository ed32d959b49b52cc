#!/usr/bin/env python3
"""Vector decode cases, their legality from the reference simulator and their parts from the model."""
import argparse
import hashlib
import json
import os
import random
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'scripts'))
import vcrack_model as model  # noqa: E402

SUPPORTED_VTYPES = [(sew << 3) | lmul for sew in range(4) for lmul in (5, 6, 7, 0, 1, 2, 3)
                    if model.vtype_supported((sew << 3) | lmul)]
UNSUPPORTED_VTYPES = [1 << 63, (3 << 3) | 5, (2 << 3) | 5, (1 << 3) | 5, 4, (4 << 3), 1 << 8]

GCC = 'riscv64-unknown-elf-gcc'
ISA = 'rv64gcv_zvl128b'
BUFFER_BYTES = 1 << 18


# Instruction builders
def op_v(funct6, vm, vs2, vs1, funct3, vd):
    return (funct6 << 26) | (vm << 25) | (vs2 << 20) | (vs1 << 15) | (funct3 << 12) | (vd << 7) | model.OP_V


def mem(store, nf, mew, mop, vm, rs2, rs1, width, vd):
    opcode = model.STORE_FP if store else model.LOAD_FP
    return (nf << 29) | (mew << 28) | (mop << 26) | (vm << 25) | (rs2 << 20) | (rs1 << 15) | (width << 12) \
        | (vd << 7) | opcode


def register(rng):
    choice = rng.random()
    if choice < 0.4:
        return rng.choice([0, 8, 16, 24])
    if choice < 0.7:
        return rng.choice(range(0, 32, 2))
    return rng.randrange(32)


def random_arith(rng):
    funct3 = rng.choice([0, 1, 2, 3, 4, 5, 6, 0, 2, 3, 4, 6])
    table = {0: model.OPI_V, 4: model.OPI_X, 3: model.OPI_I, 2: model.OPM_V, 6: model.OPM_X,
             1: model.OPF_V, 5: model.OPF_F}[funct3]
    funct6 = rng.choice(sorted(table)) if rng.random() < 0.95 else rng.randrange(64)
    vm = 1 if rng.random() < 0.6 else 0
    vd, vs2 = register(rng), register(rng)
    vs1 = register(rng)
    if funct3 in (4, 6):
        vs1 = rng.randrange(10, 16)
    elif funct3 == 3:
        vs1 = rng.randrange(32)
        if funct6 == 0x27:
            vs1 = rng.choice([0, 1, 3, 7, 2])
    if funct3 == 2 and funct6 == 0x10:
        vs1 = rng.choice([0, 0x10, 0x11, 0x05])
    if funct3 == 2 and funct6 == 0x12:
        vs1 = rng.choice(sorted(model.VXUNARY0) + [0x01])
    if funct3 == 2 and funct6 == 0x14:
        vs1 = rng.choice(sorted(model.VMUNARY0) + [0x00])
    if funct3 == 1 and funct6 == 0x12:
        vs1 = rng.choice(sorted(model.VFUNARY0) + [0x04])
    if funct3 == 1 and funct6 == 0x13:
        vs1 = rng.choice(sorted(model.VFUNARY1) + [0x01])
    if funct3 == 1 and funct6 == 0x10:
        vs1 = rng.choice([0, 0, 1])
    if funct6 in (0x10, 0x17) and rng.random() < 0.5:
        vs2 = 0
    if (funct3 in (2, 6) and funct6 == 0x10) or (funct3 == 1 and funct6 == 0x10):
        vd = rng.choice([vd, rng.randrange(16, 18)])
    return op_v(funct6, vm, vs2, vs1, funct3, vd)


def random_memory(rng):
    store = rng.random() < 0.4
    width = rng.choice([0, 5, 6, 7])
    mop = rng.choice([0, 0, 1, 2, 3])
    nf = 0 if rng.random() < 0.7 else rng.randrange(8)
    mew = 1 if rng.random() < 0.03 else 0
    vm = 1 if rng.random() < 0.6 else 0
    rs2 = 11
    if mop == 0:
        rs2 = rng.choice([0, 0, 0x08, 0x0B, 0x10, 0x01])
    elif mop in (1, 3):
        rs2 = register(rng)
    return mem(store, nf, mew, mop, vm, rs2, 10, width, register(rng))


def random_setvl(rng):
    kind = rng.randrange(3)
    rd = rng.choice([0, 16, 17])
    rs1 = rng.choice([0, 10, 11, 12])
    if kind == 0:
        return (rng.randrange(1 << 8) << 20) | (rs1 << 15) | (7 << 12) | (rd << 7) | model.OP_V
    if kind == 1:
        return (3 << 30) | (rng.randrange(1 << 8) << 20) | (rng.randrange(32) << 15) | (7 << 12) | (rd << 7) \
            | model.OP_V
    return (1 << 31) | ((0 if rng.random() < 0.9 else 1) << 25) | (12 << 20) | (rs1 << 15) | (7 << 12) \
        | (rd << 7) | model.OP_V


DIRECTED = [
    op_v(0x00, 1, 16, 24, 0, 8),      # vadd.vv v8, v16, v24
    op_v(0x00, 0, 16, 24, 0, 8),      # vadd.vv masked
    op_v(0x00, 0, 16, 11, 4, 0),      # vadd.vx v0, masked: overlaps v0
    op_v(0x2D, 1, 8, 0, 2, 16),       # vmacc.vv
    op_v(0x25, 1, 8, 0, 6, 16),       # vmul.vx
    op_v(0x30, 1, 2, 4, 2, 8),        # vwaddu.vv
    op_v(0x31, 1, 9, 4, 2, 8),        # vwadd.vv, source in the high half
    op_v(0x34, 1, 8, 4, 2, 8),        # vwaddu.wv
    op_v(0x2C, 1, 8, 3, 3, 8),        # vnsrl.wi v8, v8
    op_v(0x2C, 1, 8, 3, 3, 9),        # vnsrl.wi v9, v8
    op_v(0x12, 1, 4, 0x06, 2, 8),     # vzext.vf2
    op_v(0x12, 1, 4, 0x02, 2, 8),     # vzext.vf8
    op_v(0x18, 1, 8, 16, 0, 0),       # vmseq.vv v0
    op_v(0x18, 0, 8, 16, 0, 8),       # vmseq.vv masked, dest in source
    op_v(0x10, 0, 8, 16, 0, 4),       # vadc.vvm
    op_v(0x10, 1, 8, 16, 0, 4),       # vadc with vm = 1
    op_v(0x17, 1, 0, 16, 0, 8),       # vmv.v.v
    op_v(0x00, 1, 8, 16, 2, 1),       # vredsum.vs
    op_v(0x31, 1, 8, 16, 0, 1),       # vwredsum.vs
    op_v(0x19, 1, 8, 16, 2, 1),       # vmand.mm
    op_v(0x10, 1, 8, 0x10, 2, 16),    # vcpop.m
    op_v(0x14, 1, 8, 0x01, 2, 1),     # vmsbf.m
    op_v(0x14, 0, 8, 0x01, 2, 0),     # vmsbf.m masked into v0
    op_v(0x14, 1, 8, 0x10, 2, 16),    # viota.m
    op_v(0x14, 1, 0, 0x11, 2, 16),    # vid.v
    op_v(0x10, 1, 8, 0, 2, 16),       # vmv.x.s
    op_v(0x10, 1, 0, 11, 6, 8),       # vmv.s.x
    op_v(0x27, 1, 8, 0, 3, 16),       # vmv1r.v
    op_v(0x27, 1, 8, 3, 3, 16),       # vmv4r.v
    op_v(0x27, 1, 8, 7, 3, 16),       # vmv8r.v
    op_v(0x00, 1, 8, 16, 1, 24),      # vfadd.vv
    op_v(0x2C, 1, 8, 1, 5, 16),       # vfmacc.vf
    op_v(0x30, 1, 8, 16, 1, 24),      # vfwadd.vv
    op_v(0x12, 1, 8, 0x0A, 1, 16),    # vfwcvt.f.xu.v
    op_v(0x12, 1, 8, 0x14, 1, 16),    # vfncvt.f.f.w
    op_v(0x03, 1, 8, 16, 1, 24),      # vfredosum.vs
    op_v(0x13, 1, 8, 0, 1, 16),       # vfsqrt.v
    op_v(0x20, 1, 8, 16, 2, 24),      # vdivu.vv
    op_v(0x0C, 1, 8, 16, 0, 24),      # vrgather.vv
    op_v(0x0E, 1, 8, 11, 4, 24),      # vslideup.vx
    op_v(0x17, 1, 8, 16, 2, 24),      # vcompress.vm
    op_v(0x0F, 1, 8, 5, 3, 24),       # vslidedown.vi by 5
    op_v(0x0F, 1, 8, 20, 3, 24),      # vslidedown.vi by 20
    op_v(0x0E, 1, 8, 19, 3, 24),      # vslideup.vi by 19
    op_v(0x0F, 1, 8, 11, 4, 24),      # vslidedown.vx
    op_v(0x0E, 1, 8, 11, 6, 24),      # vslide1up.vx
    op_v(0x0F, 1, 8, 1, 5, 24),       # vfslide1down.vf
    op_v(0x0C, 1, 8, 9, 3, 24),       # vrgather.vi by 9
    op_v(0x0E, 1, 8, 16, 0, 24),      # vrgatherei16.vv
    op_v(0x0C, 1, 8, 11, 4, 24),      # vrgather.vx
    mem(False, 0, 0, 0, 1, 0, 10, 6, 8),      # vle32.v
    mem(False, 0, 0, 0, 0, 0, 10, 7, 8),      # vle64.v masked
    mem(True, 0, 0, 0, 1, 0, 10, 0, 8),       # vse8.v
    mem(False, 0, 0, 2, 1, 11, 10, 6, 8),     # vlse32.v
    mem(False, 0, 0, 1, 1, 8, 10, 7, 1),      # vluxei64.v v1, (a0), v8
    mem(True, 0, 0, 3, 1, 16, 10, 5, 8),      # vsoxei16.v
    mem(False, 3, 0, 0, 1, 0x08, 10, 6, 8),   # vl4re32.v
    mem(True, 1, 0, 0, 1, 0x08, 10, 0, 8),    # vs2r.v
    mem(False, 0, 0, 0, 1, 0x0B, 10, 0, 8),   # vlm.v
    mem(False, 0, 0, 0, 1, 0x10, 10, 6, 8),   # vle32ff.v
    mem(False, 3, 0, 0, 1, 0, 10, 0, 4),      # vlseg4e8.v
    mem(True, 7, 0, 0, 1, 0, 10, 0, 0),       # vsseg8e8.v
    mem(True, 1, 0, 0, 1, 0, 10, 0, 8),       # vsseg2e8.v
    mem(True, 2, 0, 2, 1, 11, 10, 6, 4),      # vssseg3e32.v
    mem(True, 3, 0, 1, 1, 16, 10, 7, 0),      # vsuxseg4ei64.v
    mem(False, 1, 0, 3, 1, 16, 10, 5, 2),     # vloxseg2ei16.v
]

E32M4, E32M2, E8M1, E8M4, E16M1 = (2 << 3) | 2, (2 << 3) | 1, 0, 2, 1 << 3


def bundle_parts(result):
    return [[(slot['part'], slot['src'], slot['rd']) for slot in bundle['slots']] for bundle in result.bundles]


def check_examples():
    """The worked examples of the microarchitecture description and the native code contract."""
    restart = model.decode(mem(False, 0, 0, 0, 1, 0, 10, 6, 8), E32M4, 6, 0, 0, 0)
    assert bundle_parts(restart) == [[(1, 0, 9), (2, 0, 10)], [(3, 0, 11)]], bundle_parts(restart)
    assert [bundle['vstart_next'] for bundle in restart.bundles] == [12, 0]
    widen = model.decode(op_v(0x31, 1, 2, 4, 2, 8), E32M2, 0, 0, 0, 0)
    assert [[(slot['rd'], slot['rs2'], slot['rs1']) for slot in bundle['slots']] for bundle in widen.bundles] \
        == [[(8, 2, 4), (9, 2, 4)], [(10, 3, 5), (11, 3, 5)]]
    compare = model.decode(op_v(0x1B, 1, 8, 16, 0, 0), E32M4, 0, 0, 0, 0)
    assert len(compare.bundles) == 4 and all(len(bundle['slots']) == 1 for bundle in compare.bundles)
    indexed = model.decode(mem(False, 0, 0, 1, 1, 8, 10, 7, 1), E8M1, 0, 0, 0, 0)
    assert [slot['rs2'] for bundle in indexed.bundles for slot in bundle['slots']] == list(range(8, 16))
    eight = model.decode(mem(True, 7, 0, 0, 1, 0, 10, 0, 0), E8M1, 0, 0, 0, 0)
    assert len(eight.bundles) == 32 and sum(bundle['range_last'] for bundle in eight.bundles) == 8
    gather = model.decode(op_v(0x0C, 1, 8, 16, 0, 24), (2 << 3) | 3, 0, 0, 0, 0)
    assert len(gather.bundles) == 64
    slide = model.decode(op_v(0x0E, 1, 8, 11, 4, 24), E32M4, 0, 0, 0, 0)
    assert [(b['slots'][0]['part'], b['slots'][0]['src']) for b in slide.bundles] == \
        [(0, 0), (1, 0), (1, 1), (2, 0), (2, 1), (2, 2), (3, 0), (3, 1), (3, 2), (3, 3)]
    slide1 = model.decode(op_v(0x0F, 1, 8, 11, 6, 24), E32M4, 0, 0, 0, 0)
    assert len(slide1.bundles) == 7
    two = model.decode(mem(True, 1, 0, 0, 1, 0, 10, 0, 8), E8M4, 0, 0, 0, 0)
    assert [b['slots'][0]['rd'] for b in two.bundles] == [8, 8, 9, 9, 10, 10, 11, 11]
    assert [b['slots'][1]['rd'] for b in two.bundles] == [12, 12, 13, 13, 14, 14, 15, 15]
    assert not any(bundle['defer_commit'] for bundle in two.bundles)



def make_cases(seed, count):
    rng = random.Random(seed)
    cases = []
    if seed == 1:
        for instr in DIRECTED:
            for vtype in SUPPORTED_VTYPES + [1 << 63]:
                for vstart in (0, 6):
                    cases.append((instr, vtype | (rng.randrange(4) << 6 if vtype >> 63 == 0 else 0), vstart,
                                  0, 0, 0))
            cases.append((instr, SUPPORTED_VTYPES[3], 0, 1, 0, 0))
            cases.append((instr, SUPPORTED_VTYPES[10], 0, 0, 1, 0))
            cases.append((instr, SUPPORTED_VTYPES[10], 0, 0, 0, 5))
    for _ in range(count):
        choice = rng.random()
        if choice < 0.7:
            instr = random_arith(rng)
        elif choice < 0.93:
            instr = random_memory(rng)
        else:
            instr = random_setvl(rng)
        if rng.random() < 0.08:
            vtype = rng.choice(UNSUPPORTED_VTYPES)
        else:
            vtype = rng.choice(SUPPORTED_VTYPES) | (rng.randrange(4) << 6)
        vstart = 0 if rng.random() < 0.6 else rng.randrange(1, 128)
        vs_off = 1 if rng.random() < 0.06 else 0
        fs_off = 1 if rng.random() < 0.04 else 0
        frm = rng.choice([5, 6, 7]) if rng.random() < 0.03 else rng.randrange(5)
        cases.append((instr, vtype, vstart, vs_off, fs_off, frm))
    return cases


def setvl_immediate(vtypei, rs1, rd):
    return (vtypei << 20) | (rs1 << 15) | (model.OPCFG << 12) | (rd << 7) | model.OP_V


def setivl(vtypei, avl, rd):
    return (3 << 30) | (vtypei << 20) | (avl << 15) | (model.OPCFG << 12) | (rd << 7) | model.OP_V


def setvl_register(rs2, rs1, rd):
    return (1 << 31) | (rs2 << 20) | (rs1 << 15) | (model.OPCFG << 12) | (rd << 7) | model.OP_V


def sweep_cases():
    """vsetvli x0, x0 and vsetvl x0, x0 from every decoder vtype, vsetivli x0 beside them."""
    every = [vtype | (policy << 6) for vtype in SUPPORTED_VTYPES for policy in range(4)] + [1 << 63]
    plain = SUPPORTED_VTYPES + [1 << 63]
    cases = []
    for old in every:
        for vtypei in list(range(256)) + [0x100, 0x200, 0x400, 0x7FF]:
            cases.append((setvl_immediate(vtypei, 0, 0), old, 0, 0, 0, 0))
        cases.append((setvl_register(12, 0, 0), old, 0, 0, 0, 0))
    for old in plain:
        for vtypei in list(range(256)) + [0x100, 0x200, 0x3FF]:
            cases.append((setivl(vtypei, vtypei % 32, 0), old, 0, 0, 0, 0))
    return cases


def ratio(vtype):
    return (8 << model.field(vtype, 5, 3)) * 8 // model.FRACTION[model.field(vtype, 2, 0)]


def specified_vtype(instr, old):
    """vtype after a vsetvli or vsetivli by the interface specification, section "vtype and vl"."""
    immediate = instr >> 31 == 0
    new = model.field(instr, 30, 20) if immediate else model.field(instr, 29, 20)
    if not model.vtype_supported(new):
        return 1 << 63
    keep = immediate and model.field(instr, 19, 15) == 0 and model.field(instr, 11, 7) == 0
    if keep and (not model.vtype_supported(old) or ratio(old) != ratio(new)):
        return 1 << 63
    return new


def program(cases):
    lines = ['  .section .text.init', '  .globl _start', '_start:', '  la t0, trap', '  csrw mtvec, t0']
    for number, (instr, vtype, vstart, vs_off, fs_off, frm) in enumerate(cases):
        lines += [
            '  li t0, 0x2200', '  csrs mstatus, t0',
            f'  li t1, {vtype}', '  li t2, 5', '  vsetvl x0, t2, t1',
            f'  li t0, {vstart}', '  csrw vstart, t0', f'  li t0, {frm}', '  csrw frm, t0',
        ]
        if fs_off:
            lines += ['  li t0, 0x6000', '  csrc mstatus, t0']
        if vs_off:
            lines += ['  li t0, 0x600', '  csrc mstatus, t0']
        lines += ['  la a0, buffer + 0x20000', '  li a1, 8', '  li a2, 1', '  li a3, 2', '  li a4, 3',
                  '  li a5, 4', f'case{number}:', f'  .word {instr:#010x}']
    lines += ['  li t0, 1', '  la t1, tohost', '  sd t0, 0(t1)', '1: j 1b',
              '  .align 2', 'trap:', '  csrw mscratch, t0', '  csrr t0, mepc', '  addi t0, t0, 4', '  csrw mepc, t0',
              '  csrr t0, mscratch', '  mret',
              '  .section .tohost,"aw"', '  .align 6', '  .globl tohost', 'tohost: .dword 0',
              '  .globl fromhost', 'fromhost: .dword 0',
              '  .bss', '  .align 12', f'buffer: .space {BUFFER_BYTES}']
    return '\n'.join(lines) + '\n'


LINK_SCRIPT = '''OUTPUT_ARCH("riscv")
ENTRY(_start)
SECTIONS {
  . = 0x80000000;
  .text : { *(.text.init) *(.text) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  .data : { *(.data) }
  .bss : { *(.bss) }
}
'''


def sweep_program(cases):
    lines = ['  .section .text.init', '  .globl _start', '_start:', '  la t0, trap', '  csrw mtvec, t0',
             '  li t0, 0x2200', '  csrs mstatus, t0', '  li a2, 0x0d']
    for number, (instr, vtype, _, _, _, _) in enumerate(cases):
        lines += [f'  li t1, {vtype}', '  li t2, 5', '  vsetvl x0, t2, t1', f'case{number}:',
                  f'  .word {instr:#010x}', f'read{number}:', '  csrr t3, vtype']
    lines += ['  li t0, 1', '  la t1, tohost', '  sd t0, 0(t1)', '1: j 1b',
              '  .align 2', 'trap:', '  csrw mscratch, t0', '  csrr t0, mepc', '  addi t0, t0, 4', '  csrw mepc, t0',
              '  csrr t0, mscratch', '  mret',
              '  .section .tohost,"aw"', '  .align 6', '  .globl tohost', 'tohost: .dword 0',
              '  .globl fromhost', 'fromhost: .dword 0']
    return '\n'.join(lines) + '\n'


def spike_log(name, text, folder, commits=False):
    """Build a program, run it on Spike and return its symbols (name to address) and log path."""
    from spike_run import find_spike
    source = os.path.join(folder, f'{name}.S')
    link = os.path.join(folder, 'oracle.ld')
    elf = os.path.join(folder, f'{name}.elf')
    log = os.path.join(folder, f'{name}.log')
    with open(source, 'w') as handle:
        handle.write(text)
    with open(link, 'w') as handle:
        handle.write(LINK_SCRIPT)
    subprocess.run([GCC, '-march=rv64gcv', '-mabi=lp64d', '-nostdlib', '-nostartfiles', '-T', link, source,
                    '-o', elf], check=True)
    symbols = subprocess.run(['riscv64-unknown-elf-nm', elf], check=True, capture_output=True, text=True).stdout
    addresses = {}
    for line in symbols.splitlines():
        value, _, symbol = line.split()
        addresses[symbol] = int(value, 16)
    options = ['--log-commits'] if commits else []
    subprocess.run([find_spike(), f'--isa={ISA}', '--priv=msu', '-m0x80000000:0x10000000', '-l', *options,
                    f'--log={log}', elf], check=True, timeout=600)
    for path in (source, elf):
        os.remove(path)
    return addresses, log


def numbered(addresses, prefix):
    """Case number of each address whose symbol is the prefix and a number."""
    return {address: int(symbol[len(prefix):]) for symbol, address in addresses.items()
            if symbol.startswith(prefix) and symbol[len(prefix):].isdigit()}


def spike_sweep(cases, folder):
    """Trap cause and vtype after each case of the set-length sweep, cached by the case list."""
    key = hashlib.sha256(repr(cases).encode()).hexdigest()[:16]
    cache = os.path.join(folder, f'sweep-{key}.json')
    if os.path.exists(cache):
        with open(cache) as handle:
            return json.load(handle)
    addresses, log = spike_log(f'sweep-{key}', sweep_program(cases), folder, commits=True)
    case_at = numbered(addresses, 'case')
    read_at = numbered(addresses, 'read')
    causes = [0] * len(cases)
    vtypes = [None] * len(cases)
    trap = re.compile(r'exception (\w+), epc (0x[0-9a-f]+)')
    commit = re.compile(r'core +0: 3 (0x[0-9a-f]+) \(0x[0-9a-f]+\) x28 +(0x[0-9a-f]+)')
    with open(log) as handle:
        for line in handle:
            match = trap.search(line)
            if match and int(match.group(2), 16) in case_at:
                causes[case_at[int(match.group(2), 16)]] = 2 if match.group(1) == 'trap_illegal_instruction' else 1
            match = commit.search(line)
            if match and int(match.group(1), 16) in read_at:
                vtypes[read_at[int(match.group(1), 16)]] = int(match.group(2), 16)
    if None in vtypes:
        sys.exit(f'vcrack_vectors: no vtype read back after case {vtypes.index(None)} in {log}')
    os.remove(log)
    with open(cache, 'w') as handle:
        json.dump([causes, vtypes], handle)
    return causes, vtypes


def spike_oracle(cases, folder):
    """Cause of the first trap of each case's instruction (0 for none), cached by the case list."""
    key = hashlib.sha256(repr(cases).encode()).hexdigest()[:16]
    cache = os.path.join(folder, f'spike-{key}.json')
    if os.path.exists(cache):
        with open(cache) as handle:
            return json.load(handle)
    addresses, log = spike_log(f'oracle-{key}', program(cases), folder)
    address = numbered(addresses, 'case')
    causes = [0] * len(cases)
    pattern = re.compile(r'exception (\w+), epc (0x[0-9a-f]+)')
    seen = set()
    with open(log) as handle:
        for line in handle:
            match = pattern.search(line)
            if not match:
                continue
            pc = int(match.group(2), 16)
            if pc in address and address[pc] not in seen:
                seen.add(address[pc])
                causes[address[pc]] = 2 if match.group(1) == 'trap_illegal_instruction' else 1
    os.remove(log)
    with open(cache, 'w') as handle:
        json.dump(causes, handle)
    return causes


def write_vectors(cases, causes, path, vtypes=None):
    """vtypes, when given, are the reference's vtype after each set-length case and replace the model's."""
    disagreements = 0
    with open(path, 'w') as handle:
        for number, ((instr, vtype, vstart, vs_off, fs_off, frm), cause) in enumerate(zip(cases, causes)):
            result = model.decode(instr, vtype, vstart, vs_off, fs_off, frm)
            illegal = 1 if cause == 2 else 0
            if result.illegal != bool(illegal):
                disagreements += 1
                print(f'model and reference differ: instr {instr:08x} vtype {vtype:x} vstart {vstart} '
                      f'vs_off {vs_off} fs_off {fs_off} frm {frm}: reference {illegal}, model '
                      f'{int(result.illegal)} {result.reason}')
            kind = {'setvl': 0, 'arith': 1, 'mem': 2}[result.kind]
            crack = int(not result.illegal and result.kind != 'setvl')
            vtype_after = vtype
            if result.kind == 'setvl' and result.vtype_new is not None:
                vtype_after = result.vtype_new
                if vtypes is not None:
                    vtype_after = vtypes[number]
            bundles = result.bundles if crack else []
            handle.write(f'C {instr:08x} {vtype:016x} {vstart:d} {vs_off:d} {fs_off:d} {frm:d} {illegal:d} '
                         f'{kind:d} {crack:d} {int(result.stop):d} {result.avl:d} {vtype_after:016x} '
                         f'{len(bundles):d}\n')
            for bundle in bundles:
                handle.write(f'B {bundle["vstart_next"]:d} {int(not bundle["last"]):d} '
                             f'{int(bundle["range_last"]):d} {int(bundle["defer_commit"]):d} '
                             f'{len(bundle["slots"]):d}\n')
                for slot in bundle['slots']:
                    handle.write(f'S {slot["part"]:d} {slot["src"]:d} {slot["rd"]:d} {slot["rd_type"]:d} {slot["rs1"]:d} '
                                 f'{slot["rs1_type"]:d} {slot["rs2"]:d} {slot["rs2_type"]:d} {slot["rs3"]:d} '
                                 f'{slot["rs3_type"]:d}\n')
        handle.write('E\n')
    return disagreements


def sweep(args):
    cases = sweep_cases()
    causes, vtypes = spike_sweep(cases, args.folder)
    # The reference simulator and the specification must agree before either is trusted
    differences = 0
    model_differences = 0
    for (instr, old, _, _, _, _), cause, vtype in zip(cases, causes, vtypes):
        if cause != 0:
            sys.exit(f'vcrack_vectors: the reference traps on {instr:08x} from vtype {old:x}')
        result = model.decode(instr, old, 0, 0, 0, 0)
        if result.stop:
            continue
        if specified_vtype(instr, old) != vtype:
            differences += 1
            print(f'specification and reference differ: instr {instr:08x} from vtype {old:x}: '
                  f'specification {specified_vtype(instr, old):x}, reference {vtype:x}')
        if result.vtype_new != vtype:
            model_differences += 1
    if differences:
        sys.exit(f'vcrack_vectors: {differences} cases where the specification and the reference differ')
    write_vectors(cases, causes, args.output, vtypes)
    print(f'{len(cases)} set-length cases, {sum(1 for v in vtypes if v >> 63)} ending with vill, '
          f'{model_differences} where the model\'s vtype differs from the reference')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--count', type=int, default=3000)
    parser.add_argument('--folder', required=True)
    parser.add_argument('--output', required=True)
    parser.add_argument('--sweep', action='store_true',
                        help='set-length sweep over every decoder vtype, vtype from the reference simulator')
    args = parser.parse_args()
    os.makedirs(args.folder, exist_ok=True)
    check_examples()
    if args.sweep:
        sweep(args)
        return
    cases = make_cases(args.seed, args.count)
    causes = spike_oracle(cases, args.folder)
    disagreements = write_vectors(cases, causes, args.output)
    print(f'{len(cases)} cases, {sum(1 for c in causes if c == 2)} illegal in the reference, '
          f'{disagreements} where the model differs')


if __name__ == '__main__':
    main()
