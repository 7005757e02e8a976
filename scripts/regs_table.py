MESH_X = 4
MESH_Y = 4
TILES = MESH_X * MESH_Y
LINKS_H = MESH_Y * (MESH_X - 1)
LINKS_V = (MESH_Y - 1) * MESH_X

# Reset values of the programmable limits in the default configuration
UE_THRESHOLD = 4
HB_TIMEOUT = 16
AGE_THRESHOLD = 64
NI_TIMEOUT = 1024
ANSWER_ALLOWANCE = 256
CORR_IRQ_THRESHOLD = 16
RD_OUTSTANDING = 32
WR_OUTSTANDING = 32
BUCKET_RATE = 255
BUCKET_DEPTH = 64

ROUTER_EVENTS = [
    "CORRECTED", "UNCORRECTABLE", "HB_MISSED", "HEAD_SWALLOWED", "PORT_DIED",
    "DRAINED", "UNREACHABLE",
]
NI_EVENTS = [
    "TIMEOUT", "RESEND", "SLVERR", "DECERR", "NACK", "CRC_DROP", "STALE_DROP",
    "DUP_DROP", "UNREACHABLE", "NON_IDEMPOTENT", "UNEXPECTED_RSP", "LATE_DROP",
]

# Register fields: (name, lsb, width, access, reset). A reset of LIVE means the
# value follows the fabric, STRAP the instance ID pins.
LIVE = "live"
STRAP = "strap"


def field(name, lsb, width, access, reset=0):
    return {"name": name, "lsb": lsb, "width": width, "access": access, "reset": reset}


def register(name, offset, fields, count=1, stride=0):
    return {"name": name, "offset": offset, "fields": fields, "count": count,
            "stride": stride}


DIRS = ["N", "E", "S", "W"]
PORTS = DIRS + ["L"]

REGISTERS = [
    # GLOBAL
    register("ID", 0x0000, [field("VALUE", 0, 32, "RO", 0x544D574E)]),
    register("VERSION", 0x0004, [
        field("MINOR", 0, 8, "RO", 0),
        field("MAJOR", 8, 8, "RO", 1),
        field("MESH_X", 16, 8, "RO", MESH_X),
        field("MESH_Y", 24, 8, "RO", MESH_Y),
    ]),
    register("INSTANCE", 0x0008, [field("ID", 0, 2, "RO", STRAP)]),
    register("FAULT_CTRL", 0x0010, [
        field("UE_THRESHOLD", 0, 8, "RW", UE_THRESHOLD),
        field("HB_TIMEOUT", 8, 8, "RW", HB_TIMEOUT),
        field("AGE_THRESHOLD", 16, 8, "RW", AGE_THRESHOLD),
    ]),
    register("RESTORE", 0x0014, [
        field("START", 0, 1, "WO"),
        field("BUSY", 1, 1, "RO"),
    ]),
    register("LIFETIME", 0x0018, [
        field("LIFETIME", 0, 11, "RW", NI_TIMEOUT),
        field("ALLOWANCE", 16, 11, "RW", ANSWER_ALLOWANCE),
    ]),
    register("LINK_KILL_H", 0x0020, [field("LINKS", 0, LINKS_H, "RW")]),
    register("LINK_KILL_V", 0x0024, [field("LINKS", 0, LINKS_V, "RW")]),
    register("ROUTER_KILL", 0x0028, [field("ROUTERS", 0, TILES, "RW")]),

    # ROUTERS
    register("ROUTER_STATUS", 0x1000, [
        field("DEAD", 0, 4, "RO", LIVE),
        field("ROUTER_DEAD", 4, 1, "RO", LIVE),
        field("EPOCH", 5, 1, "RO", LIVE),
        field("VCS_EMPTY", 8, 5, "RO", LIVE),
    ], count=TILES, stride=0x10),
    register("ROUTER_REASON", 0x1004,
             [field(d, 4 * i, 3, "RO", LIVE) for i, d in enumerate(DIRS)],
             count=TILES, stride=0x10),
    register("ROUTER_DOMAIN", 0x1008,
             [field(d, 4 * i, 2, "RO", LIVE) for i, d in enumerate(DIRS)],
             count=TILES, stride=0x10),

    # NETWORK INTERFACES
    register("NI_CTRL", 0x2000, [
        field("FORCE_CRITICAL", 16, 1, "RW", 0),
    ], count=TILES, stride=0x10),
    register("NI_QOS_MAP", 0x2004,
             [field(f"QOS{q}", 2 * q, 2, "RW", q // 4) for q in range(16)],
             count=TILES, stride=0x10),
    register("NI_BUCKET", 0x2008, [
        field("RATE", 0, 8, "RW", BUCKET_RATE),
        field("DEPTH", 8, 8, "RW", BUCKET_DEPTH),
    ], count=TILES, stride=0x10),
    register("NI_LIMITS", 0x200C, [
        field("RD_LIMIT", 0, 6, "RW", RD_OUTSTANDING),
        field("WR_LIMIT", 8, 6, "RW", WR_OUTSTANDING),
    ], count=TILES, stride=0x10),

    # ERROR MANAGER
    register("ERR_FIRST", 0x3000, [
        field("VALID", 0, 1, "W1C"),
        field("OVERFLOW", 1, 1, "W1C"),
        field("INSTANCE", 4, 2, "RO"),
        field("UNIT", 8, 2, "RO"),
        field("TILE", 12, 4, "RO"),
        field("PORT", 16, 3, "RO"),
        field("CODE", 24, 4, "RO"),
    ]),
    register("ERR_FIRST_SEQ", 0x3004, [field("SEQ", 0, 13, "RO")]),
    register("ERR_FIRST_ADDR_LO", 0x3008, [field("ADDR", 0, 32, "RO")]),
    register("ERR_FIRST_ADDR_HI", 0x300C, [field("ADDR", 0, 8, "RO")]),
    register("CORR_TOTAL", 0x3010, [field("COUNT", 0, 32, "RW")]),
    register("UNCORR_TOTAL", 0x3014, [field("COUNT", 0, 32, "RW")]),
    register("CORR_IRQ_THRESHOLD", 0x3018,
             [field("THRESHOLD", 0, 16, "RW", CORR_IRQ_THRESHOLD)]),
    register("IRQ_STATUS", 0x3020, [
        field("UE", 0, 1, "W1C"),
        field("DEAD", 1, 1, "W1C"),
        field("TIMEOUT", 2, 1, "W1C"),
        field("SLVERR", 3, 1, "W1C"),
        field("UNREACHABLE", 4, 1, "W1C"),
        field("DROP", 5, 1, "W1C"),
        field("SLAVE", 6, 1, "W1C"),
        field("CORR", 8, 1, "W1C"),
    ]),
    register("IRQ_ENABLE", 0x3024, [
        field("UE", 0, 1, "RW", 1),
        field("DEAD", 1, 1, "RW", 1),
        field("TIMEOUT", 2, 1, "RW", 1),
        field("SLVERR", 3, 1, "RW", 1),
        field("UNREACHABLE", 4, 1, "RW", 1),
        field("DROP", 5, 1, "RW", 1),
        field("SLAVE", 6, 1, "RW", 1),
        field("CORR", 8, 1, "RW", 1),
    ]),
]

REGISTERS += [
    register(f"CNT_ROUTER_{name}", 0x3100 + 4 * i, [field("COUNT", 0, 16, "RW")])
    for i, name in enumerate(ROUTER_EVENTS)
]
REGISTERS += [
    register(f"CNT_INI_{name}", 0x3140 + 4 * i, [field("COUNT", 0, 16, "RW")])
    for i, name in enumerate(NI_EVENTS)
]
REGISTERS += [
    register(f"CNT_TGT_{name}", 0x3180 + 4 * i, [field("COUNT", 0, 16, "RW")])
    for i, name in enumerate(NI_EVENTS)
]

# Codes that the first-error record and the reason fields hold
ENUMS = [
    ("UNIT", [("ROUTER", 0), ("INI", 1), ("TGT", 2)]),
    ("PORT", [(p, i) for i, p in enumerate(PORTS)]),
    ("REASON", [("NONE", 0), ("UE", 1), ("TIMEOUT", 2), ("FATAL", 3), ("KILL", 4),
                ("NEIGHBOR", 5)]),
    ("ROUTER_EVENT", [(name, i) for i, name in enumerate(ROUTER_EVENTS)]),
    ("NI_EVENT", [(name, i) for i, name in enumerate(NI_EVENTS)]),
]

# Helpers for software, as C macros with their arguments
MACROS = [
    ("LINK_KILL_H_BIT(x, y)", f"(1u << ((y) * {MESH_X - 1}u + (x)))",
     "link from (x,y) to (x+1,y)"),
    ("LINK_KILL_V_BIT(x, y)", f"(1u << ((y) * {MESH_X}u + (x)))",
     "link from (x,y) to (x,y+1)"),
    ("TILE(x, y)", f"((y) * {MESH_X}u + (x))", "tile index"),
]
