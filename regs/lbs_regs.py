#!/usr/bin/env python3
"""Register table of lbs_csr and the generator of its SystemVerilog package, C header and
reStructuredText table."""

import argparse
import sys
import textwrap
from pathlib import Path

COMMAND = "regs/lbs_regs.py (make regs)"

# Interrupt causes, bit order of IRQ_STATUS and IRQ_ENABLE: (name, description)
CAUSES = [
    ("PEER_DOWN", "A peer was declared down"),
    ("PEER_UP", "A peer became up"),
    ("LOCK_LOST", "Marker lock or alignment lost"),
    ("IN_SERVICE", "The node entered service"),
    ("TABLE_MISS", "A frame had no ready table"),
    ("EPOCH_SWITCH", "The epoch switched"),
    ("ECC_FATAL", "Uncorrectable error in a pointer or context"),
    ("ECC_DATA", "Uncorrectable error in cell or packet data"),
    ("ECC_CORRECTED", "A single-bit error was corrected"),
    ("CRC", "CRC error on a received cell"),
    ("STAMP_EPOCH", "Stamp, connection, destination or epoch error"),
    ("GAP", "Sequence gap at the output"),
    ("EGRESS_OVERFLOW", "Packet dropped for lack of egress buffer"),
    ("TAIL_DROP", "Packet dropped or aborted at ingress"),
    ("CONFLICT", "Intermediate conflict"),
    ("WRITE_REFUSED", "Register write refused"),
    ("TABLE_REFUSED", "A BvN table check refused its table"),
    ("BVN_STOP", "Uncorrectable schedule-table error, or the input stage stopped for a BvN "
     "signature"),
    ("CIOQ_MISSED", "A count part of a CIOQ count window was not received"),
    ("CIOQ_VETOED", "A CIOQ row was zeroed by a veto"),
    ("CIOQ_OUT_OF_STEP", "A CIOQ voter fell out of step by the signature rule"),
    ("CIOQ_SIG", "A CIOQ signature or a peer's CIOQ_CTRL.EN in effect differs from this node's"),
    ("CIOQ_EMPTY_GRANT", "A CIOQ grant found no eligible cell"),
]
CAUSE_COUNT = len(CAUSES)

# Access kinds: ro read-only, rw read-write, wo write-only command (reads 0), w1c write 1 to clear
# Field: (name, lsb, width, reset, description); reset None means the value comes from the build.
REGISTERS = [
    ("ID", 0x000, "ro", "Block identification", [
        ("VALUE", 0, 32, 0x4C425301, "Constant 0x4C425301"),
    ]),
    ("BUILD", 0x004, "ro", "Build options", [
        ("NODES", 0, 6, None, "Number of nodes N"),
        ("CLASSES", 8, 4, None, "Number of classes C"),
        ("SECDED", 16, 1, None, "SECDED is built"),
        ("PACKING", 17, 1, None, "Cell packing is built"),
        ("BVN_ENTRIES", 20, 11, None, "Largest BvN table in entries"),
    ]),
    ("BUILD_VOQ", 0x008, "ro", "Cell buffer size", [
        ("CELLS", 0, 17, None, "Cells in the VOQ buffer"),
    ]),
    ("BUILD_FRAME", 0x00C, "ro", "Largest frame", [
        ("SLOTS", 0, 11, None, "Largest frame length in slots"),
    ]),
    ("BUILD_EGRESS", 0x010, "ro", "Egress buffer size", [
        ("CHUNKS", 0, 16, None, "Chunks of 128 bytes in the egress buffer"),
    ]),
    ("CTRL", 0x020, "rw", "Node control", [
        ("ENABLE", 0, 1, 0, "The node may lock and join the fabric"),
        ("MASTER", 1, 1, 0, "Timing master for a cold start; cleared while the node is in service"),
    ]),
    ("NODE_ID", 0x024, "rw", "Node number", [
        ("ID", 0, 5, 0, "Number of this node, below N"),
    ]),
    ("LAMBDA", 0x028, "rw", "Fabric latency", [
        ("SLOTS", 0, 4, 1, "Latency of the fabric in slots"),
    ]),
    ("COLD_FRAME", 0x02C, "rw", "Cold-start timing", [
        ("LEN", 0, 17, 64, "Frame length in slots after a cold start"),
        ("EPOCH", 20, 4, 0, "Epoch after a cold start"),
    ]),
    ("SWITCH_FRAME", 0x030, "rw", "Switch frame", [
        ("FRAME", 0, 32, 0, "Frame number at which the switch takes effect"),
    ]),
    ("SWITCH_CFG", 0x034, "rw", "Switch epoch and arm", [
        ("LEN", 0, 17, 0, "Frame length in slots from the switch on"),
        ("EPOCH", 20, 4, 0, "Epoch from the switch on"),
        ("ARMED", 31, 1, 0, "Write 1 to arm the switch; reads the switch pending in the datapath"),
    ]),
] + [
    (f"TABLE{t}_CFG", 0x038 + 4 * t, "rw", f"Schedule table {t}", [
        ("EPOCH", 0, 4, 0, f"Epoch of table {t}"),
        ("READY", 8, 1, 0, f"Table {t} is loaded and may be used; in BvN mode, writing 1 starts "
         "its check"),
        ("MODE", 12, 2, 0, "0 frame table, 1 BvN table, 2 CIOQ bank, 3 never ready"),
        ("ENTRIES", 16, 11, 0, "Entries H of a BvN table"),
    ]) for t in range(2)
] + [
    ("TABLE_STATUS", 0x040, "ro", "Active table, table checks and epoch in force", [
        ("ACTIVE", 0, 1, 0, "Active table, while ACTIVE_VALID is set"),
        ("ACTIVE_VALID", 1, 1, 0, "The table picked at the last frame start is in use as the "
         "active table"),
        ("MODE", 2, 2, 0, "MODE of the active table while ACTIVE_VALID is set, else 0"),
        ("READY", 4, 2, 0, "Bit n: table n may be picked (a BvN table only once checked, a CIOQ "
         "bank only while CIOQ_STATUS.ACTIVE is set and its FRAME is a valid CIOQ length)"),
        ("CHECKING", 6, 2, 0, "Bit n: the check of table n is running"),
        ("EPOCH", 8, 4, 0, "Epoch in force"),
        ("FRAME_LEN", 12, 17, 0, "Frame length in force"),
    ]),
    ("TABLE_CAUSE", 0x044, "ro", "Results of the BvN table checks", [
        ("CAUSE0", 0, 3, 0, "Why the last check of table 0 refused it; 0 none"),
        ("CAUSE1", 4, 3, 0, "Why the last check of table 1 refused it; 0 none"),
    ]),
] + [
    (f"THRESH{c}", 0x050 + 4 * c, "rw", f"Queue threshold of class {c}", [
        ("CELLS", 0, 16, 1024, "Cells per queue above which packets are dropped"),
    ]) for c in range(8)
] + [
    ("RESERVE", 0x070, "rw", "Global reserve", [
        ("CELLS", 0, 16, 40, "Free cells kept back from new packets"),
    ]),
    ("FLUSH_TIMEOUT", 0x074, "rw", "Flush timeout of partial cells", [
        ("CYCLES", 0, 16, 256, "Age in cycles at which a partial cell is sent; 0 disables"),
    ]),
    ("MAX_PKT", 0x078, "rw", "Largest packet", [
        ("BYTES", 0, 14, None, "Longest packet accepted, in bytes; resets to the build's maximum"),
    ]),
    ("CLASS_STRICT", 0x07C, "rw", "Strict-priority classes", [
        ("MASK", 0, 8, 0, "Classes served by strict priority"),
    ]),
    ("QUANTUM_LO", 0x080, "rw", "Round-robin quanta of classes 0 to 3", [
        (f"Q{c}", 8 * c, 8, 1, f"Cells per round of class {c}") for c in range(4)
    ]),
    ("QUANTUM_HI", 0x084, "rw", "Round-robin quanta of classes 4 to 7", [
        (f"Q{c}", 8 * (c - 4), 8, 1, f"Cells per round of class {c}") for c in range(4, 8)
    ]),
    ("VOQ_FLUSH", 0x0A0, "wo", "Flush the queues of one destination", [
        ("DST", 0, 5, 0, "Destination whose queues are flushed"),
    ]),
    ("FENCE_SET", 0x0A4, "wo", "Fence peers", [
        ("PEERS", 0, 32, 0, "Write 1 to fence a peer"),
    ]),
    ("FENCE_CLEAR", 0x0A8, "wo", "Clear fences", [
        ("PEERS", 0, 32, 0, "Write 1 to clear the fence of a peer that is down"),
    ]),
    ("COUNTER_CLEAR", 0x0AC, "wo", "Clear all counters", [
        ("CLEAR", 0, 1, 0, "Write 1 to clear every counter"),
    ]),
    ("IRQ_STATUS", 0x0C0, "w1c", "Pending interrupt causes", [
        ("CAUSES", 0, CAUSE_COUNT, 0, "One bit per cause, write 1 to clear"),
    ]),
    ("IRQ_ENABLE", 0x0C4, "rw", "Enabled interrupt causes", [
        ("CAUSES", 0, CAUSE_COUNT, 0, "One bit per cause"),
    ]),
] + [
    (f"TABLE{t}_BVN", 0x0D0 + 4 * t, "rw", f"BvN frame of table {t}", [
        ("FRAME", 0, 17, 0, "BvN frame length T_b, or the CIOQ frame length T, in slots"),
    ]) for t in range(2)
] + [
    (f"TABLE{t}_EXCL", 0x0D8 + 4 * t, "rw", f"Excluded intermediates of table {t}", [
        ("NODES", 0, 32, 0, "Bit j: node j is never an intermediate of a BvN table, or is "
         "excluded from a CIOQ bank"),
    ]) for t in range(2)
] + [
    ("CIOQ_CTRL", 0x0E0, "rw", "CIOQ mode control", [
        ("EN", 0, 1, 0, "Ask for the CIOQ mode; cells close at 229 payload bytes while set"),
    ]),
    ("CIOQ_STATUS", 0x0E4, "ro", "CIOQ mode status", [
        ("ACTIVE", 0, 1, 0, "CIOQ_CTRL.EN is in effect"),
        ("VOTER", 1, 1, 0, "This node is a CIOQ voter"),
        ("HOLDING", 2, 1, 0, "This node is holding, on its way to becoming a voter"),
        ("LONG_CELLS", 8, 17, 0, "Cells of more than 229 payload bytes still queued"),
    ]),
] + [
    ("NODE_STATUS", 0x100, "ro", "Node state", [
        ("STATE", 0, 2, 0, "0 unlocked, 1 syncing, 2 in service"),
        ("LOCKED", 2, 1, 0, "Marker phase locked"),
        ("TX_ENABLE", 3, 1, 0, "Status cells may be sent"),
        ("INPUT_ENABLE", 4, 1, 0, "Input role active"),
        ("INIT_DONE", 5, 1, 0, "Datapath out of reset and initialized"),
    ]),
    ("SLOT_LO", 0x104, "ro", "Transmit slot, low word", [
        ("SLOT", 0, 32, 0, "Bits 31:0; a read also captures the high word for SLOT_HI"),
    ]),
    ("SLOT_HI", 0x108, "ro", "Transmit slot, high word", [
        ("SLOT", 0, 16, 0, "Bits 47:32 as captured by the last read of SLOT_LO"),
    ]),
    ("FRAME", 0x10C, "ro", "Frame number", [
        ("FRAME", 0, 32, 0, "Frame of the transmit slot"),
    ]),
    ("POS_EPOCH", 0x110, "ro", "Frame position and epoch", [
        ("POS", 0, 16, 0, "Frame position of the transmit slot"),
        ("EPOCH", 16, 4, 0, "Epoch in force"),
        ("PREV_EPOCH", 20, 4, 0, "Previous epoch"),
    ]),
    ("PEER_UP", 0x114, "ro", "Peers up", [("PEERS", 0, 32, 0, "One bit per peer")]),
    ("PEER_JOINING", 0x118, "ro", "Peers joining", [("PEERS", 0, 32, 0, "One bit per peer")]),
    ("PEER_DOWN", 0x11C, "ro", "Peers down", [("PEERS", 0, 32, 0, "One bit per peer")]),
    ("FENCE_VEC", 0x120, "ro", "Peers this node holds down", [
        ("PEERS", 0, 32, 0, "One bit per peer"),
    ]),
    ("VOQ_FREE", 0x124, "ro", "Free cells", [("CELLS", 0, 17, 0, "Free cells in the VOQ buffer")]),
    ("EGRESS_FREE", 0x128, "ro", "Free egress chunks", [
        ("CHUNKS", 0, 16, 0, "Free chunks in the egress buffer"),
    ]),
] + [
    (f"TABLE{t}_SIG", 0x12C + 4 * t, "ro", f"Signature of table {t}", [
        ("SIG", 0, 32, 0, f"Signature of table {t} while it is a ready BvN table, else 0"),
    ]) for t in range(2)
]

# Resets that the table gives by reference, because they depend on the node's own id and on which
# reset was asserted. The package keeps the field value of 0 for them.
RESET_REFERENCES = {
    "PEER_UP": "see `Peer states`_",
    "PEER_JOINING": "see `Peer states`_",
}

# Counters, in address order from COUNTER_BASE: (name, source, description)
COUNTER_BASE = 0x400
COUNTERS = [
    ("PKT_ACCEPTED", "pack_ev.pkt_accepted", "Packets accepted at ingress"),
    ("DROP_THRESH", "pack_ev.drop_thresh", "Packets dropped over the queue threshold"),
    ("DROP_RESERVE", "pack_ev.drop_reserve", "Packets dropped to keep the reserve"),
    ("OVERSIZE", "pack_ev.oversize", "Packets aborted after acceptance"),
    ("MALFORMED", "pack_ev.malformed", "Packets refused at their first beat"),
    ("CELL_FLUSHED", "pack_ev.cell_flushed", "Partial cells sent by the flush timeout"),
    ("CELL_CLOSED", "pack_ev.cell_closed", "Cells closed by the packer"),
    ("PACK_SEC", "pack_ev.sec", "Corrected errors in the packer's open cells"),
    ("PACK_DED", "pack_ev.ded", "Uncorrectable errors in the packer's open cells"),
    ("CBUF_SEC", "voq_ev.cbuf_sec", "Corrected errors in the cell buffer"),
    ("CBUF_DED", "voq_ev.cbuf_ded", "Uncorrectable errors in the cell buffer"),
    ("LINK_SEC", "voq_ev.link_sec", "Corrected errors in the link RAM"),
    ("LINK_DED", "voq_ev.link_ded", "Uncorrectable errors in the link RAM"),
    ("FREE_SEC", "voq_ev.free_sec", "Corrected errors in the free lists"),
    ("FREE_DED", "voq_ev.free_ded", "Uncorrectable errors in the free lists"),
    ("LEAKED", "voq_ev.leaked", "Cells made unreachable by a pointer error"),
    ("FLUSHED", "voq_ev.flushed", "Cells removed by VOQ_FLUSH"),
    ("FLUSHED_PKTS", "voq_ev.flushed_pkts", "Packet ends in the cells removed by VOQ_FLUSH"),
    ("TABLE_MISS", "sched_ev.table_miss", "Frames without a ready table"),
    ("EPOCH_SWITCH", "sched_ev.epoch_switch", "Epoch switches"),
    ("DATA_SENT", "tx_ev.data_sent", "First-stage data cells sent"),
    ("MID_SENT", "tx_ev.mid_sent", "Second-stage cells sent"),
    ("STATUS_SENT", "tx_ev.status_sent", "Status cells sent"),
    ("TX_FENCED_DROP", "tx_ev.fenced_drop", "Cells dropped at launch toward a peer not up"),
    ("CBUF_DED_DROP", "tx_ev.cbuf_ded_drop", "Cells dropped at launch for an uncorrectable error"),
    ("CRC_ERR_S1", "rx_ev.crc_err_s1", "CRC errors in first-stage cycles"),
    ("CRC_ERR_S2", "rx_ev.crc_err_s2", "CRC errors in second-stage cycles"),
    ("STAMP_ERR", "rx_ev.stamp_err", "Connection or slot-stamp mismatches"),
    ("EPOCH_ERR", "rx_ev.epoch_err", "Epoch mismatches"),
    ("DST_ERR", "rx_ev.dst_err", "Cells with a wrong destination"),
    ("PEER_DOWN", "rx_ev.peer_down", "Moves of a peer to down, by the timeout or FENCE_SET"),
    ("PEER_UP", "rx_ev.peer_up", "Peers that became up"),
    ("MISALIGN", "rx_ev.misalign", "Losses of alignment by the majority rule"),
    ("DATA_S1", "rx_ev.data_s1", "Good first-stage data cells received"),
    ("DATA_S2", "rx_ev.data_s2", "Good second-stage data cells received"),
    ("NOT_IN_SERVICE", "rx_ev.not_in_service", "Data cells dropped while not in service"),
    ("CONFLICT", "mid_ev.conflict", "Intermediate conflicts"),
    ("MID_SEC", "mid_ev.sec", "Corrected errors in the intermediate store"),
    ("MID_DED", "mid_ev.ded", "Uncorrectable errors in the intermediate store"),
    ("MID_FENCED_DROP", "mid_ev.fenced_drop", "Held cells dropped toward an output not up"),
    ("STALE_DROP", "mid_ev.stale_drop", "Held cells dropped when leaving service"),
    ("DRIFT", "timer_ev.drift", "Missing or misplaced slot markers"),
    ("LOCK_LOST", "timer_ev.lock_lost", "Entries to unlocked from syncing or service"),
    ("RELOCKED", "timer_ev.relocked", "Marker locks regained"),
    ("IN_SERVICE", "timer_ev.in_service", "Entries into service"),
    ("SWITCH_SKIPPED", "timer_ev.switch_skipped", "Switches skipped as too close"),
    ("GAP", "reasm_ev.gap", "Sequence gaps"),
    ("LOST_CELLS", "reasm_ev.lost_cells", "Cells lost in sequence gaps"),
    ("LOST_PKTS", "reasm_ev.lost_pkts", "Packets lost in sequence gaps"),
    ("ABORTED", "reasm_ev.aborted", "Aborted packets discarded at the output"),
    ("PKT_DONE", "reasm_ev.pkt_done", "Packets handed to egress"),
    ("CTX_SEC", "reasm_ev.ctx_sec", "Corrected errors in reassembly contexts"),
    ("CTX_DED", "reasm_ev.ctx_ded", "Uncorrectable errors in reassembly contexts"),
    ("PURGED", "reasm_ev.purged", "Partial packets discarded at the output"),
    ("OVERFLOW_DROP", "egress_ev.overflow_drop", "Packets dropped for lack of egress buffer"),
    ("EGRESS_SEC", "egress_ev.sec", "Corrected errors in the egress buffer"),
    ("EGRESS_DED", "egress_ev.ded", "Uncorrectable errors in egress chunk data"),
    ("EGRESS_PTR_DED", "egress_ev.ptr_ded",
     "Uncorrectable errors in egress free lists, queue entries and chunk links"),
    ("EGRESS_LEAKED", "egress_ev.leaked", "Egress chunks lost to a pointer error"),
    ("EGRESS_LOST", "egress_ev.lost_pkts", "Packets lost with an egress queue entry"),
    ("PKT_SENT", "egress_ev.pkt_sent", "Packets sent on the egress port"),
    ("WRITE_REFUSED", "csr and sched_ev.write_refused", "Register writes refused"),
    ("TABLE_REFUSED", "sched_ev.tbl_refused", "BvN tables refused by their check"),
    ("TABLE_SEC", "sched_ev.bvn_sec", "Corrected errors in schedule table words"),
    ("TABLE_DED", "sched_ev.bvn_ded",
     "Frame-table words lost to an uncorrectable error, and input-stage stops for an "
     "uncorrectable error in a BvN table"),
    ("SIG_PEER", "rx_ev.sig_peer", "Status cells whose BvN signature differs from this node's"),
    ("SIG_STOP", "sched_ev.sig_stop", "Input-stage stops for a signature that differs from most peers"),
    ("CIOQ_MISSED", "cioq_ev.missed", "CIOQ count parts not received by the end of their window"),
    ("CIOQ_VETOED", "cioq_ev.vetoed", "CIOQ rows zeroed by a veto"),
    ("CIOQ_OUT_OF_STEP", "cioq_ev.out_of_step", "CIOQ voters that became waiting by the "
     "signature rule"),
    ("CIOQ_SIG", "cioq_ev.sig and rx_ev.cioq_on_peer", "Voters' blocks whose CIOQ signature "
     "differs, and status cells whose cioq_on differs from this node's"),
    ("CIOQ_EMPTY_GRANT", "slot_sel cioq_empty", "CIOQ grants not masked that found no eligible "
     "cell"),
]


# Schedule table windows, one word per frame position or BvN entry. The frame fields keep their
# release 1.0 names, and the BvN fields carry the BVN_ prefix.
TABLES = [("TABLE0", 0x2000), ("TABLE1", 0x3000)]
TABLE_FIELDS = [("OUT", 0, 5, "Frame table: output node of the frame position"),
                ("VALID", 8, 1, "Frame table: the frame position has an entry"),
                ("BVN_WCODE", 0, 16, "BvN table: weight of the entry less one"),
                ("BVN_OUT", 16, 5, "BvN table: output node of this node in the permutation"),
                ("BVN_VALID", 21, 1, "BvN table: the permutation has an output at this node"),
                ("BVN_ID", 22, 10, "BvN table: number of the permutation, the same at every node")]


def reset_word(fields):
    value = 0
    for _, lsb, _, reset, _ in fields:
        value |= (reset or 0) << lsb
    return value


def build_dependent(fields):
    return any(reset is None for _, _, _, reset, _ in fields)


def sv_package():
    out = [f"// Generated by {COMMAND}. Do not edit.", "package lbs_reg_pkg;", ""]
    out.append("  // Register addresses")
    for name, addr, _, _, _ in REGISTERS:
        out.append(f"  localparam logic [15:0] LBS_REG_{name} = 16'h{addr:04x};")
    out += ["", "  // Reset values, for registers whose reset does not depend on the build"]
    for name, _, _, _, fields in REGISTERS:
        if not build_dependent(fields):
            out.append(f"  localparam logic [31:0] LBS_RST_{name} = 32'h{reset_word(fields):08x};")
    out += ["", "  // Field positions and widths"]
    for name, _, _, _, fields in REGISTERS:
        for field, lsb, width, _, _ in fields:
            out.append(f"  localparam int unsigned LBS_{name}_{field}_LSB = {lsb};")
            out.append(f"  localparam int unsigned LBS_{name}_{field}_W = {width};")
    out += ["", "  // Register list: kind 0 RO, 1 RW, 2 WO, 3 W1C; mask of the defined bits; reset",
            "  // value and whether it depends on the build"]
    kinds = {"ro": 0, "rw": 1, "wo": 2, "w1c": 3}
    count = len(REGISTERS)
    out.append(f"  localparam int unsigned LBS_NUM_REGS = {count};")
    def array(kind, name, values):
        body = ",\n".join(f"      {value}" for value in values)
        return f"  localparam {kind} {name}[{count}] = '{{\n{body}\n  }};"
    out.append(array("logic [15:0]", "LBS_REG_ADDRS", [f"16'h{r[1]:04x}" for r in REGISTERS]))
    out.append(array("int unsigned", "LBS_REG_KINDS", [str(kinds[r[2]]) for r in REGISTERS]))
    masks = []
    for r in REGISTERS:
        mask = 0
        for _, lsb, width, _, _ in r[4]:
            mask |= ((1 << width) - 1) << lsb
        masks.append(f"32'h{mask:08x}")
    out.append(array("logic [31:0]", "LBS_REG_MASKS", masks))
    out.append(array("logic [31:0]", "LBS_REG_RESETS",
                     [f"32'h{reset_word(r[4]):08x}" for r in REGISTERS]))
    out.append(array("bit", "LBS_REG_BUILD_DEP",
                     ["1'b1" if build_dependent(r[4]) else "1'b0" for r in REGISTERS]))
    out += ["", "  // Counters, one word each from LBS_CNT_BASE"]
    out.append(f"  localparam logic [15:0] LBS_CNT_BASE = 16'h{COUNTER_BASE:04x};")
    out.append(f"  localparam int unsigned LBS_NUM_COUNTERS = {len(COUNTERS)};")
    for index, (name, _, _) in enumerate(COUNTERS):
        out.append(f"  localparam int unsigned LBS_CNT_{name} = {index};")
    out += ["", "  // Interrupt causes"]
    out.append(f"  localparam int unsigned LBS_NUM_CAUSES = {len(CAUSES)};")
    for index, (name, _) in enumerate(CAUSES):
        out.append(f"  localparam int unsigned LBS_IRQ_{name} = {index};")
    out += ["", "  // Schedule table windows"]
    for name, addr in TABLES:
        out.append(f"  localparam logic [15:0] LBS_{name}_BASE = 16'h{addr:04x};")
    for field, lsb, width, _ in TABLE_FIELDS:
        out.append(f"  localparam int unsigned LBS_TABLE_{field}_LSB = {lsb};")
        out.append(f"  localparam int unsigned LBS_TABLE_{field}_W = {width};")
    out += ["", "endpackage", ""]
    return "\n".join(out)


def c_header():
    out = [f"/* Generated by {COMMAND}. Do not edit. */", "#ifndef LBS_REGS_H",
           "#define LBS_REGS_H", "", "/* Register offsets */"]
    for name, addr, _, _, _ in REGISTERS:
        out.append(f"#define LBS_REG_{name} 0x{addr:04x}u")
    out += ["", "/* Fields */"]
    for name, _, _, _, fields in REGISTERS:
        for field, lsb, width, _, _ in fields:
            mask = ((1 << width) - 1) << lsb
            out.append(f"#define LBS_{name}_{field}_SHIFT {lsb}u")
            out.append(f"#define LBS_{name}_{field}_MASK 0x{mask:08x}u")
    out += ["", "/* Counters: LBS_REG_CNT(index) is the offset of a counter */",
            f"#define LBS_CNT_BASE 0x{COUNTER_BASE:04x}u",
            "#define LBS_REG_CNT(index) (LBS_CNT_BASE + 4u * (index))",
            f"#define LBS_NUM_COUNTERS {len(COUNTERS)}u"]
    for index, (name, _, _) in enumerate(COUNTERS):
        out.append(f"#define LBS_CNT_{name} {index}u")
    out += ["", "/* Interrupt causes, bit numbers of IRQ_STATUS and IRQ_ENABLE */"]
    for index, (name, _) in enumerate(CAUSES):
        out.append(f"#define LBS_IRQ_{name} {index}u")
    out += ["", "/* Schedule table windows: LBS_TABLEn_BASE + 4 * frame position */"]
    for name, addr in TABLES:
        out.append(f"#define LBS_{name}_BASE 0x{addr:04x}u")
    for field, lsb, width, _ in TABLE_FIELDS:
        out.append(f"#define LBS_TABLE_{field}_SHIFT {lsb}u")
        out.append(f"#define LBS_TABLE_{field}_MASK 0x{((1 << width) - 1) << lsb:08x}u")
    out += ["", "#endif", ""]
    return "\n".join(out)


def rst_table(header, rows, widths):
    out = [".. list-table::", "   :header-rows: 1", f"   :widths: {' '.join(map(str, widths))}",
           ""]
    for row in [header] + rows:
        out.append(f"   * - {row[0]}")
        out += [f"     - {cell}" for cell in row[1:]]
    return out + [""]


ACCESS = {"ro": "RO", "rw": "RW", "wo": "WO", "w1c": "W1C"}


def wrap(lines):
    wrapped = []
    for line in lines:
        indent = "  " if line.startswith("* ") else ""
        wrapped += textwrap.wrap(line, 100, subsequent_indent=indent) or [""]
    return wrapped


def rst_doc():
    out = [f".. Generated by {COMMAND}. Do not edit.", "", "Register map", "~~~~~~~~~~~~", "",
           "All registers are 32 bits at word-aligned byte addresses. Bits not listed read 0 and "
           "are ignored on writes. Byte strobes are honoured on RW registers and ignored on the "
           "others. A read or write of an address not in the map gets PSLVERR, and a read returns "
           "0. Writes to RO registers are ignored, and WO registers and the table windows read 0. "
           "The table windows hold as many words as the build's largest frame.", "",
           "The cycles in which reads sample and writes take effect are given under "
           "`Register port`_.", "",
           "A refused write gets PSLVERR, changes nothing and counts in ``CNT_WRITE_REFUSED``. "
           "These writes are refused:", "",
           "* a write to the window of the table that ``TABLE_STATUS`` shows as active, while "
           "``ACTIVE_VALID`` is set;",
           "* a write of ``TABLEn_CFG``, ``TABLEn_BVN`` or ``TABLEn_EXCL`` of that table, while "
           "``ACTIVE_VALID`` is set and ``TABLE_STATUS.MODE`` is 1 (BvN) or 2 (CIOQ);",
           "* ``VOQ_FLUSH``, ``FENCE_SET`` and ``FENCE_CLEAR`` while ``NODE_STATUS.INIT_DONE`` "
           "is 0;",
           "* an arm, that is a write of ``SWITCH_CFG`` with byte 3 enabled and ``ARMED`` set, "
           "unless the node is in service, no switch is pending (``ARMED`` reads 0 and no earlier "
           "arm is waiting), ``LEN`` is allowed, and ``SWITCH_FRAME`` is at least two frames "
           "ahead of the current frame in the modular comparison of frame numbers. ``LEN`` is "
           "allowed when it is a multiple of N from N to the largest frame, or a multiple of N "
           "above the largest frame and at most 65,536 that equals ``TABLEn_BVN.FRAME`` of a "
           "table n with ``MODE`` = 1 or 2, its ``READY`` bit set in ``TABLE_STATUS`` and the "
           "arm's ``EPOCH``.", "",
           "An accepted write to the window of table n, and every write of ``TABLEn_CFG``, "
           "``TABLEn_BVN`` or ``TABLEn_EXCL``, clears the check of table n, and a write of "
           "``TABLEn_CFG`` with ``READY`` = 1 and ``MODE`` = 1 starts it (see `BvN tables`_). "
           "The table windows take the whole written word in every mode, and the fields of both "
           "word formats are listed below. A CIOQ bank uses no words. It is ready while its "
           "``READY`` bit is set, ``CIOQ_STATUS.ACTIVE`` reads 1 and ``TABLEn_BVN.FRAME`` is a "
           "multiple of N from 64 N to 65,536. A bank with ``MODE`` = 3 is never ready.", "",
           "A write of ``SWITCH_CFG`` without an arm only stores ``LEN`` and ``EPOCH``. An "
           "accepted arm hands ``SWITCH_FRAME``, ``EPOCH`` and ``LEN`` to the datapath. "
           "``CTRL.MASTER`` reads 0 while the node is in service, so it is cleared when the node "
           "enters service. A read of ``SLOT_LO`` captures the upper slot bits for the next read "
           "of ``SLOT_HI``.", ""]
    out = wrap(out)
    rows = []
    for name, addr, access, desc, fields in REGISTERS:
        reset = "build" if build_dependent(fields) else f"0x{reset_word(fields):08X}"
        reset = RESET_REFERENCES.get(name, reset)
        rows.append([f"0x{addr:04X}", f"``{name}``", ACCESS[access], reset, desc])
    rows.append([f"0x{COUNTER_BASE:04X}", "``CNT_*``", "RO", "0x00000000",
                 "Counters, one word each (table below)"])
    for name, addr in TABLES:
        rows.append([f"0x{addr:04X}", f"``{name}``", "WO", "",
                     "Schedule table window, one word per frame position or BvN entry"])
    out += rst_table(["Address", "Register", "Access", "Reset", "Description"], rows,
                     [10, 22, 8, 12, 48])
    out += ["Fields", "~~~~~~", ""]
    rows = []
    for name, _, _, _, fields in REGISTERS:
        for field, lsb, width, reset, desc in fields:
            bits = f"{lsb}" if width == 1 else f"{lsb + width - 1}:{lsb}"
            value = "build" if reset is None else f"{reset:#x}"
            value = RESET_REFERENCES.get(name, value)
            rows.append([f"``{name}``", f"``{field}``", bits, value, desc])
    for field, lsb, width, desc in TABLE_FIELDS:
        bits = f"{lsb}" if width == 1 else f"{lsb + width - 1}:{lsb}"
        rows.append(["``TABLE0``, ``TABLE1``", f"``{field}``", bits, "", desc])
    out += rst_table(["Register", "Field", "Bits", "Reset", "Description"], rows,
                     [22, 18, 8, 10, 42])
    out += ["Counters", "~~~~~~~~", ""]
    rows = [[f"0x{COUNTER_BASE + 4 * i:04X}", f"``CNT_{name}``", desc]
            for i, (name, _, desc) in enumerate(COUNTERS)]
    out += rst_table(["Address", "Counter", "Counts"], rows, [12, 30, 58])
    out += ["Interrupt causes", "~~~~~~~~~~~~~~~~", ""]
    rows = [[str(i), f"``{name}``", desc] for i, (name, desc) in enumerate(CAUSES)]
    out += rst_table(["Bit", "Cause", "Set by"], rows, [8, 30, 62])
    return "\n".join(out)


def check_table():
    addresses = [r[1] for r in REGISTERS]
    assert addresses == sorted(addresses) and len(set(addresses)) == len(addresses), "addresses"
    for name, _, _, _, fields in REGISTERS:
        used = 0
        for field, lsb, width, reset, _ in fields:
            mask = ((1 << width) - 1) << lsb
            assert lsb + width <= 32 and not used & mask, f"{name}.{field} overlaps or overflows"
            assert reset is None or reset < (1 << width), f"{name}.{field} reset"
            used |= mask
    for fields in (TABLE_FIELDS[:2], TABLE_FIELDS[2:]):
        used = 0
        for field, lsb, width, _ in fields:
            mask = ((1 << width) - 1) << lsb
            assert lsb + width <= 32 and not used & mask, f"table word {field}"
            used |= mask


OUTPUTS = {
    "rtl/lbs_reg_pkg.sv": sv_package,
    "sw/lbs_regs.h": c_header,
    "doc/registers.rst": rst_doc,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=".", help="folder that receives rtl/, sw/ and doc/")
    args = parser.parse_args()
    check_table()
    for path, make in OUTPUTS.items():
        target = Path(args.out) / path
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text(make())
    return 0


if __name__ == "__main__":
    sys.exit(main())
