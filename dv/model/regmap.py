import numpy as np

RGENS = 4
PGENS = 2
HIST_CHANNELS = 48
PATTERN_ENTRIES = 256
PATTERN_PORTS = 8  # words per pattern entry
ID_VALUE = 0x47435450

# LB_ARM groups
GRP_REGS = 0
GRP_TERM_SELECT = 1
GRP_TERM_TABLE = 2
GRP_ITEM = 3
GRP_PRESCALE = 4
GRP_BUNCH_GROUP = 5
GRP_HISTOGRAM = 6
REGISTER_GROUPS = (GRP_REGS, GRP_PRESCALE, GRP_HISTOGRAM)
MENU_GROUPS = (1 << GRP_TERM_SELECT | 1 << GRP_TERM_TABLE | 1 << GRP_ITEM | 1 << GRP_PRESCALE
               | 1 << GRP_BUNCH_GROUP)
ONE_COPY = None  # group of a table with a single copy and no bank

# REGISTER KINDS
RO = "RO"
RW = "RW"
W1C = "W1C"
W1S = "W1S"
SHADOW = "S"


class Reg:
    def __init__(self, name, addr, kind, mask, reset=0, index=None, w1s_mask=0, group=GRP_REGS,
                 table_path=False):
        self.name = name
        self.addr = addr
        self.kind = kind
        self.mask = mask
        self.reset = reset
        self.index = index
        self.w1s_mask = w1s_mask
        self.group = group
        self.table_path = table_path  # held like a table access, whole-word writes


def _build_registers(build):
    regs = []
    PARTS = build.parts
    IN_PORTS = build.in_ports
    TW_PORTS = build.tw_ports

    def add(name, addr, kind, mask, reset=0, index=None, w1s_mask=0, group=GRP_REGS,
            table_path=False):
        regs.append(Reg(name, addr, kind, mask, reset, index, w1s_mask, group, table_path))

    add("ID", 0x000, RO, 0xFFFFFFFF, ID_VALUE)
    add("BUILD", 0x004, RO, 0xFFFFFFFF, build.build_value)
    add("STATUS", 0x008, W1C, 0x7FF)
    add("IRQ_MASK", 0x00C, RW, 0x7FF)
    add("SCRATCH", 0x010, RW, 0xFFFFFFFF)
    add("TIM_CTRL", 0x100, RW, 0xF, 3)
    add("TIM_STATUS", 0x104, RO, 0x7)
    add("ORBIT_NUMBER", 0x108, RO, 0xFFFFFFFF)
    add("PHASE_ERRORS", 0x10C, RO, 0xFFFFFFFF)
    add("EARLY_ORBITS", 0x110, RO, 0xFFFFFFFF)
    add("MISSING_ORBITS", 0x114, RO, 0xFFFFFFFF)
    add("RELOCKS", 0x118, RO, 0xFFFFFFFF)
    add("CROSSING", 0x11C, RO, 0xFFF)
    add("BCR_CTRL", 0x120, RW, 0x10FFF, w1s_mask=1 << 17)
    for q in range(PARTS):
        add("ECR_CTRL", 0x130 + 0x10 * q, RW, 0x10FFF, index=q, w1s_mask=1 << 17)
        add("ECR_PERIOD", 0x134 + 0x10 * q, RW, 0xFFFF, index=q)
        add("ECR_GUARD", 0x138 + 0x10 * q, RW, 0xFFFF, index=q)
        add("L1ID", 0x13C + 0x10 * q, RO, 0xFFFFFFFF, index=q)
    add("LB_CTRL", 0x180, RW, 0x1)
    add("LB_ORBITS", 0x184, RW, 0xFFFFFF, 1)
    add("LB_CMD", 0x188, W1S, 0x3)
    add("LB_ARM", 0x18C, RW, 0x7F)
    add("LB_STATUS", 0x190, RO, 0x7)
    add("LB_NUMBER", 0x194, RO, 0xFFFFFFFF)
    add("LB_CLOSED_NUMBER", 0x198, RO, 0xFFFFFFFF)
    add("LB_CLOSED_FIRST_ORBIT", 0x19C, RO, 0xFFFFFFFF)
    add("LB_CLOSED_ORBITS", 0x1A0, RO, 0xFFFFFFFF)
    for p in range(IN_PORTS):
        add("ALIGN_CFG", 0x200 + 0x10 * p, SHADOW, 0x3F | (0xFFF << 8) | (1 << 24), index=p)
        add("ALIGN_MASK", 0x204 + 0x10 * p, SHADOW, 0xFFFFFFFF, 0xFFFFFFFF, index=p)
        add("ALIGN_ERRORS0", 0x208 + 0x10 * p, RO, 0xFFFFFFFF, index=p)
        add("ALIGN_ERRORS1", 0x20C + 0x10 * p, RO, 0xFFFFFFFF, index=p)
    add("ALIGN_ERRFLAGS", 0x2C0, W1C, (1 << IN_PORTS) - 1)
    for g in range(RGENS):
        add("RGEN_SEED", 0x300 + 8 * g, SHADOW, 0xFFFFFFFF, index=g)
        add("RGEN_THRESH", 0x304 + 8 * g, SHADOW, 0xFFFFFF, index=g)
    for j in range(PGENS):
        add("PGEN_PERIOD", 0x320 + 8 * j, SHADOW, 0xFFFF, index=j)
        add("PGEN_START", 0x324 + 8 * j, SHADOW, 0xFFF, index=j)
    for q in range(PARTS):
        base = 0x400 + 0x40 * q
        add("PART_CTRL", base, SHADOW, 0xF7, index=q)
        add("PART_BUSY_MASK", base + 4, SHADOW, (1 << TW_PORTS) - 1, index=q)
        add("PART_DEADTIME", base + 8, SHADOW, 0xFFFF, index=q)
        add("PART_ONDEMAND", base + 0xC, RW, 0x1, index=q)
        for b in range(4):
            add("PART_BUCKET", base + 0x10 + 4 * b, SHADOW, 0x3F | (0xFFFF << 16),
                index=(q, b))
    for k in range((TW_PORTS + 15) // 16):
        ports = min(TW_PORTS - 16 * k, 16)
        add("PORT_PARTITION", 0x500 + 4 * k, SHADOW, (1 << (2 * ports)) - 1, index=k)

    # A single shadow copy: the lanes load it at a PRESCALE swap, and it reads back as written.
    for lane in range(build.lanes):
        add("PS_SEED", 0x600 + 4 * lane, SHADOW, 0xFFFFFFFF, index=lane, group=GRP_PRESCALE)
    add("CAL_CTRL", 0x800, SHADOW, 0x10F)
    add("CAL_TURN", 0x804, SHADOW, 0xFFFFFFFF)
    add("CAL_ENABLE", 0x808, SHADOW, (1 << TW_PORTS) - 1)
    add("RO_CTRL", 0x880, SHADOW, 0xF3)
    add("RO_STATUS", 0x884, RO, 0x17F1F)
    add("FREQ_GATE", 0x900, RW, 0xFFFFFF, 4096)
    add("FREQ_COUNT", 0x904, RO, 0xFFFFFFFF)
    add("FREQ_STATUS", 0x908, RO, 0x1)
    add("BUSY_MON_CTRL", 0x90C, RW, 0x1F, 12)
    for r in range(TW_PORTS):
        add("BUSY_FRACTION", 0x980 + 4 * r, RO, 0xFFFFFFFF, index=r)
    for c in range(HIST_CHANNELS):
        add("HIST_SEL", 0xA00 + 4 * c, SHADOW, 0x7F3FF7, index=c, group=GRP_HISTOGRAM)
    add("MON_STATUS", 0xB00, RO, 0x7F)
    if build.standalone:
        add("SA_CTRL", 0xC00, SHADOW, 0x1, table_path=True)
        add("SA_UPSTREAM", 0xC04, RW, 0xFFF, table_path=True)
        add("SA_BUSY_THRESH", 0xC08, RW, 0x7F1F, 0x5010, table_path=True)
        add("SA_STATUS", 0xC0C, W1C, 0xF, table_path=True)
        add("SA_UP_ERRORS", 0xC10, RO, 0xFFFFFFFF, table_path=True)
        add("SA_UP_DROPPED", 0xC14, RO, 0xFFFFFFFF, table_path=True)
        add("SA_PATTERN_CTRL", 0xC20, SHADOW, 0xFF03, table_path=True)
        add("SA_PATTERN_RANGE", 0xC24, SHADOW, 0x1FF0FFF, table_path=True)
    add("HOT_CTRL", 0xD00, SHADOW, 0xFFF1, group=GRP_PRESCALE)
    for w in range(hot_words(build.items, 32)):
        bits = (1 << min(32, build.items - 32 * w)) - 1
        add("HOT_FLAG", 0xD80 + 4 * w, W1C, bits, index=w)
        add("HOT_MASK", 0xE00 + 4 * w, RO, bits, index=w)
    return regs


def hot_words(items, width):
    return (items + width - 1) // width


# TABLES
class TableSpec:
    def __init__(self, name, base, entries, mask, group, readonly=False):
        self.name = name
        self.base = base
        self.entries = entries
        self.mask = mask
        self.group = group
        self.readonly = readonly


def _build_tables(build):
    tables = [
        TableSpec("TERM_SELECT", 0x10000, build.terms * 8, 0x1FF, GRP_TERM_SELECT),
        TableSpec("TERM_TABLE", 0x20000, build.terms * 32, 0xFF, GRP_TERM_TABLE),
        TableSpec("ITEM_TERMS", 0x30000, build.items, 0xFFFFFFFF, GRP_ITEM),
        TableSpec("ITEM_ENABLE", 0x31000, build.items, 0xF, GRP_ITEM),
        TableSpec("ITEM_BGMASK", 0x32000, build.items, 0xFFFF, GRP_ITEM),
        TableSpec("ITEM_OUTPUT", 0x33000, build.items, 0xFF07, GRP_ITEM),
        TableSpec("ITEM_PRESCALE", 0x34000, build.items, 0xFFFFFFFF, GRP_PRESCALE),
        TableSpec("ITEM_PSMODE", 0x35000, build.items, 0x1, GRP_PRESCALE),
        TableSpec("ITEM_CUT", 0x36000, build.items, 0x1FFFFFF, GRP_PRESCALE, readonly=True),
        TableSpec("HOT_THRESH", 0x37000, build.items, 0xFFFF, ONE_COPY),
        TableSpec("BUNCH_GROUP", 0x40000, build.orbit, 0xFFFF, GRP_BUNCH_GROUP),
    ]
    if build.standalone:
        # The pattern table swaps with the REGS group. Word 8k + p is port p of entry k in every
        # build, so a build with fewer than 8 ports has words of absent ports in its range.
        tables.append(TableSpec("PATTERN", 0x50000, PATTERN_ENTRIES * PATTERN_PORTS,
                                0xFFFFFFFF, GRP_REGS))
    return tables


# BUILDS
class Build:
    """Sizes of one build, with its register map and tables."""

    def __init__(self, name, items, terms, parts, in_ports, tw_ports, orbit, standalone,
                 drain_limit):
        self.name = name
        self.items = items
        self.terms = terms
        self.parts = parts
        self.in_ports = in_ports
        self.tw_ports = tw_ports
        self.orbit = orbit
        self.standalone = standalone
        self.lanes = items // 8
        self.drain_limit = drain_limit  # crossings from the set changeover to the drain end
        self.build_value = ((items & 0xFFF) | parts << 12 | tw_ports << 16 | in_ports << 24
                            | int(standalone) << 28)
        self.registers = _build_registers(self)
        self.reg_by_addr = {r.addr: r for r in self.registers}
        self.reg_by_name = {(r.name, r.index): r.addr for r in self.registers}
        self.tables = _build_tables(self)
        self.table_by_name = {t.name: t for t in self.tables}
        banked = [t for t in self.tables if t.name != "ITEM_CUT" and t.group is not ONE_COPY]
        self.table_groups = tuple(sorted(set(t.group for t in banked)))

    def reg_addr(self, name, index=None):
        return self.reg_by_name[(name, index)]

    def decode(self, addr):
        """Return ('reg', Reg) or ('table', TableSpec, entry) or None for unmapped."""
        addr &= 0xFFFFC
        reg = self.reg_by_addr.get(addr)
        if reg is not None:
            return ("reg", reg)
        for t in self.tables:
            if t.base <= addr < t.base + 4 * t.entries:
                return ("table", t, (addr - t.base) >> 2)
        return None


CENTRAL = Build("central", items=1024, terms=256, parts=4, in_ports=12, tw_ports=32, orbit=3564,
                standalone=False, drain_limit=240)
STANDALONE = Build("standalone", items=256, terms=256, parts=1, in_ports=8, tw_ports=8,
                   orbit=3564, standalone=True, drain_limit=71)
# The reduced builds of the layout, for the gate-level test
STANDALONE_PNR = Build("standalone_pnr", items=64, terms=8, parts=1, in_ports=4, tw_ports=4,
                       orbit=256, standalone=True, drain_limit=71)
CENTRAL_PNR = Build("central_pnr", items=64, terms=8, parts=4, in_ports=2, tw_ports=4, orbit=256,
                    standalone=False, drain_limit=240)
BUILDS = {b.name: b for b in (CENTRAL, STANDALONE, STANDALONE_PNR, CENTRAL_PNR)}

# The central build, for code that does not ask for a build
ORBIT = CENTRAL.orbit
ITEMS = CENTRAL.items
TERMS = CENTRAL.terms
PARTS = CENTRAL.parts
IN_PORTS = CENTRAL.in_ports
TW_PORTS = CENTRAL.tw_ports
LANES = CENTRAL.lanes
BUILD_VALUE = CENTRAL.build_value
REGISTERS = CENTRAL.registers
REG_BY_ADDR = CENTRAL.reg_by_addr
TABLES = CENTRAL.tables
TABLE_BY_NAME = CENTRAL.table_by_name
TABLE_GROUPS = CENTRAL.table_groups
reg_addr = CENTRAL.reg_addr
decode = CENTRAL.decode


def cut_of(q):
    if q == 0:
        return 0
    if q < 256:
        return 1 << 24
    return (1 << 32) // q


class Banks:
    """Both banks of every table, with a known flag per entry (power-up contents are unknown)."""

    def __init__(self, build=CENTRAL):
        self.build = build
        self.data = {}
        self.known = {}
        for t in build.tables:
            if t.name == "ITEM_CUT":
                continue
            self.data[t.name] = np.zeros((2, t.entries), dtype=np.uint32)
            self.known[t.name] = np.zeros((2, t.entries), dtype=bool)
        self.active = {g: 0 for g in build.table_groups}

    def core_reset(self):
        self.active = {g: 0 for g in self.build.table_groups}
        for name in ("ITEM_ENABLE", "ITEM_PRESCALE", "HOT_THRESH"):
            self.data[name][:] = 0
            self.known[name][:] = True

    def shadow(self, group):
        if group is ONE_COPY:
            return 0
        return 1 - self.active[group]

    def write(self, spec, entry, value):
        bank = self.shadow(spec.group)
        self.data[spec.name][bank, entry] = value & spec.mask
        self.known[spec.name][bank, entry] = True

    def forget(self, spec, entry):
        self.known[spec.name][:, entry] = False

    def one_copy(self, name):
        return self.data[name][0].copy()

    def read(self, spec, entry):
        if spec.name == "ITEM_CUT":
            bank = self.shadow(spec.group)
            if not self.known["ITEM_PRESCALE"][bank, entry]:
                return None
            q = int(self.data["ITEM_PRESCALE"][bank, entry])
            cut = cut_of(q)
            return None if cut is None else cut & spec.mask
        bank = self.shadow(spec.group)
        if not self.known[spec.name][bank, entry]:
            return None
        if spec.name == "PATTERN" and entry % PATTERN_PORTS >= self.build.in_ports:
            return None  # the specification gives no contents for the words of absent ports
        return int(self.data[spec.name][bank, entry])

    def flip(self, group):
        self.active[group] = 1 - self.active[group]

    def active_copy(self, name):
        spec = self.build.table_by_name[name]
        bank = self.active[spec.group]
        return self.data[name][bank].copy(), self.known[name][bank].copy()


class RegFile:
    """Plain registers, and the shadow and active copies of the S registers."""

    def __init__(self, build=CENTRAL):
        self.build = build
        self.reset()

    def reset(self):
        self.value = {}
        self.active = {}
        for r in self.build.registers:
            if r.kind in (RW, SHADOW, W1C, W1S):
                self.value[r.addr] = r.reset
            if r.kind == SHADOW:
                self.active[r.addr] = r.reset

    def write(self, reg, data, strb):
        if reg.table_path:
            strb = 0xF
        bytemask = 0
        for b in range(4):
            if strb >> b & 1:
                bytemask |= 0xFF << (8 * b)
        data &= bytemask
        old = self.value[reg.addr]
        if reg.kind == W1C:
            new = old & ~data & reg.mask
        elif reg.kind == W1S:
            new = old | (data & reg.mask)
        else:
            new = ((old & ~bytemask) | data) & reg.mask
        self.value[reg.addr] = new
        return old, new, data

    def copy_to_active(self, group):
        for addr in self.active:
            if self.build.reg_by_addr[addr].group == group:
                self.active[addr] = self.value[addr]

    def get(self, name, index=None):
        return self.value[self.build.reg_addr(name, index)]

    def get_active(self, name, index=None):
        return self.active[self.build.reg_addr(name, index)]
