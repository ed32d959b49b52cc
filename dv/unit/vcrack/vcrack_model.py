"""Reference model of the guest decoder's vector front: legality and parts."""

OP_V = 0x57
LOAD_FP = 0x07
STORE_FP = 0x27

OPIVV, OPFVV, OPMVV, OPIVI, OPIVX, OPFVF, OPMVX, OPCFG = range(8)

# Register types as in lod_pkg
RT_NONE, RT_INT, RT_FP, RT_VEC = range(4)

# AVL sources of a set-length micro-op
AVL_REGISTER, AVL_IMMEDIATE, AVL_VLMAX, AVL_KEEP = range(4)

# funct6 of each group: V, X, I forms for OPI; V, X for OPM; V, F for OPF
OPI_V = {0x00, 0x02, 0x04, 0x05, 0x06, 0x07, 0x09, 0x0A, 0x0B, 0x0C, 0x0E, 0x10, 0x11, 0x12, 0x13, 0x17,
         0x18, 0x19, 0x1A, 0x1B, 0x1C, 0x1D, 0x20, 0x21, 0x22, 0x23, 0x25, 0x27, 0x28, 0x29, 0x2A, 0x2B,
         0x2C, 0x2D, 0x2E, 0x2F, 0x30, 0x31}
OPI_X = {0x00, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x09, 0x0A, 0x0B, 0x0C, 0x0E, 0x0F, 0x10, 0x11, 0x12,
         0x13, 0x17, 0x18, 0x19, 0x1A, 0x1B, 0x1C, 0x1D, 0x1E, 0x1F, 0x20, 0x21, 0x22, 0x23, 0x25, 0x27,
         0x28, 0x29, 0x2A, 0x2B, 0x2C, 0x2D, 0x2E, 0x2F}
OPI_I = {0x00, 0x03, 0x09, 0x0A, 0x0B, 0x0C, 0x0E, 0x0F, 0x10, 0x11, 0x17, 0x18, 0x19, 0x1C, 0x1D, 0x1E,
         0x1F, 0x20, 0x21, 0x25, 0x27, 0x28, 0x29, 0x2A, 0x2B, 0x2C, 0x2D, 0x2E, 0x2F}
OPM_V = set(range(0x00, 0x0C)) | {0x10, 0x12, 0x14, 0x17} | set(range(0x18, 0x20)) | set(range(0x20, 0x28)) \
    | {0x29, 0x2B, 0x2D, 0x2F} | set(range(0x30, 0x39)) | {0x3A, 0x3B, 0x3C, 0x3D, 0x3F}
OPM_X = set(range(0x08, 0x0C)) | {0x0E, 0x0F, 0x10} | set(range(0x20, 0x28)) | {0x29, 0x2B, 0x2D, 0x2F} \
    | set(range(0x30, 0x39)) | {0x3A, 0x3B} | set(range(0x3C, 0x40))
OPF_V = {0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07, 0x08, 0x09, 0x0A, 0x10, 0x12, 0x13, 0x18, 0x19,
         0x1B, 0x1C, 0x20, 0x24, 0x28, 0x29, 0x2A, 0x2B, 0x2C, 0x2D, 0x2E, 0x2F, 0x30, 0x31, 0x32, 0x33,
         0x34, 0x36, 0x38, 0x3C, 0x3D, 0x3E, 0x3F}
OPF_F = {0x00, 0x02, 0x04, 0x06, 0x08, 0x09, 0x0A, 0x0E, 0x0F, 0x10, 0x17, 0x18, 0x19, 0x1B, 0x1C, 0x1D,
         0x1F, 0x20, 0x21, 0x24, 0x27, 0x28, 0x29, 0x2A, 0x2B, 0x2C, 0x2D, 0x2E, 0x2F, 0x30, 0x32, 0x34,
         0x36, 0x38, 0x3C, 0x3D, 0x3E, 0x3F}

VFUNARY0 = {0x00, 0x01, 0x02, 0x03, 0x06, 0x07, 0x08, 0x09, 0x0A, 0x0B, 0x0C, 0x0E, 0x0F,
            0x10, 0x11, 0x12, 0x13, 0x14, 0x15, 0x16, 0x17}
VFUNARY1 = {0x00, 0x04, 0x05, 0x10}
VXUNARY0 = {0x02, 0x03, 0x04, 0x05, 0x06, 0x07}
VMUNARY0 = {0x01, 0x02, 0x03, 0x10, 0x11}

FRACTION = {0: 8, 1: 16, 2: 32, 3: 64, 5: 1, 6: 2, 7: 4}  # LMUL in eighths
WIDTH_EEW = {0: 8, 5: 16, 6: 32, 7: 64}


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def vtype_supported(vtype):
    if vtype >> 63 or field(vtype, 62, 8):
        return False
    vsew, vlmul = field(vtype, 5, 3), field(vtype, 2, 0)
    if vsew > 3 or vlmul == 4:
        return False
    return FRACTION[vlmul] * 64 >= (8 << vsew) * 8


def is_vector(instr):
    opcode = instr & 0x7F
    if opcode == OP_V:
        return True
    if opcode in (LOAD_FP, STORE_FP):
        return field(instr, 14, 12) in (0, 5, 6, 7)
    return False


class Group:
    """A vector register operand: base, EEW in bits (1 for a mask), EMUL in eighths."""

    def __init__(self, base, eew, emul8, is_dest=False):
        self.base, self.eew, self.emul8, self.is_dest = base, eew, emul8, is_dest

    @property
    def regs(self):
        return max(1, self.emul8 // 8)

    def overlaps(self, other):
        return self.base < other.base + other.regs and other.base < self.base + self.regs


class Decoded:
    def __init__(self):
        self.kind = None  # 'setvl', 'arith', 'mem'
        self.illegal = False
        self.reason = ''
        self.stop = False
        self.vtype_new = None
        self.avl = 0
        self.bundles = []

    def reject(self, reason):
        if not self.illegal:
            self.illegal, self.reason = True, reason


def decode(instr, vtype, vstart, vs_off, fs_off, frm):
    """Decode one vector instruction. Returns None for a non-vector instruction."""
    if not is_vector(instr):
        return None
    result = Decoded()
    opcode = instr & 0x7F
    funct3 = field(instr, 14, 12)
    funct6 = field(instr, 31, 26)
    vm = field(instr, 25, 25)
    vd, vs1, vs2 = field(instr, 11, 7), field(instr, 19, 15), field(instr, 24, 20)
    vill = not vtype_supported(vtype)
    sew = 8 << field(vtype, 5, 3) if not vill else 8
    lmul8 = FRACTION[field(vtype, 2, 0)] if not vill else 8

    # Set-length instructions
    if opcode == OP_V and funct3 == OPCFG:
        result.kind = 'setvl'
        if vs_off:
            result.reject('vs off')
        if field(instr, 31, 31) == 0:
            new = field(instr, 30, 20)
            result.vtype_new = new if vtype_supported(new) else 1 << 63
            result.avl = AVL_REGISTER if vs1 else (AVL_VLMAX if vd else AVL_KEEP)
            # Keeping vl needs the same SEW/LMUL ratio, in eighths of LMUL
            if result.avl == AVL_KEEP and result.vtype_new != 1 << 63:
                new_ratio = (8 << field(new, 5, 3)) * 8 // FRACTION[field(new, 2, 0)]
                if vill or new_ratio != sew * 8 // lmul8:
                    result.vtype_new = 1 << 63
        elif field(instr, 31, 30) == 3:
            new = field(instr, 29, 20)
            result.vtype_new = new if vtype_supported(new) else 1 << 63
            result.avl = AVL_IMMEDIATE
        elif field(instr, 30, 25) == 0:
            result.stop = True
            result.avl = AVL_REGISTER if vs1 else (AVL_VLMAX if vd else AVL_KEEP)
        else:
            result.reject('reserved vsetvl')
        return result

    if opcode == OP_V:
        result.kind = 'arith'
        info = arith_info(result, instr, funct3, funct6, vm, vd, vs1, vs2, sew, lmul8, fs_off, frm)
    else:
        result.kind = 'mem'
        info = mem_info(result, instr, opcode, funct3, vm, vd, vs2, sew, lmul8)

    # Checks in order of the interface specification's table
    if vs_off:
        result.reject('vs off')
    whole_access = info.get('whole', False) and result.kind == 'mem'
    if vill and not whole_access:
        result.reject('vill')
    if vstart and result.kind == 'arith':
        result.reject('vstart')
    if not result.illegal and info:
        check_groups(result, info, vm)
    if not result.illegal:
        crack(result, info, instr, vtype, vstart, sew, lmul8)
    return result


def arith_info(result, instr, funct3, funct6, vm, vd, vs1, vs2, sew, lmul8, fs_off, frm):
    """Operand groups, class and part layout of an OP-V arithmetic instruction."""
    info = {'funct3': funct3, 'dest': None, 'sources': [], 'pipe': 'pair', 'parts_from': 'wide',
            'scalar_dest': None, 'rs1_type': RT_VEC, 'rs2_type': RT_VEC, 'mask_dest': False,
            'no_overlap': [], 'reduction': False, 'whole': False}
    table = {OPIVV: OPI_V, OPIVX: OPI_X, OPIVI: OPI_I, OPMVV: OPM_V, OPMVX: OPM_X, OPFVV: OPF_V,
             OPFVF: OPF_F}[funct3]
    if funct6 not in table:
        result.reject('reserved funct6')
        return info
    fp = funct3 in (OPFVV, OPFVF)
    if funct3 in (OPIVX, OPMVX):
        info['rs1_type'] = RT_INT
    elif funct3 == OPFVF:
        info['rs1_type'] = RT_FP
    elif funct3 == OPIVI:
        info['rs1_type'] = RT_NONE
    vector_vs1 = funct3 in (OPIVV, OPMVV, OPFVV)
    wide = 2 * sew
    # Default single-width: vd, vs2, vs1 all SEW
    dest_eew, vs2_eew, vs1_eew = sew, sew, sew
    kind = 'single'
    fp_width_ok = sew in (32, 64)
    if fp and (fs_off or frm >= 5):
        result.reject('fp state')

    if funct3 in (OPIVV, OPIVX, OPIVI):
        if funct6 in (0x10, 0x12):  # vadc, vsbc
            if vm:
                result.reject('vm')
        elif funct6 in (0x11, 0x13):  # vmadc, vmsbc
            kind = 'mask'
        elif funct6 == 0x17:  # vmerge, vmv.v
            if vm and vs2:
                result.reject('vmv.v vs2')
            if vm:
                info['rs2_type'] = RT_NONE
        elif 0x18 <= funct6 <= 0x1F:
            kind = 'mask'
        elif funct6 == 0x27 and funct3 == OPIVI:  # vmv<nr>r
            kind = 'wholemove'
        elif funct6 == 0x27:  # vsmul
            kind = 'mult'
        elif 0x2C <= funct6 <= 0x2F:
            kind = 'narrow'
        elif funct6 in (0x30, 0x31):
            kind = 'wreduction'
        elif funct6 == 0x0C:
            kind = 'gather'
        elif funct6 == 0x0E and funct3 == OPIVV:
            kind = 'gather16'
        elif funct6 == 0x0E:
            kind = 'slideup'
        elif funct6 == 0x0F:
            kind = 'slidedown'
    elif funct3 in (OPMVV, OPMVX):
        if funct6 <= 0x07:
            kind = 'reduction'
        elif funct6 in (0x0E, 0x0F):
            kind = 'slide1up' if funct6 == 0x0E else 'slide1down'
        elif funct6 == 0x10 and funct3 == OPMVV:
            if vs1 == 0:
                kind = 'tox'
            elif vs1 in (0x10, 0x11):
                kind = 'popfirst'
            else:
                result.reject('vwxunary0')
        elif funct6 == 0x10:
            kind = 'fromx'
            if vs2:
                result.reject('vmv.s.x vs2')
        elif funct6 == 0x12:
            if vs1 not in VXUNARY0:
                result.reject('vxunary0')
            kind = 'extend'
            info['rs1_type'] = RT_NONE
            info['fraction'] = 1 << (4 - vs1 // 2)
        elif funct6 == 0x14:
            if vs1 not in VMUNARY0:
                result.reject('vmunary0')
            info['rs1_type'] = RT_NONE
            kind = {0x10: 'iota', 0x11: 'id'}.get(vs1, 'setfirst')
            if vs1 == 0x11 and vs2:
                result.reject('vid vs2')
        elif funct6 == 0x17:
            kind = 'compress'
        elif 0x18 <= funct6 <= 0x1F:
            kind = 'masklogic'
        elif 0x20 <= funct6 <= 0x23:
            kind = 'divide'
        elif funct6 in (0x24, 0x25, 0x26, 0x27, 0x29, 0x2B, 0x2D, 0x2F):
            kind = 'mult'
        elif 0x30 <= funct6 <= 0x33:
            kind = 'widen'
        elif 0x34 <= funct6 <= 0x37:
            kind = 'widenw'
        elif funct6 >= 0x38:
            kind = 'widenmult'
    else:
        if funct6 in (0x01, 0x03, 0x05, 0x07):
            kind = 'freduction'
        elif funct6 in (0x31, 0x33):
            kind = 'fwreduction'
        elif funct6 in (0x0E, 0x0F):
            kind = 'slide1up' if funct6 == 0x0E else 'slide1down'
        elif funct6 == 0x10 and funct3 == OPFVV:
            kind = 'tof'
            if vs1:
                result.reject('vwfunary0')
        elif funct6 == 0x10:
            kind = 'fromf'
            if vs2:
                result.reject('vfmv.s.f vs2')
        elif funct6 == 0x12:
            info['rs1_type'] = RT_NONE
            if vs1 not in VFUNARY0:
                result.reject('vfunary0')
            elif vs1 & 0x08:
                kind = 'fwcvt'
            elif vs1 & 0x10:
                kind = 'fncvt'
            else:
                kind = 'fsingle'
        elif funct6 == 0x13:
            info['rs1_type'] = RT_NONE
            if vs1 not in VFUNARY1:
                result.reject('vfunary1')
            kind = 'fdivide' if vs1 == 0 else 'fsingle'
        elif funct6 == 0x17:
            if vm and vs2:
                result.reject('vfmv.v vs2')
            if vm:
                info['rs2_type'] = RT_NONE
            kind = 'fsingle'
        elif funct6 in (0x18, 0x19, 0x1B, 0x1C, 0x1D, 0x1F):
            kind = 'fmask'
        elif funct6 in (0x20, 0x21):
            kind = 'fdivide'
        elif funct6 in (0x30, 0x32, 0x38, 0x3C, 0x3D, 0x3E, 0x3F):
            kind = 'fwiden'
        elif funct6 in (0x34, 0x36):
            kind = 'fwidenw'
        else:
            kind = 'fsingle'

    # Element widths
    if kind in ('fsingle', 'fdivide', 'fmask', 'freduction', 'tof', 'fromf') or (fp and kind.startswith('slide')):
        if not fp_width_ok:
            result.reject('fp width')
    if kind in ('fwiden', 'fwidenw', 'fwreduction') and sew != 32:
        result.reject('fp widen width')
    if kind == 'fwcvt':
        sub = vs1 & 0x7
        float_source = sub in (0, 1, 4, 6, 7)
        ok = sew == 32 or (sew == 16 and not float_source and sub in (2, 3))
        if not ok:
            result.reject('fwcvt width')
    if kind == 'fncvt':
        sub = vs1 & 0x7
        float_dest = sub in (2, 3, 4, 5)
        ok = sew == 32 or (sew == 16 and not float_dest)
        if not ok:
            result.reject('fncvt width')
    if kind in ('widen', 'widenw', 'widenmult', 'narrow', 'wreduction') and sew == 64:
        result.reject('int widen width')
    if kind == 'extend' and sew // info['fraction'] < 8:
        result.reject('extend width')

    # Operand groups
    vs1_vec = vector_vs1
    if kind in ('widen', 'widenmult', 'fwiden', 'fwcvt'):
        dest_eew = wide
        if kind == 'fwcvt':
            vs1_vec = False
    elif kind in ('widenw', 'fwidenw'):
        dest_eew, vs2_eew = wide, wide
    elif kind in ('narrow', 'fncvt'):
        vs2_eew = wide
        if kind == 'fncvt':
            vs1_vec = False
    elif kind == 'extend':
        vs2_eew = sew // info['fraction']
        vs1_vec = False
    if fp and funct6 in (0x10, 0x12, 0x13):
        vs1_vec = False

    def emul8(eew):
        return eew * lmul8 // sew

    groups = []
    if kind in ('mask', 'fmask'):
        info['mask_dest'] = True
        info['dest'] = Group(vd, 1, 8, True)
        groups = [Group(vs2, sew, emul8(sew))]
        if vs1_vec:
            groups.append(Group(vs1, sew, emul8(sew)))
            info['vs1_group'] = groups[-1]
        info['pipe'] = 'alone'
        info['parts'] = max(1, lmul8 // 8)
        info['width'] = sew
    elif kind == 'masklogic':
        if not vm:
            result.reject('vm masklogic')
        info['dest'] = Group(vd, 1, 8, True)
        info['mask_dest'] = True
        groups = [Group(vs2, 1, 8), Group(vs1, 1, 8)]
        info['vs1_group'] = groups[-1]
        info['pipe'] = 'v0'
        info['parts'] = 1
        info['width'] = 1
    elif kind == 'popfirst':
        info['scalar_dest'] = RT_INT
        groups = [Group(vs2, 1, 8)]
        info['pipe'] = 'v0'
        info['parts'] = 1
        info['width'] = 1
        info['rs1_type'] = RT_NONE
    elif kind == 'setfirst':
        info['dest'] = Group(vd, 1, 8, True)
        info['mask_dest'] = True
        groups = [Group(vs2, 1, 8)]
        info['no_overlap'] = groups
        info['mask_v0'] = True
        info['pipe'] = 'v0'
        info['parts'] = 1
        info['width'] = 1
    elif kind in ('iota', 'id'):
        info['dest'] = Group(vd, sew, lmul8, True)
        groups = [Group(vs2, 1, 8)] if kind == 'iota' else []
        info['no_overlap'] = groups
        if kind == 'id':
            info['rs2_type'] = RT_NONE
        info['pipe'] = 'alone0'
        info['parts'] = max(1, lmul8 // 8)
        info['width'] = sew
    elif kind in ('tox', 'tof'):
        if not vm:
            result.reject('vm move')
        info['scalar_dest'] = RT_INT if kind == 'tox' else RT_FP
        groups = [Group(vs2, sew, 8)]
        info['rs1_type'] = RT_NONE
        info['pipe'] = 'v0'
        info['parts'] = 1
        info['width'] = sew
        info['single_vs2'] = True
    elif kind in ('fromx', 'fromf'):
        if not vm:
            result.reject('vm move')
        info['dest'] = Group(vd, sew, 8, True)
        info['single_dest'] = True
        info['rs2_type'] = RT_NONE
        info['pipe'] = 'v0'
        info['parts'] = 1
        info['width'] = sew
    elif kind == 'wholemove':
        count = vs1 + 1
        if not vm or count not in (1, 2, 4, 8):
            result.reject('whole move')
        count = count if count in (1, 2, 4, 8) else 1
        info['dest'] = Group(vd, sew, count * 8, True)
        groups = [Group(vs2, sew, count * 8)]
        info['rs1_type'] = RT_NONE
        info['pipe'] = 'alone0'
        info['parts'] = count
        info['width'] = sew
        info['whole'] = True
    elif kind in ('reduction', 'wreduction', 'freduction', 'fwreduction'):
        info['reduction'] = True
        info['dest'] = Group(vd, sew, 8, True)
        info['single_dest'] = True
        groups = [Group(vs2, sew, lmul8)]
        info['pipe'] = 'alone0'
        info['parts'] = max(1, lmul8 // 8)
        info['width'] = sew
        info['single_vs1'] = True
    else:
        # Single-width, widening, narrowing, extension, merge, pairwise
        info['dest'] = Group(vd, dest_eew, emul8(dest_eew), True)
        if not (kind in ('fsingle',) and funct6 == 0x17 and vm) and not (funct6 == 0x17 and vm and not fp
                                                                         and funct3 in (OPIVV, OPIVX, OPIVI)):
            groups.append(Group(vs2, vs2_eew, emul8(vs2_eew)))
        if vs1_vec:
            index_eew = 16 if kind == 'gather16' else sew
            if kind == 'compress':
                groups.append(Group(vs1, 1, 8))
            else:
                groups.append(Group(vs1, index_eew, emul8(index_eew)))
            info['vs1_group'] = groups[-1]
        width = max([dest_eew] + [g.eew for g in groups])
        info['width'] = width
        info['parts'] = max(1, emul8(width) // 8)
        if kind in ('mult', 'divide', 'fdivide', 'widenmult'):
            info['pipe'] = 'alone0'
        elif kind in ('narrow', 'fncvt'):
            info['pipe'] = 'alone'
        if kind in ('gather', 'gather16', 'slideup', 'slidedown', 'slide1up', 'slide1down', 'compress'):
            info['pipe'] = 'alone0'
            info['pairwise'] = True
        if kind in ('gather', 'gather16', 'slideup', 'slide1up', 'compress'):
            info['no_overlap'] = groups
        if kind == 'compress' and not vm:
            result.reject('vm compress')
        if kind == 'extend':
            info['width'] = sew
            info['parts'] = max(1, lmul8 // 8)
    info['sources'] = groups
    info['kind'] = kind
    info['vm'] = vm
    for group in groups + ([info['dest']] if info['dest'] else []):
        if group.emul8 > 64:
            result.reject('emul')
    return info


def mem_info(result, instr, opcode, funct3, vm, vd, vs2, sew, lmul8):
    """Operand groups and part layout of a vector load or store."""
    store = opcode == STORE_FP
    mew = field(instr, 28, 28)
    mop = field(instr, 27, 26)
    nf = field(instr, 31, 29) + 1
    umop = field(instr, 24, 20)
    eew = WIDTH_EEW[funct3]
    info = {'store': store, 'mop': mop, 'nf': nf, 'eew': eew, 'whole': False, 'mask_dest': False,
            'sources': [], 'no_overlap': [], 'reduction': False, 'scalar_dest': None,
            'rs1_type': RT_INT, 'rs2_type': RT_NONE, 'pipe': 'pairls', 'unit_kind': 0, 'vm': vm}
    if mew:
        result.reject('mew')
    if mop == 0:
        if umop == 0x08:
            info['unit_kind'] = 1
            info['whole'] = True
            if nf not in (1, 2, 4, 8) or not vm or (store and funct3 != 0):
                result.reject('whole')
        elif umop == 0x0B:
            info['unit_kind'] = 2
            if nf != 1 or not vm or funct3 != 0:
                result.reject('mask access')
        elif umop == 0x10 and not store:
            info['unit_kind'] = 3
        elif umop != 0:
            result.reject('umop')
    elif mop == 2:
        info['rs2_type'] = RT_INT
    else:
        info['rs2_type'] = RT_VEC

    if info['whole']:
        count = nf if nf in (1, 2, 4, 8) else 1
        data = Group(vd, eew, count * 8, not store)
        info['width'] = eew
        info['parts'] = count
        info['data'] = data
        info['dest'] = None if store else data
        info['sources'] = [data] if store else []
        return info
    if info['unit_kind'] == 2:
        data = Group(vd, 8, 8, not store)
        info['width'] = 8
        info['parts'] = 1
        info['pipe'] = 'ls0'
        info['data'] = data
        info['dest'] = None if store else data
        info['sources'] = [data] if store else []
        return info

    indexed = mop in (1, 3)
    data_eew = sew if indexed else eew
    data_emul8 = data_eew * lmul8 // sew
    data = Group(vd, data_eew, data_emul8, not store)
    sources = [data] if store else []
    index = None
    if indexed:
        index = Group(vs2, eew, eew * lmul8 // sew)
        sources.append(index)
    if data_emul8 > 64 or (index and index.emul8 > 64):
        result.reject('emul')
    if nf > 1:
        info['segment'] = True
        if nf * max(8, data_emul8) > 64:
            result.reject('segment emul')
        if vd + nf * max(1, data_emul8 // 8) > 32:
            result.reject('segment past v31')
        if indexed and not store:
            info['segment_index'] = index
    width = max(data_eew, eew if indexed else 0)
    info['width'] = width
    info['parts'] = max(1, max(data_emul8, index.emul8 if index else 0) // 8)
    info['data'] = data
    info['index'] = index
    info['dest'] = None if store else data
    info['sources'] = sources
    return info


def check_groups(result, info, vm):
    """Alignment, v0 and overlap rules of the interface specification."""
    dest = info.get('dest')
    groups = list(info['sources'])
    if dest is not None:
        groups.append(dest)
    for group in groups:
        if group.emul8 > 8 and group.base % (group.emul8 // 8):
            result.reject('alignment')
            return
    if info.get('nf', 1) > 1 and 'data' in info:
        data = info['data']
        # Segment fields must each be aligned as a group; count fractional as one
        if info['data'].emul8 > 8 and data.base % (data.emul8 // 8):
            result.reject('alignment')
            return
    if dest is None:
        return
    if info.get('scalar_dest') is not None:
        return
    masked_dest = not info['mask_dest'] or info.get('mask_v0', False)
    if not vm and masked_dest and not info['reduction'] and 'store' not in info or \
            (not vm and 'store' in info and not info['store']):
        if dest.base == 0:
            result.reject('v0 overlap')
            return
    if info['reduction']:
        return
    nf = info.get('nf', 1)
    for source in info['sources']:
        if source is dest:
            continue
        if nf > 1 and 'segment_index' in info:
            span = Group(dest.base, dest.eew, nf * max(8, dest.emul8))
            if span.overlaps(source):
                result.reject('segment index overlap')
                return
            continue
        if not dest.overlaps(source):
            continue
        if source in info['no_overlap']:
            result.reject('reserved overlap')
            return
        if source.eew == dest.eew:
            continue
        if dest.eew < source.eew:
            if dest.base != source.base:
                result.reject('narrow overlap')
                return
        else:
            high = dest.base + dest.regs == source.base + source.regs
            if not (high and source.emul8 >= 8):
                result.reject('wide overlap')
                return


def crack(result, info, instr, vtype, vstart, sew, lmul8):
    """Parts in issue order, grouped into bundles."""
    if info.get('segment'):
        crack_segment(result, info, instr, vstart, sew, lmul8)
        return
    if info.get('pairwise'):
        crack_pairwise(result, info, instr, sew, lmul8)
        return
    parts = info['parts']
    width = info['width']
    elements = 128 // width if width > 1 else 128
    start = 0
    if result.kind == 'mem':
        start = min(vstart // elements, parts - 1) if info.get('unit_kind') != 2 else 0
    pipe = info['pipe']
    pair = pipe in ('pair', 'pairls')
    bundles = []
    part = start
    while part < parts:
        count = 2 if pair and part + 1 < parts else 1
        bundles.append([part_registers(info, instr, p) for p in range(part, part + count)])
        part += count
    for number, slots in enumerate(bundles):
        last = number == len(bundles) - 1
        next_part = slots[-1]['part'] + 1
        vstart_next = 0 if last or result.kind != 'mem' else next_part * elements
        result.bundles.append({'slots': slots, 'vstart_next': vstart_next, 'last': last, 'range_last': False, 'defer_commit': False})


def pair_sources(kind, funct3, d, last, sources, offset, per_register):
    """Source registers of destination part d, from the cracking table."""
    quotient, remainder = divmod(offset, per_register)
    if kind == 'slideup' and funct3 == OPIVX:
        return list(range(0, d + 1))
    if kind in ('slidedown', 'compress') and funct3 != OPIVI:
        return list(range(d, last + 1))
    if kind == 'slide1up':
        return [s for s in (d - 1, d) if s >= 0]
    if kind == 'slide1down':
        return [s for s in (d, d + 1) if s <= last]
    if kind == 'slideup':
        reached = [s for s in (d - quotient - 1 if remainder else -1, d - quotient) if s >= 0]
        return reached or [d]
    if kind == 'slidedown':
        reached = [s for s in (d + quotient, d + quotient + 1 if remainder else last + 1) if s <= last]
        return reached or [d]
    if funct3 == OPIVI:
        return [min(quotient, sources - 1)]
    return list(range(sources))


def crack_pairwise(result, info, instr, sew, lmul8):
    """One part alone per destination part and source register, by destination, then source."""
    funct3 = field(instr, 14, 12)
    parts = info['parts']
    width = info['width']
    sources = max(1, lmul8 // 8)
    offset = field(instr, 19, 15)
    vs1, vs2 = field(instr, 19, 15), field(instr, 24, 20)
    dest = info['dest']
    index = info.get('vs1_group')
    for d in range(parts):
        for source in pair_sources(info['kind'], funct3, d, parts - 1, sources, offset, 128 // sew):
            rd = group_register(dest, d, width)
            rs1 = vs1
            if info['rs1_type'] == RT_VEC and index is not None:
                rs1 = group_register(index, d, width)
            slot = {'part': d, 'src': source, 'rd': rd, 'rd_type': RT_VEC, 'rs1': rs1,
                    'rs1_type': info['rs1_type'], 'rs2': vs2 + source, 'rs2_type': RT_VEC, 'rs3': rd,
                    'rs3_type': RT_VEC}
            result.bundles.append({'slots': [slot], 'vstart_next': 0, 'last': False, 'range_last': False, 'defer_commit': False})
    result.bundles[-1]['last'] = True


def crack_segment(result, info, instr, vstart, sew, lmul8):
    """Segment parts: range by range, the fields of a range paired."""
    nf = info['nf']
    width = info['width']
    vlmax = lmul8 * 16 // sew
    segments = 128 // width
    if info['store']:
        limit = 1
        while limit * 2 <= 16 // nf:
            limit *= 2
        segments = min(segments, limit)
    ranges = max(1, vlmax // segments)
    data = info['data']
    field_regs = max(1, data.emul8 // 8)
    index = info.get('index')
    start = min(vstart // segments, ranges - 1)
    bundles = []
    for number in range(start, ranges):
        field = 0
        while field < nf:
            count = 2 if field + 1 < nf else 1
            slots = []
            for source in range(field, field + count):
                register = data.base + source * field_regs + number * segments * data.eew // 128
                rs2 = (instr >> 20) & 0x1F
                rs2_type = info['rs2_type']
                if index is not None:
                    rs2 = index.base + number * segments * index.eew // 128
                slots.append({'part': number, 'src': source, 'rd': register,
                              'rd_type': RT_NONE if info['store'] else RT_VEC, 'rs1': (instr >> 15) & 0x1F,
                              'rs1_type': RT_INT, 'rs2': rs2, 'rs2_type': rs2_type, 'rs3': register,
                              'rs3_type': RT_VEC})
            field += count
            range_last = field >= nf
            bundles.append((number, slots, range_last))
    for position, (number, slots, range_last) in enumerate(bundles):
        last = position == len(bundles) - 1
        if last:
            vstart_next = 0
        elif range_last:
            vstart_next = (number + 1) * segments
        else:
            vstart_next = number * segments
        result.bundles.append({'slots': slots, 'vstart_next': vstart_next, 'last': last, 'range_last': range_last,
                               'defer_commit': info['store'] and not range_last})


def group_register(group, part, width):
    if group is None:
        return 0
    if group.emul8 <= 8 or group.eew == 1:
        return group.base
    return group.base + part * group.eew // width


def part_registers(info, instr, part):
    """Registers and types of one part."""
    width = info['width']
    vs1 = field(instr, 19, 15)
    vd = field(instr, 11, 7)
    if 'store' in info:
        data = group_register(info['data'], part, width)
        rs2 = field(instr, 24, 20)
        if info.get('index') is not None:
            rs2 = group_register(info['index'], part, width)
        return {'part': part, 'src': 0, 'rd': data, 'rd_type': RT_NONE if info['store'] else RT_VEC,
                'rs1': vs1, 'rs1_type': RT_INT, 'rs2': rs2, 'rs2_type': info['rs2_type'],
                'rs3': data, 'rs3_type': RT_VEC}
    dest = info['dest']
    sources = info['sources']
    rs2 = field(instr, 24, 20)
    if info['rs2_type'] == RT_VEC and sources:
        rs2 = group_register(sources[0], part, width)
    rs1 = vs1
    if info['rs1_type'] == RT_VEC and 'vs1_group' in info:
        rs1 = group_register(info['vs1_group'], part, width)
    if info.get('scalar_dest') is not None:
        return {'part': part, 'src': 0, 'rd': vd, 'rd_type': info['scalar_dest'], 'rs1': rs1,
                'rs1_type': info['rs1_type'], 'rs2': rs2, 'rs2_type': info['rs2_type'], 'rs3': 0,
                'rs3_type': RT_NONE}
    rd = group_register(dest, part, width)
    if info['reduction']:
        rd = vd
    return {'part': part, 'src': 0, 'rd': rd, 'rd_type': RT_VEC, 'rs1': rs1, 'rs1_type': info['rs1_type'],
            'rs2': rs2, 'rs2_type': info['rs2_type'], 'rs3': rd, 'rs3_type': RT_VEC}
