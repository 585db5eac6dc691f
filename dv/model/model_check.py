import ctypes
import sys
import tempfile

import numpy as np

from numerics import as_ptr, build_model, np_compress, pack_re, unpack_re

U32 = ctypes.c_uint32
U8 = ctypes.c_uint8
INT = ctypes.c_int
PTR = ctypes.c_void_p

DL, UL = 0, 1
RX_ACCEPT, RX_ING_DROP, RX_NOT_FOR_US, RX_MALFORMED, RX_MALFORMED_STREAM, RX_HELD = range(6)
SECT_ACCEPT, SECT_SLOT, SECT_LATE, SECT_RANGE, SECT_OVERLAP, SECT_FULL = range(6)
UP_KEPT, UP_EARLY, UP_LATE, UP_DUPLICATE = range(4)
COMMIT_NONE, COMMIT_APPLIED, COMMIT_LATE = range(3)

C_NOT_FOR_US, C_MALFORMED = 2, 7
C_DL_REJ_RANGE, C_UL_REJ_RANGE = 20, 21
C_DL_REJ = {SECT_SLOT: 8, SECT_LATE: 9, SECT_OVERLAP: 10, SECT_FULL: 11}
C_UL_REJ_LATE = 13
C_DL_STREAM, C_UL_STREAM = 32, 96
CD_MALFORMED, CD_SEQ_GAP_C, CD_SEQ_GAP_U, CD_EARLY, CD_LATE, CD_DUPLICATE, CD_MISSING, CD_UNSCHEDULED = range(8)
CU_MALFORMED, CU_TX_DROP_GRANT = 0, 2
C_UL_SYM_DISCARD = 23

PERIOD = 1572864000
OPEN_NS, CLOSE_NS, PLAYOUT_NS = 125000, 40000, 30000
ETHERTYPE = 0x88B5
DA, SA = 0x0200000000AA, 0x0200000000BB


# CONFIGURATION WORDS, IN REGISTER-MAP ORDER
CW = ["CAR0", "CAR1", "DL_OPEN", "DL_CLOSE", "DL_PLAYOUT", "UL_OPEN", "UL_CLOSE", "UL_TXWIN", "UL_GUARD",
      "RATE", "BUCKET", "ETH_TYPE", "ETH_MTU", "DA_LO", "DA_HI", "SA_LO", "SA_HI"]
CW_RESET = [0x09081000, 0x09081000, 125000, 40000, 30000, 125000, 0, 55000, 2000, 20000, 18000,
            0x88B5, 1500, 0, 0, 0, 0]
RSN_PENDING = 14
STAGED = -1


class CfgRegs(ctypes.Structure):
    _fields_ = [("active", U32 * 17), ("staged", U32 * 17), ("pending", INT * 2), ("reason", ctypes.c_uint),
                ("irq", U32)]


def car_word(prb, layers, mant, ant=8):
    return prb | (layers << 10) | (ant << 16) | (mant << 24)


# BINDINGS
def bind(model):
    sigs = {
        "gfh_model_new": ([], PTR),
        "gfh_model_reset": ([PTR], None),
        "gfh_model_set_locked": ([PTR, INT], None),
        "gfh_model_hold_sections": ([PTR, INT], None),
        "gfh_model_cfg_carrier": ([PTR, INT, INT, INT, INT, INT], None),
        "gfh_model_cfg_windows": ([PTR] + [U32] * 7, None),
        "gfh_model_cfg_eth": ([PTR, ctypes.c_uint, INT, ctypes.c_uint, INT, ctypes.c_uint64, ctypes.c_uint64], None),
        "gfh_model_cons_slot": ([PTR, INT, U32], None),
        "gfh_model_ul_time": ([PTR, U32], None),
        "gfh_sym_at": ([U32], U32),
        "gfh_model_weight_write": ([PTR, INT, INT, INT, INT, U32], INT),
        "gfh_model_weight_read": ([PTR, INT, INT, INT, INT], U32),
        "gfh_model_weight_commit": ([PTR, INT, U32], INT),
        "gfh_model_boundary": ([PTR, INT, U32], INT),
        "gfh_model_weight_row": ([PTR, INT, INT, INT, ctypes.POINTER(U32)], None),
        "gfh_model_rx_frame": ([PTR, ctypes.POINTER(U8), INT, U32], INT),
        "gfh_model_section_add": ([PTR, INT, INT, U32, INT, INT, INT, INT, INT, INT, INT, U32], INT),
        "gfh_model_uplane_prb": ([PTR, INT, U32, INT, U32, ctypes.POINTER(U32)], INT),
        "gfh_model_dl_rebase": ([PTR, U32], None),
        "gfh_model_dl_play": ([PTR, U32], INT),
        "gfh_model_dl_done": ([PTR, U32], None),
        "gfh_model_dl_head": ([PTR], INT),
        "gfh_model_dl_beat": ([PTR, INT, U32, INT, ctypes.POINTER(U32), ctypes.POINTER(ctypes.c_uint), ctypes.POINTER(INT)], INT),
        "gfh_model_ul_rx_beat": ([PTR, INT, U32, INT, ctypes.POINTER(U32)], None),
        "gfh_model_ul_packets": ([PTR, INT], INT),
        "gfh_model_ul_rx_first": ([PTR, INT, U32, ctypes.c_int64], INT),
        "gfh_model_ul_step": ([PTR, ctypes.c_int64], None),
        "gfh_model_ul_packet_info": ([PTR, INT, INT] + [ctypes.POINTER(U32)] + [ctypes.POINTER(INT)] * 4
                                     + [ctypes.POINTER(U32)], INT),
        "gfh_model_ul_packet_frame": ([PTR, INT, INT, INT, ctypes.POINTER(U8), INT], INT),
        "gfh_model_ul_packet_length": ([PTR, INT, INT], INT),
        "gfh_model_ul_remake": ([PTR, INT, U32], None),
        "gfh_model_ul_late_reject": ([PTR, INT, U32, INT, INT, INT], INT),
        "gfh_model_cfg_bucket": ([PTR, U32], None),
        "gfh_model_ul_meet_bucket": ([PTR, INT, INT], INT),
        "gfh_model_counter": ([PTR, INT], U32),
        "gfh_air_time": ([U32], U32),
        "gfh_cfg_check": ([ctypes.POINTER(U32)], INT),
        "gfh_cfg_load": ([ctypes.POINTER(U32), ctypes.POINTER(U32), ctypes.POINTER(U32)], None),
        "gfh_cfg_reset": ([ctypes.POINTER(CfgRegs)], None),
        "gfh_cfg_write": ([ctypes.POINTER(CfgRegs), INT, U32, INT, U32], INT),
        "gfh_cfg_slot": ([ctypes.POINTER(CfgRegs), U32], None),
        "gfh_cfg_status": ([ctypes.POINTER(CfgRegs)], U32),
        "gfh_tod_pos": ([ctypes.c_uint64, U32], U32),
        "gfh_model_change_seen": ([U32, U32], INT),
        "gfh_model_queue_take": ([U32, U32], U32),
    }
    for name, (args, res) in sigs.items():
        fn = getattr(model, name)
        fn.argtypes = args
        fn.restype = res


class Check:
    def __init__(self):
        self.failures = []
        self.count = 0

    def eq(self, what, got, expected):
        self.count += 1
        if got != expected:
            self.failures.append(f"{what}: got {got}, expected {expected}")


# FRAMES
def header(msg_type, stream, seq, slot, start_sym, num_sym, section, start_prb, num_prb, width, beam=0):
    frame = slot // 20
    subframe = (slot % 20) // 2
    return bytes([
        0x10 | msg_type, ((stream // 4) << 2) | (stream % 4), seq & 0xFF, frame,
        (subframe << 4) | (slot % 2), (start_sym << 4) | num_sym, section >> 8, section & 0xFF,
        start_prb >> 8, start_prb & 0xFF, num_prb >> 8, num_prb & 0xFF, width, 0, beam >> 8, beam & 0xFF,
    ])


def ethernet(hdr, payload=b"", vlan=None, ethertype=ETHERTYPE):
    frame = DA.to_bytes(6, "big") + SA.to_bytes(6, "big")
    if vlan is not None:
        frame += b"\x81\x00" + vlan.to_bytes(2, "big")
    frame += ethertype.to_bytes(2, "big") + hdr + payload
    return frame + bytes(max(0, 60 - len(frame)))


def rx(model, m, frame, arrival):
    buf = (U8 * len(frame)).from_buffer_copy(frame)
    return model.gfh_model_rx_frame(m, buf, len(frame), arrival)


def air(model, sym):
    return model.gfh_air_time(sym)


# REFERENCE ARITHMETIC
def ref_beamform(x, w):
    # x: (layer,) complex ints, w: (layer, ant) complex ints -> (ant,) complex ints
    out = []
    for a in range(w.shape[1]):
        acc_r = sum(int(x[l].real) * int(w[l, a].real) - int(x[l].imag) * int(w[l, a].imag) for l in range(len(x)))
        acc_i = sum(int(x[l].real) * int(w[l, a].imag) + int(x[l].imag) * int(w[l, a].real) for l in range(len(x)))
        r = min(max((acc_r + (1 << 14)) >> 15, -32768), 32767)
        i = min(max((acc_i + (1 << 14)) >> 15, -32768), 32767)
        out.append(complex(r, i))
    return out


def random_cint(rng, n):
    return rng.integers(-32768, 32768, n) + 1j * rng.integers(-32768, 32768, n)


# CASES
def check_receive(model, m, c):
    model.gfh_model_reset(m)
    model.gfh_model_cfg_eth(m, ETHERTYPE, 0, 0, 0, DA, SA)
    model.gfh_model_cfg_carrier(m, 0, 273, 2, 9, -1)
    slot = 100
    hdr = header(0, 0, 0, slot, 0, 14, 5, 0, 273, 9, 17)
    c.eq("other Ethertype", rx(model, m, ethernet(hdr, ethertype=0x0800), 0), RX_NOT_FOR_US)
    c.eq("not-for-us counted", model.gfh_model_counter(m, C_NOT_FOR_US), 1)
    bad = bytearray(hdr)
    bad[1] |= 0x80
    c.eq("stream reserved bit", rx(model, m, ethernet(bytes(bad)), 0), RX_MALFORMED)
    c.eq("UL U-plane received", rx(model, m, ethernet(header(3, 0, 0, slot, 0, 1, 5, 0, 1, 9)), 0), RX_MALFORMED)
    c.eq("global malformed counted", model.gfh_model_counter(m, C_MALFORMED), 2)
    bad = bytearray(hdr)
    bad[0] = 0x20
    c.eq("version 2", rx(model, m, ethernet(bytes(bad)), 0), RX_MALFORMED_STREAM)
    c.eq("length one over", rx(model, m, ethernet(hdr) + b"\x00", 0), RX_MALFORMED_STREAM)
    c.eq("width not the carrier's", rx(model, m, ethernet(header(0, 0, 0, slot, 0, 14, 5, 0, 273, 10)), 0), RX_MALFORMED_STREAM)
    c.eq("range past the carrier", rx(model, m, ethernet(header(0, 0, 0, slot, 0, 14, 5, 200, 74, 9)), 0), RX_MALFORMED_STREAM)
    c.eq("U-plane over one symbol", rx(model, m, ethernet(header(2, 0, 0, slot, 0, 2, 5, 0, 1, 9), bytes(28)), 0), RX_MALFORMED_STREAM)
    c.eq("per-stream malformed counted", model.gfh_model_counter(m, C_DL_STREAM + CD_MALFORMED), 5)
    c.eq("UL C-plane malformed", rx(model, m, ethernet(header(1, 1, 0, slot, 0, 15, 5, 0, 1, 9)), 0), RX_MALFORMED_STREAM)
    c.eq("UL malformed counted", model.gfh_model_counter(m, C_UL_STREAM + 4 * 1 + CU_MALFORMED), 1)
    c.eq("layer past the carrier", rx(model, m, ethernet(header(0, 2, 0, slot, 0, 14, 5, 0, 273, 9)), 0), RX_NOT_FOR_US)
    c.eq("carrier disabled", rx(model, m, ethernet(header(0, 4, 0, slot, 0, 14, 5, 0, 273, 9)), 0), RX_NOT_FOR_US)
    c.eq("too long", rx(model, m, bytes(9023), 0), RX_ING_DROP)

    # sequence gaps per stream and plane
    for seq in (5, 6, 10, 10):
        rx(model, m, ethernet(header(0, 1, seq, slot, 0, 1, seq, 0, 1, 9)), 0)
    c.eq("C-plane sequence gap", model.gfh_model_counter(m, C_DL_STREAM + 8 + CD_SEQ_GAP_C), 3 + 255)
    c.eq("U-plane untouched", model.gfh_model_counter(m, C_DL_STREAM + 8 + CD_SEQ_GAP_U), 0)

    # slot boundary of a configuration change
    model.gfh_model_cfg_carrier(m, 0, 273, 2, 12, 200)
    c.eq("old width before eff_slot", rx(model, m, ethernet(header(0, 0, 0, 199, 0, 1, 1, 0, 1, 9)), 0), RX_ACCEPT)
    c.eq("new width from eff_slot", rx(model, m, ethernet(header(0, 0, 1, 200, 0, 1, 1, 0, 1, 12)), 0), RX_ACCEPT)
    c.eq("old width after eff_slot", rx(model, m, ethernet(header(0, 0, 2, 200, 0, 1, 1, 0, 1, 9)), 0), RX_MALFORMED_STREAM)


def check_sections(model, m, c):
    model.gfh_model_reset(m)
    model.gfh_model_cfg_carrier(m, 0, 273, 4, 9, -1)
    model.gfh_model_cfg_windows(m, OPEN_NS, CLOSE_NS, PLAYOUT_NS, OPEN_NS, CLOSE_NS, 0, 0)
    open_cyc, close_cyc = OPEN_NS * 384 // 625, CLOSE_NS * 384 // 625
    slot = 5119  # the next slot is 0, across the wrap
    first = air(model, 0 * 14 + 0)
    add = model.gfh_model_section_add
    c.eq("unlocked", add(m, DL, 0, 0, 0, 14, 1, 0, 10, 9, 3, first - close_cyc), SECT_SLOT)
    model.gfh_model_set_locked(m, 1)
    model.gfh_model_cons_slot(m, DL, slot)
    c.eq("slot after next", add(m, DL, 0, 1, 0, 14, 1, 0, 10, 9, 3, 0), SECT_SLOT)
    c.eq("before open", add(m, DL, 0, 0, 0, 14, 1, 0, 10, 9, 3, (first - open_cyc - 1) % PERIOD), SECT_SLOT)
    c.eq("after close", add(m, DL, 0, 0, 0, 14, 1, 0, 10, 9, 3, (first - close_cyc + 1) % PERIOD), SECT_LATE)
    c.eq("at close", add(m, DL, 0, 0, 0, 14, 1, 0, 10, 9, 3, (first - close_cyc) % PERIOD), SECT_ACCEPT)
    c.eq("at open", add(m, DL, 0, 0, 0, 1, 2, 10, 5, 9, 3, (first - open_cyc) % PERIOD), SECT_ACCEPT)
    c.eq("overlap in a later symbol", add(m, DL, 0, 0, 13, 1, 3, 9, 1, 9, 3, (air(model, 13) - open_cyc) % PERIOD), SECT_OVERLAP)
    c.eq("other stream", add(m, DL, 1, 0, 0, 14, 4, 0, 10, 9, 3, (first - open_cyc) % PERIOD), SECT_ACCEPT)
    c.eq("range", add(m, DL, 1, 0, 0, 1, 4, 270, 4, 9, 3, (first - open_cyc) % PERIOD), SECT_RANGE)
    arrival = (air(model, 5) - open_cyc) % PERIOD
    for i in range(63):
        add(m, DL, 2, 0, 5, 1, i, i, 1, 9, 3, arrival)
    c.eq("64th section", add(m, DL, 2, 0, 5, 1, 99, 100, 1, 9, 3, arrival), SECT_ACCEPT)
    c.eq("64th section again", add(m, DL, 2, 0, 5, 1, 99, 100, 1, 9, 3, arrival), SECT_OVERLAP)
    c.eq("64 sections in the layer-symbol", add(m, DL, 2, 0, 5, 1, 97, 150, 1, 9, 3, arrival), SECT_FULL)
    c.eq("65th section", add(m, DL, 2, 0, 4, 2, 98, 200, 1, 9, 3, (air(model, 4) - open_cyc) % PERIOD), SECT_FULL)
    c.eq("rejects counted", [model.gfh_model_counter(m, C_DL_REJ[k]) for k in (SECT_SLOT, SECT_LATE, SECT_OVERLAP, SECT_FULL)], [3, 1, 2, 2])

    # moving the consumer on empties the old slot
    model.gfh_model_cons_slot(m, DL, 1)
    c.eq("slot retired", add(m, DL, 0, 0, 0, 1, 9, 0, 1, 9, 3, (first - open_cyc) % PERIOD), SECT_SLOT)

    # uplink consumer: slot of the air symbol that ended last, following a step either way
    c.eq("symbol at its air time", [model.gfh_sym_at(air(model, n)) for n in (0, 1, 14, 71679)], [0, 1, 14, 71679])
    c.eq("symbol just before the next", model.gfh_sym_at((air(model, 15) - 1) % PERIOD), 14)
    x = 40
    in_window = (air(model, x * 14) - open_cyc) % PERIOD
    model.gfh_model_cfg_windows(m, OPEN_NS, CLOSE_NS, PLAYOUT_NS, 10**6, CLOSE_NS, 0, 0)
    model.gfh_model_ul_time(m, air(model, (x - 1) * 14 + 1))
    c.eq("UL slot after next", add(m, UL, 0, x + 1, 0, 1, 1, 0, 1, 9, 3, in_window), SECT_SLOT)
    model.gfh_model_ul_time(m, (air(model, (x - 1) * 14 + 1) - 1) % PERIOD)
    c.eq("UL consumer still before symbol 0 ended", add(m, UL, 0, x, 0, 1, 1, 0, 1, 9, 3, in_window), SECT_SLOT)
    model.gfh_model_ul_time(m, air(model, (x - 1) * 14 + 1))
    c.eq("UL next slot", add(m, UL, 0, x, 0, 1, 2, 0, 1, 9, 3, in_window), SECT_ACCEPT)
    model.gfh_model_ul_time(m, (air(model, (x - 1) * 14) - 9000) % PERIOD)
    c.eq("UL backward step, held section", add(m, UL, 0, x, 0, 1, 3, 1, 1, 9, 3, in_window), SECT_SLOT)
    model.gfh_model_ul_time(m, air(model, (x - 1) * 14 + 1))
    c.eq("UL section emptied by the step", add(m, UL, 0, x, 0, 1, 4, 0, 1, 9, 3, in_window), SECT_ACCEPT)

    # UL late test at the queue exit: a forward step has ended symbol 4 of x
    model.gfh_model_ul_time(m, (air(model, x * 14 + 5) - 1) % PERIOD)
    c.eq("UL first symbol still on air", add(m, UL, 1, x, 4, 1, 5, 0, 1, 9, 3, in_window), SECT_ACCEPT)
    model.gfh_model_ul_time(m, air(model, x * 14 + 5))
    c.eq("UL first symbol ended", add(m, UL, 1, x, 4, 1, 6, 1, 1, 9, 3, in_window), SECT_LATE)
    c.eq("UL earlier first symbol, later ones ahead", add(m, UL, 1, x, 2, 5, 7, 2, 1, 9, 3, in_window), SECT_LATE)
    c.eq("UL first symbol after the ended one", add(m, UL, 1, x, 5, 1, 8, 3, 1, 9, 3, in_window), SECT_ACCEPT)
    c.eq("UL next slot before the ended symbol number", add(m, UL, 1, x + 1, 0, 1, 9, 0, 1, 9, 3, in_window), SECT_ACCEPT)
    c.eq("UL late before range", add(m, UL, 1, x, 0, 1, 10, 270, 4, 9, 3, in_window), SECT_LATE)
    c.eq("UL late rejects counted", model.gfh_model_counter(m, C_UL_REJ_LATE), 3)


def check_layer_cut(model, m, c):
    model.gfh_model_reset(m)
    model.gfh_model_cfg_eth(m, ETHERTYPE, 0, 0, 0, DA, SA)
    model.gfh_model_cfg_carrier(m, 0, 273, 4, 9, -1)
    model.gfh_model_cfg_windows(m, OPEN_NS, CLOSE_NS, PLAYOUT_NS, OPEN_NS, CLOSE_NS, 0, 0)
    model.gfh_model_set_locked(m, 1)
    open_cyc = OPEN_NS * 384 // 625
    x = 300
    add = model.gfh_model_section_add
    in_window = (air(model, x * 14) - open_cyc) % PERIOD
    model.gfh_model_cons_slot(m, DL, x - 1)
    model.gfh_model_ul_time(m, air(model, (x - 1) * 14 + 1))

    # a section held at the receive checks meets the change as it leaves its queue
    model.gfh_model_hold_sections(m, 1)
    c.eq("layer 3 held", rx(model, m, ethernet(header(0, 3, 0, x, 0, 14, 1, 0, 10, 9, 3)), in_window), RX_HELD)
    model.gfh_model_hold_sections(m, 0)
    model.gfh_model_cfg_carrier(m, 0, 273, 3, 9, x)
    c.eq("removed layer", add(m, DL, 3, x, 0, 14, 1, 0, 10, 9, 3, in_window), SECT_RANGE)
    c.eq("remaining layer", add(m, DL, 2, x, 0, 14, 2, 0, 10, 9, 3, in_window), SECT_ACCEPT)
    c.eq("removed layer, slot before the change", add(m, DL, 3, x - 1, 13, 1, 3, 0, 10, 9, 3, (air(model, x * 14 - 1) - open_cyc) % PERIOD), SECT_ACCEPT)
    c.eq("removed layer, uplink", add(m, UL, 3, x, 0, 1, 4, 0, 10, 9, 3, in_window), SECT_RANGE)
    c.eq("range rejects counted", [model.gfh_model_counter(m, i) for i in (C_DL_REJ_RANGE, C_UL_REJ_RANGE)], [1, 1])

    # the receive checks drop a message for the removed layer once the change applies
    c.eq("removed layer at the receive checks", rx(model, m, ethernet(header(0, 3, 1, x, 0, 14, 6, 20, 10, 9, 3)), in_window), RX_NOT_FOR_US)
    model.gfh_model_cfg_carrier(m, 0, 273, 1, 9, x + 1)
    model.gfh_model_cons_slot(m, DL, x)
    c.eq("three layers removed", [add(m, DL, s, x + 1, 0, 1, 8, 0, 1, 9, 3, (air(model, (x + 1) * 14) - open_cyc) % PERIOD) for s in range(4)],
         [SECT_ACCEPT, SECT_RANGE, SECT_RANGE, SECT_RANGE])
def check_width_queue(model, m, c):
    model.gfh_model_reset(m)
    model.gfh_model_cfg_eth(m, ETHERTYPE, 0, 0, 0, DA, SA)
    model.gfh_model_cfg_carrier(m, 0, 273, 4, 9, -1)
    model.gfh_model_cfg_windows(m, OPEN_NS, CLOSE_NS, PLAYOUT_NS, OPEN_NS, CLOSE_NS, 0, 0)
    model.gfh_model_set_locked(m, 1)
    open_cyc = OPEN_NS * 384 // 625
    x = 400
    add = model.gfh_model_section_add
    in_window = (air(model, x * 14) - open_cyc) % PERIOD
    model.gfh_model_cons_slot(m, DL, x - 1)
    model.gfh_model_ul_time(m, air(model, (x - 1) * 14 + 1))

    # the width is tested as a section enters the table, its range and layer again as it leaves
    model.gfh_model_hold_sections(m, 1)
    held = [rx(model, m, ethernet(header(0, 0, 0, x, 0, 1, 1, 0, 10, 9, 3)), in_window),
            rx(model, m, ethernet(header(0, 1, 0, x, 0, 1, 2, 263, 10, 9, 3)), in_window),
            rx(model, m, ethernet(header(1, 2, 0, x, 0, 1, 3, 0, 10, 9, 3)), in_window)]
    model.gfh_model_hold_sections(m, 0)
    c.eq("sections held with width 9", held, [RX_HELD] * 3)
    model.gfh_model_cfg_carrier(m, 0, 270, 4, 12, x)
    c.eq("width changed while queued", add(m, DL, 0, x, 0, 1, 1, 0, 10, 9, 3, in_window), SECT_ACCEPT)
    c.eq("width and size changed while queued", add(m, DL, 1, x, 0, 1, 2, 263, 10, 9, 3, in_window), SECT_RANGE)
    c.eq("width changed while queued, uplink", add(m, UL, 2, x, 0, 1, 3, 0, 10, 9, 3, in_window), SECT_ACCEPT)
    c.eq("old width not held", add(m, DL, 3, x, 0, 1, 4, 0, 10, 9, 3, in_window), SECT_RANGE)
    c.eq("new width not held", add(m, DL, 2, x, 0, 1, 5, 0, 10, 12, 3, in_window), SECT_ACCEPT)
    c.eq("held section taken once", add(m, DL, 0, x, 0, 1, 1, 0, 10, 9, 3, in_window), SECT_RANGE)
    c.eq("range rejects counted", [model.gfh_model_counter(m, i) for i in (C_DL_REJ_RANGE, C_UL_REJ_RANGE)], [3, 0])


def check_queue_take(model, c):
    pop = 1000
    seen = [model.gfh_model_change_seen(pop + offset + 1, pop) for offset in range(-3, 4)]
    c.eq("write against the pop, PREADY 3 before to 3 after", seen, [1, 1, 1, 0, 0, 0, 0])
    c.eq("take due in the cycle after PREADY", model.gfh_model_queue_take(pop - 1, pop), pop + 1)
    c.eq("take due in PREADY's cycle", model.gfh_model_queue_take(pop, pop), pop)
    c.eq("take due two cycles after PREADY", model.gfh_model_queue_take(pop - 2, pop), pop)
    c.eq("take across the period", model.gfh_model_queue_take(PERIOD - 1, 0), 1)
    c.eq("write across the period", model.gfh_model_change_seen(0, PERIOD - 2), 0)


def check_ring(model, m, c):
    model.gfh_model_reset(m)
    model.gfh_model_cfg_windows(m, OPEN_NS, CLOSE_NS, PLAYOUT_NS, 0, 0, 0, 0)
    open_cyc, close_cyc = OPEN_NS * 384 // 625, CLOSE_NS * 384 // 625
    re = (U32 * 12)(*range(12))
    up = model.gfh_model_uplane_prb
    head = 71678
    sym = 71679

    def at(s, offset):
        return (air(model, s) + offset) % PERIOD

    c.eq("unlocked", up(m, 0, sym, 0, at(sym, -close_cyc), re), UP_EARLY)
    model.gfh_model_set_locked(m, 1)
    c.eq("no head", up(m, 0, sym, 0, at(sym, -close_cyc), re), UP_EARLY)
    model.gfh_model_dl_rebase(m, head)
    c.eq("before open", up(m, 0, sym, 0, at(sym, -open_cyc - 1), re), UP_EARLY)
    c.eq("at open", up(m, 0, sym, 0, at(sym, -open_cyc), re), UP_KEPT)
    c.eq("after close", up(m, 0, sym, 1, at(sym, -close_cyc + 1), re), UP_LATE)
    c.eq("at close", up(m, 0, sym, 1, at(sym, -close_cyc), re), UP_KEPT)
    c.eq("duplicate", up(m, 0, sym, 1, at(sym, -close_cyc), re), UP_DUPLICATE)
    ahead = (head + 6) % 71680
    c.eq("slot still held", up(m, 3, ahead, 7, at(ahead, -close_cyc), re), UP_EARLY)
    model.gfh_model_dl_done(m, head)
    c.eq("slot free after release", up(m, 3, ahead, 7, at(ahead, -close_cyc), re), UP_KEPT)
    c.eq("counted", [model.gfh_model_counter(m, C_DL_STREAM + k) for k in (CD_EARLY, CD_LATE, CD_DUPLICATE)], [3, 1, 1])
    c.eq("stream 3 early", model.gfh_model_counter(m, C_DL_STREAM + 24 + CD_EARLY), 1)


def check_weights(model, m, c):
    model.gfh_model_reset(m)
    row = (U32 * 8)()

    def consumer_row(beam):
        model.gfh_model_weight_row(m, DL, 0, beam, row)
        return list(row)

    wr, commit, boundary = model.gfh_model_weight_write, model.gfh_model_weight_commit, model.gfh_model_boundary
    for a in range(8):
        wr(m, DL, 0, 17, a, 0xA0 + a)
    c.eq("uncommitted reads as zero", consumer_row(17), [0] * 8)
    c.eq("APB read of the shadow", model.gfh_model_weight_read(m, DL, 0, 17, 3), 0xA3)
    c.eq("commit A", commit(m, DL, 10), 0)
    c.eq("write while pending", wr(m, DL, 0, 17, 0, 1), 1)
    c.eq("commit while pending", commit(m, DL, 11), 1)
    c.eq("boundary before target", boundary(m, DL, 9), COMMIT_NONE)
    c.eq("boundary at target", boundary(m, DL, 10), COMMIT_APPLIED)
    c.eq("A active", consumer_row(17), [0xA0 + a for a in range(8)])
    for a in range(8):
        wr(m, DL, 0, 17, a, 0xB0 + a)
    commit(m, DL, 11)
    c.eq("late commit", boundary(m, DL, 12), COMMIT_LATE)
    wr(m, DL, 0, 17, 0, 0xC0)
    c.eq("A still active beside the shadow", consumer_row(17)[1], 0xB1)
    commit(m, DL, 13)
    boundary(m, DL, 13)
    c.eq("partial write merges into the selected row", consumer_row(17), [0xC0] + [0xB0 + a for a in range(1, 8)])
    commit(m, DL, 114)
    c.eq("target ahead", boundary(m, DL, 14), COMMIT_NONE)
    c.eq("target passed by up to half a period", boundary(m, DL, 114 + 2559), COMMIT_LATE)


def check_accepted_cut(model, m, c):
    model.gfh_model_reset(m)
    model.gfh_model_cfg_carrier(m, 0, 273, 4, 9, -1)
    model.gfh_model_cfg_carrier(m, 1, 10, 1, 9, -1)
    model.gfh_model_cfg_windows(m, OPEN_NS, CLOSE_NS, PLAYOUT_NS, 0, 0, 0, 0)
    model.gfh_model_set_locked(m, 1)
    open_cyc = OPEN_NS * 384 // 625
    x = 500
    add = model.gfh_model_section_add
    in_window = (air(model, x * 14) - open_cyc) % PERIOD
    model.gfh_model_dl_rebase(m, x * 14 - 1)
    c.eq("sections before the change", [add(m, DL, s, x, 0, 2, 1, 0, n, 9, 3, in_window) for s, n in ((0, 273), (3, 273), (4, 10))],
         [SECT_ACCEPT] * 3)

    # prb and layers cut, carrier 1 disabled, all after the sections were accepted
    model.gfh_model_cfg_carrier(m, 0, 200, 2, 9, x)
    model.gfh_model_cfg_carrier(m, 1, 0, 1, 9, x)
    model.gfh_model_dl_done(m, x * 14 - 1)
    model.gfh_model_dl_play(m, x * 14)
    missing = [model.gfh_model_counter(m, C_DL_STREAM + 8 * s + CD_MISSING) for s in (0, 3, 4)]
    c.eq("missing once played: 200 empty and 73 past prb, a removed layer, a disabled carrier", missing, [273, 273, 10])
    model.gfh_model_dl_done(m, x * 14)
    model.gfh_model_dl_rebase(m, x * 14 + 2)
    missing = [model.gfh_model_counter(m, C_DL_STREAM + 8 * s + CD_MISSING) for s in (0, 3, 4)]
    c.eq("missing once passed over, every layer of both carriers", missing, [546, 546, 20])


def check_step_playing(model, m, c):
    model.gfh_model_reset(m)
    model.gfh_model_cfg_carrier(m, 0, 273, 4, 9, -1)
    model.gfh_model_cfg_carrier(m, 1, 10, 1, 9, -1)
    model.gfh_model_cfg_windows(m, OPEN_NS, CLOSE_NS, PLAYOUT_NS, 0, 0, 0, 0)
    model.gfh_model_set_locked(m, 1)
    open_cyc = OPEN_NS * 384 // 625
    x = 600
    first = x * 14
    in_window = (air(model, first) - open_cyc) % PERIOD
    model.gfh_model_dl_rebase(m, first)
    added = [model.gfh_model_section_add(m, DL, s, x, 0, 14, 1, 0, n, 9, 3, in_window) for s, n in ((0, 10), (4, 5))]
    c.eq("sections of every symbol", added, [SECT_ACCEPT] * 2)

    def missing():
        return [model.gfh_model_counter(m, C_DL_STREAM + 8 * s + CD_MISSING) for s in (0, 4)]

    data = (U32 * 4)()
    user = ctypes.c_uint()
    last = INT()

    # forward step while symbol 1 plays: symbols 2 and 3 are passed over
    model.gfh_model_dl_play(m, first)
    model.gfh_model_dl_done(m, first)
    model.gfh_model_dl_play(m, first + 1)
    c.eq("missing of two played symbols", missing(), [20, 10])
    model.gfh_model_dl_rebase(m, first + 4)
    c.eq("forward step, the playing symbol not passed over", missing(), [40, 20])
    c.eq("playing symbol still expected whole", model.gfh_model_dl_beat(m, 0, first + 1, 273 * 24 - 1, data, ctypes.byref(user), ctypes.byref(last)), 1)
    model.gfh_model_dl_done(m, first + 1)
    c.eq("old symbol done after the step keeps the new head", model.gfh_model_dl_head(m), first + 4)

    # backward step while symbols 4 and 5 play: the head goes on after symbol 5 and nothing is passed over
    model.gfh_model_dl_play(m, first + 4)
    model.gfh_model_dl_play(m, first + 5)
    model.gfh_model_dl_rebase(m, first + 6)
    c.eq("backward step, both playing symbols not passed over", missing(), [60, 30])
    model.gfh_model_dl_done(m, first + 4)
    model.gfh_model_dl_done(m, first + 5)
    c.eq("head after the backward step", model.gfh_model_dl_head(m), first + 6)

    # a head set by a step and not yet started is passed over by the next step
    model.gfh_model_dl_rebase(m, first + 8)
    c.eq("step before the head started", missing(), [80, 40])

    # a symbol played and done before the step
    model.gfh_model_dl_play(m, first + 8)
    model.gfh_model_dl_done(m, first + 8)
    model.gfh_model_dl_rebase(m, first + 11)
    c.eq("step after the last symbol is done", missing(), [110, 55])

    # a step back past the last 6 symbols passes over nothing, and the symbol playing at it finishes
    model.gfh_model_dl_play(m, first + 11)
    model.gfh_model_dl_rebase(m, first + 2)
    model.gfh_model_dl_done(m, first + 11)
    c.eq("long backward step", (missing(), model.gfh_model_dl_head(m)), ([120, 60], first + 2))


def check_playout(model, m, c, rng):
    model.gfh_model_reset(m)
    model.gfh_model_cfg_carrier(m, 0, 2, 2, 9, -1)
    model.gfh_model_cfg_carrier(m, 1, 1, 4, 9, -1)
    model.gfh_model_cfg_windows(m, OPEN_NS, CLOSE_NS, PLAYOUT_NS, 0, 0, 0, 0)
    model.gfh_model_set_locked(m, 1)
    slot, k = 40, 3
    sym = slot * 14 + k
    close_cyc = CLOSE_NS * 384 // 625
    arrival = (air(model, sym) - close_cyc) % PERIOD
    model.gfh_model_dl_rebase(m, sym)

    weights = {b: random_cint(rng, 8) for b in (1, 2)}
    for b, w in weights.items():
        for a in range(8):
            model.gfh_model_weight_write(m, DL, 0, b, a, int(pack_re(w[a].real, w[a].imag)))
    model.gfh_model_weight_commit(m, DL, slot)
    model.gfh_model_boundary(m, DL, slot)
    c.eq("section of layer 0", model.gfh_model_section_add(m, DL, 0, slot, 0, 14, 1, 0, 2, 9, 1, (air(model, slot * 14) - 50000) % PERIOD), SECT_ACCEPT)
    c.eq("section of layer 1", model.gfh_model_section_add(m, DL, 1, slot, k, 1, 2, 1, 1, 9, 2, (air(model, sym) - 50000) % PERIOD), SECT_ACCEPT)

    samples = {}
    for stream, prb in ((0, 0), (1, 1), (1, 0), (4, 0)):
        x = random_cint(rng, 12)
        samples[(stream, prb)] = x
        re = (U32 * 12)(*[int(pack_re(v.real, v.imag)) for v in x])
        model.gfh_model_uplane_prb(m, stream, sym, prb, arrival, re)

    c.eq("beats of both carriers", model.gfh_model_dl_play(m, sym), 2 * 24 + 24)
    c.eq("missing", model.gfh_model_counter(m, C_DL_STREAM + 0 + CD_MISSING), 1)
    c.eq("unscheduled", model.gfh_model_counter(m, C_DL_STREAM + 8 + CD_UNSCHEDULED), 1)
    c.eq("carrier 1 unscheduled", model.gfh_model_counter(m, C_DL_STREAM + 32 + CD_UNSCHEDULED), 1)

    data = (U32 * 4)()
    user = ctypes.c_uint()
    last = INT()
    mismatches = 0
    for prb in range(2):
        for j in range(12):
            x = np.zeros(2, complex)
            w = np.zeros((2, 8), complex)
            if prb == 0:
                x[0], w[0] = samples[(0, 0)][j], weights[1]
            else:
                x[1], w[1] = samples[(1, 1)][j], weights[2]
            expected = ref_beamform(x, w)
            for h in range(2):
                beat = (prb * 12 + j) * 2 + h
                model.gfh_model_dl_beat(m, 0, sym, beat, data, ctypes.byref(user), ctypes.byref(last))
                got_i, got_q = unpack_re(np.array(list(data)))
                got = [complex(a, b) for a, b in zip(got_i, got_q)]
                if got != expected[4 * h : 4 * h + 4]:
                    mismatches += 1
                c.eq(f"tuser of beat {beat}", user.value, (k << 4) | (4 * h << 1))
                c.eq(f"tlast of beat {beat}", last.value, int(beat == 47))
    c.eq("radio beats differing from the reference", mismatches, 0)
    model.gfh_model_dl_beat(m, 1, sym, 23, data, ctypes.byref(user), ctypes.byref(last))
    c.eq("carrier 1 zero, no section", (list(data), user.value, last.value), ([0] * 4, (k << 4) | (4 << 1) | 1, 1))


def check_uplink(model, m, c, rng):
    model.gfh_model_reset(m)
    model.gfh_model_cfg_eth(m, ETHERTYPE, 1, 0x0123, 0, DA, SA)
    model.gfh_model_cfg_carrier(m, 1, 60, 2, 9, -1)
    model.gfh_model_cfg_windows(m, 0, 0, 0, OPEN_NS, CLOSE_NS, 20000, 1000)
    model.gfh_model_set_locked(m, 1)
    slot, k = 7, 13
    sym = slot * 14 + k
    model.gfh_model_cons_slot(m, UL, slot)
    w_beam = random_cint(rng, 8)
    for a in range(8):
        model.gfh_model_weight_write(m, UL, 1, 9, a, int(pack_re(w_beam[a].real, w_beam[a].imag)))
    model.gfh_model_weight_commit(m, UL, slot)
    model.gfh_model_boundary(m, UL, slot)
    arrival = (air(model, sym) - 50000) % PERIOD
    c.eq("UL section", model.gfh_model_section_add(m, UL, 4, slot, k, 1, 77, 0, 60, 9, 9, arrival), SECT_ACCEPT)
    c.eq("UL section of one PRB", model.gfh_model_section_add(m, UL, 5, slot, k, 1, 78, 59, 1, 9, 9, arrival), SECT_ACCEPT)

    x = random_cint(rng, 60 * 12 * 8).reshape(60, 12, 8)
    for prb in range(60):
        for j in range(12):
            for h in range(2):
                beat = (prb * 12 + j) * 2 + h
                words = (U32 * 4)(*[int(pack_re(v.real, v.imag)) for v in x[prb, j, 4 * h : 4 * h + 4]])
                model.gfh_model_ul_rx_beat(m, 1, sym, beat, words)
    c.eq("packets of the split section", model.gfh_model_ul_packets(m, 4), 2)
    c.eq("packets of the short section", model.gfh_model_ul_packets(m, 5), 1)

    z = np.array([[ref_beamform(x[p, j], w_beam[:, None])[0] for j in range(12)] for p in range(60)])
    values = np.stack([z.real, z.imag], axis=-1).reshape(60, 24).astype(np.int64)
    prbs = np_compress(9, values)
    frame = (U8 * 9216)()
    for stream, index, first, count, seq in ((4, 0, 0, 53, 0), (4, 1, 53, 7, 1), (5, 0, 59, 1, 200)):
        n = model.gfh_model_ul_packet_frame(m, stream, index, seq, frame, 9216)
        section = 77 if stream == 4 else 78
        hdr = header(3, stream, seq, slot, k, 1, section, first, count, 9)
        # both layers use beam 9 on the same input, so layer 1 carries layer 0's PRBs
        expected = ethernet(hdr, prbs[first : first + count].tobytes(), vlan=0x0123)
        c.eq(f"UL frame {stream}/{index} length", n, len(expected))
        c.eq(f"UL frame {stream}/{index} bytes", bytes(frame[:n]) == expected, True)


def capture(model, m, carrier, sym, x):
    for prb in range(x.shape[0]):
        for j in range(12):
            for h in range(2):
                beat = (prb * 12 + j) * 2 + h
                words = (U32 * 4)(*[int(pack_re(v.real, v.imag)) for v in x[prb, j, 4 * h : 4 * h + 4]])
                model.gfh_model_ul_rx_beat(m, carrier, sym, beat, words)


def check_ul_late_free(model, m, c, rng):
    # Sections A (symbols 4 to 13, PRBs 0 to 19), B (5 to 7, PRBs 20 to 24) and C (5 and 6, PRBs 25
    # to 39) of one stream, with A leaving its queue while capture reads its first symbol, where
    # the block may accept A whole or reject it late
    slot, k, width, prbs = 60, 4, 9, 40
    sections = {"A": (k, 10, 11, 0, 20, 5), "B": (k + 1, 3, 12, 20, 5, 6), "C": (k + 1, 2, 13, 25, 15, 7)}
    beams = {}
    for reject in (0, 1):
        model.gfh_model_reset(m)
        model.gfh_model_cfg_eth(m, ETHERTYPE, 0, 0, 1, DA, SA)
        model.gfh_model_cfg_carrier(m, 0, prbs, 1, width, -1)
        model.gfh_model_cfg_windows(m, 0, 0, 0, OPEN_NS, 0, 20000, 1000)
        model.gfh_model_set_locked(m, 1)
        model.gfh_model_cons_slot(m, UL, slot)
        for beam in (5, 6, 7):
            beams[beam] = random_cint(rng, 8)
            for a in range(8):
                model.gfh_model_weight_write(m, UL, 0, beam, a, int(pack_re(beams[beam][a].real, beams[beam][a].imag)))
        model.gfh_model_weight_commit(m, UL, slot)
        model.gfh_model_boundary(m, UL, slot)
        arrival = (air(model, slot * 14 + k) - 50000) % PERIOD
        model.gfh_model_ul_time(m, (air(model, slot * 14 + k + 1) - 2) % PERIOD)
        for name, (first_sym, num_sym, section, first, count, beam) in sections.items():
            c.eq(f"free late {reject}: section {name}", model.gfh_model_section_add(
                m, UL, 0, slot, first_sym, num_sym, section, first, count, width, beam, arrival), SECT_ACCEPT)
        x = random_cint(rng, prbs * 12 * 8).reshape(prbs, 12, 8)
        c.eq(f"free late {reject}: capture of the first symbol", model.gfh_model_ul_rx_first(m, 0, slot * 14 + k, 10), 1)
        capture(model, m, 0, slot * 14 + k, x)
        c.eq(f"free late {reject}: packet of A in its first symbol", model.gfh_model_ul_packets(m, 0), 1)
        if reject:
            c.eq("free late: reject of a section not in the table", model.gfh_model_ul_late_reject(m, 0, slot, k, 11, 1), -1)
            c.eq("free late: packets taken back", model.gfh_model_ul_late_reject(m, 0, slot, k, 11, 0), 1)
            c.eq("free late: counted once", model.gfh_model_counter(m, C_UL_REJ_LATE), 1)
            c.eq("free late: PRBs of A free again",
                 model.gfh_model_section_add(m, UL, 0, slot, 13, 1, 14, 0, 1, width, 5,
                                             (air(model, slot * 14 + 13) - 50000) % PERIOD), SECT_ACCEPT)
        else:
            z = np.array([[ref_beamform(x[p, j], beams[5][:, None])[0] for j in range(12)] for p in range(20)])
            values = np.stack([z.real, z.imag], axis=-1).reshape(20, 24).astype(np.int64)
            frame = (U8 * 9216)()
            n = model.gfh_model_ul_packet_frame(m, 0, 0, 3, frame, 9216)
            expected = ethernet(header(3, 0, 3, slot, k, 1, 11, 0, 20, width), np_compress(width, values).tobytes())
            c.eq("free late: A accepted whole, its own beam on its PRBs", bytes(frame[:n]) == expected, True)
            c.eq("free late: accepted, nothing counted", model.gfh_model_counter(m, C_UL_REJ_LATE), 0)
        model.gfh_model_ul_rx_first(m, 0, slot * 14 + k + 1, 20000)
        capture(model, m, 0, slot * 14 + k + 1, random_cint(rng, prbs * 12 * 8).reshape(prbs, 12, 8))
        c.eq(f"free late {reject}: packets of the next symbol", model.gfh_model_ul_packets(m, 0), 2 if reject else 4)


def check_ul_step_past(model, m, c, rng):
    # A section accepted before a step that passes over its first symbol makes packets of its later
    # symbols only, and the passed-over symbol counts nowhere
    slot, k = 70, 3
    model.gfh_model_reset(m)
    model.gfh_model_cfg_eth(m, ETHERTYPE, 0, 0, 1, DA, SA)
    model.gfh_model_cfg_carrier(m, 0, 20, 1, 9, -1)
    model.gfh_model_cfg_windows(m, 0, 0, 0, OPEN_NS, 0, 20000, 1000)
    model.gfh_model_set_locked(m, 1)
    model.gfh_model_ul_time(m, air(model, (slot - 1) * 14 + 12))
    arrival = (air(model, slot * 14 + k) - 50000) % PERIOD
    c.eq("step past: section", model.gfh_model_section_add(m, UL, 0, slot, k, 4, 21, 0, 20, 9, 5, arrival), SECT_ACCEPT)
    model.gfh_model_ul_step(m, 1000)
    model.gfh_model_ul_time(m, (air(model, slot * 14 + k + 1) + 2000) % PERIOD)
    for sym in (k + 1, k + 2):
        c.eq(f"step past: capture of symbol {sym}", model.gfh_model_ul_rx_first(m, 0, slot * 14 + sym, 1000 + sym), 1)
        capture(model, m, 0, slot * 14 + sym, random_cint(rng, 20 * 12 * 8).reshape(20, 12, 8))
    c.eq("step past: packets of the captured symbols only",
         [packet_symbol(model, m, 0, i) for i in range(model.gfh_model_ul_packets(m, 0))],
         [slot * 14 + k + 1, slot * 14 + k + 2])
    c.eq("step past: nothing counted", [model.gfh_model_counter(m, i) for i in (C_UL_REJ_LATE, C_UL_SYM_DISCARD)], [0, 0])


def packet_symbol(model, m, stream, index):
    sym, deadline = U32(), U32()
    fields = [INT() for _ in range(4)]
    model.gfh_model_ul_packet_info(m, stream, index, ctypes.byref(sym), *[ctypes.byref(f) for f in fields],
                                   ctypes.byref(deadline))
    return sym.value


def packet_flushed(model, m, stream, index):
    sym, deadline = U32(), U32()
    fields = [INT() for _ in range(4)]
    return model.gfh_model_ul_packet_info(m, stream, index, ctypes.byref(sym), *[ctypes.byref(f) for f in fields],
                                          ctypes.byref(deadline))


def check_ul_unfit(model, m, c):
    # The table holds sections of the old size when the slot's configuration shrinks under them, a
    # case the block's ports cannot make, so the capture's drop rule is checked here directly.
    model.gfh_model_reset(m)
    model.gfh_model_cfg_carrier(m, 0, 100, 4, 9, -1)
    model.gfh_model_cfg_windows(m, 0, 0, 0, OPEN_NS, 0, 20000, 1000)
    model.gfh_model_set_locked(m, 1)
    slot, k = 30, 5
    sym = slot * 14 + k
    model.gfh_model_cons_slot(m, UL, slot)
    arrival = (air(model, sym) - 50000) % PERIOD
    for stream, section, first, count in ((0, 1, 0, 60), (0, 2, 60, 40), (2, 3, 90, 10), (3, 4, 0, 10), (1, 5, 0, 80)):
        c.eq(f"unfit: section {section}", model.gfh_model_section_add(m, UL, stream, slot, k, 1, section, first, count,
                                                                       9, 3, arrival), SECT_ACCEPT)
    model.gfh_model_cfg_carrier(m, 0, 80, 2, 12, slot)
    c.eq("unfit: capture starts", model.gfh_model_ul_rx_first(m, 0, sym, 100), 1)
    for stream, packets, drops in ((0, 2, 1), (1, 2, 0), (2, 0, 1), (3, 0, 1)):
        c.eq(f"unfit: packets of stream {stream}", model.gfh_model_ul_packets(m, stream), packets)
        c.eq(f"unfit: drops of stream {stream}",
             model.gfh_model_counter(m, C_UL_STREAM + 4 * stream + CU_TX_DROP_GRANT), drops)
    model.gfh_model_ul_step(m, 200)
    c.eq("unfit: packets flushed by a later step", packet_flushed(model, m, 0, 1), 1)
    c.eq("unfit: drops not flushed", model.gfh_model_counter(m, C_UL_STREAM + CU_TX_DROP_GRANT), 1)


def feed_prbs(model, m, rng, carrier, sym, first, last):
    for prb in range(first, last):
        for beat in range(24 * prb, 24 * prb + 24):
            model.gfh_model_ul_rx_beat(m, carrier, sym, beat, (U32 * 4)(*rng.integers(0, 1 << 32, 4).tolist()))


def check_ul_bucket(model, m, c, rng):
    # Packets made at MTU 9,000 meet a bucket cut for 1,500-byte frames when they become ready
    model.gfh_model_reset(m)
    model.gfh_model_cfg_eth(m, ETHERTYPE, 0, 0, 1, DA, SA)
    model.gfh_model_cfg_carrier(m, 0, 273, 2, 9, -1)
    model.gfh_model_cfg_windows(m, 0, 0, 0, OPEN_NS, 0, 20000, 1000)
    model.gfh_model_set_locked(m, 1)
    slot, k = 60, 3
    sym = slot * 14 + k
    model.gfh_model_cons_slot(m, UL, slot)
    arrival = (air(model, sym) - 50000) % PERIOD
    sections = ((0, 1, 0, 100), (0, 2, 100, 100), (0, 3, 200, 73), (1, 4, 0, 53), (1, 5, 53, 53))
    for stream, section, first, count in sections:
        for symbol in (k, k + 1):
            model.gfh_model_section_add(m, UL, stream, slot, symbol, 1, section, first, count, 9, 3, arrival)
    c.eq("bucket: capture starts", model.gfh_model_ul_rx_first(m, 0, sym, 100), 1)
    lengths = [[model.gfh_model_ul_packet_length(m, s, i) for i in range(model.gfh_model_ul_packets(m, s))]
               for s in (0, 1)]
    c.eq("bucket: frames made at MTU 9,000", lengths, [[2830, 2830, 2074], [1514, 1514]])

    # The first 53-PRB packet is ready before the change, the rest after it
    feed_prbs(model, m, rng, 0, sym, 0, 53)
    model.gfh_model_cfg_eth(m, ETHERTYPE, 0, 0, 0, DA, SA)
    model.gfh_model_cfg_bucket(m, 1512)
    feed_prbs(model, m, rng, 0, sym, 53, 273)
    c.eq("bucket: jumbo packets dropped", [packet_flushed(model, m, 0, i) for i in range(3)], [2, 2, 2])
    c.eq("bucket: packet ready before the change kept", packet_flushed(model, m, 1, 0), 0)
    c.eq("bucket: packet ready after it dropped", packet_flushed(model, m, 1, 1), 2)
    drops = lambda: [model.gfh_model_counter(m, C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT) for s in (0, 1)]
    c.eq("bucket: drops counted", drops(), [3, 1])

    # A frame that fills the bucket in whole beats is not larger than it
    model.gfh_model_cfg_bucket(m, 1520)
    c.eq("bucket: next capture starts", model.gfh_model_ul_rx_first(m, 0, sym + 1, 22000), 1)
    feed_prbs(model, m, rng, 0, sym + 1, 0, 273)
    c.eq("bucket: 1,514-byte frames at a 1,520-byte bucket",
         [packet_flushed(model, m, 1, i) for i in range(2, 4)], [0, 0])
    c.eq("bucket: 73-PRB section at MTU 1,500 split", [model.gfh_model_ul_packet_length(m, 0, i) for i in (7, 8)],
         [1514, 30 + 20 * 28])
    c.eq("bucket: no drop at the new MTU", drops(), [3, 1])
    # A ready packet at the head waiting for tokens meets a smaller bucket at once
    c.eq("bucket: ready packet within the bucket kept", model.gfh_model_ul_meet_bucket(m, 1, 3), 0)
    model.gfh_model_cfg_bucket(m, 1512)
    c.eq("bucket: waiting packet dropped", model.gfh_model_ul_meet_bucket(m, 1, 3), 1)
    c.eq("bucket: and only once", model.gfh_model_ul_meet_bucket(m, 1, 3), 0)
    c.eq("bucket: waiting drop counted", drops(), [3, 2])
    model.gfh_model_ul_step(m, 50000)
    c.eq("bucket: a step leaves the drops as they are", (packet_flushed(model, m, 0, 0), packet_flushed(model, m, 0, 3)), (2, 1))
    c.eq("bucket: drops not counted again", drops(), [3, 2])


def check_ul_vlan(model, m, c, rng):
    # Each carrier-symbol keeps the tag setting of its capture start; the TCI is the one in force
    model.gfh_model_reset(m)
    model.gfh_model_cfg_eth(m, ETHERTYPE, 1, 0x0123, 0, DA, SA)
    model.gfh_model_cfg_carrier(m, 0, 10, 1, 9, -1)
    model.gfh_model_cfg_windows(m, 0, 0, 0, OPEN_NS, 0, 20000, 1000)
    model.gfh_model_set_locked(m, 1)
    slot, k = 70, 5
    sym = slot * 14 + k
    model.gfh_model_cons_slot(m, UL, slot)
    arrival = (air(model, sym) - 50000) % PERIOD
    model.gfh_model_section_add(m, UL, 0, slot, k, 2, 9, 0, 10, 9, 3, arrival)
    model.gfh_model_ul_rx_first(m, 0, sym, 100)
    model.gfh_model_cfg_eth(m, ETHERTYPE, 0, 0x0456, 0, DA, SA)
    feed_prbs(model, m, rng, 0, sym, 0, 10)
    model.gfh_model_ul_rx_first(m, 0, sym + 1, 22000)
    feed_prbs(model, m, rng, 0, sym + 1, 0, 10)
    c.eq("vlan: lengths", [model.gfh_model_ul_packet_length(m, 0, i) for i in range(2)], [314, 310])
    frame = (U8 * 9216)()
    n = model.gfh_model_ul_packet_frame(m, 0, 0, 0, frame, 9216)
    c.eq("vlan: tagged frame with the TCI in force", (n, bytes(frame[12:18])), (314, bytes([0x81, 0, 0x04, 0x56, 0x88, 0xB5])))
    n = model.gfh_model_ul_packet_frame(m, 0, 1, 1, frame, 9216)
    c.eq("vlan: untagged frame", (n, bytes(frame[12:14])), (310, bytes([0x88, 0xB5])))

    # A commit that reached the model after the capture start it applies to
    model.gfh_model_cfg_eth(m, ETHERTYPE, 1, 0x0456, 0, DA, SA)
    model.gfh_model_ul_remake(m, 0, sym + 1)
    c.eq("vlan: remade packet tagged, earlier one kept",
         [model.gfh_model_ul_packet_length(m, 0, i) for i in range(2)], [314, 314])


def check_ul_step_window(model, m, c):
    # First beats from N - 4 to N against a step whose first cycle N is 1,000
    model.gfh_model_reset(m)
    model.gfh_model_cfg_carrier(m, 0, 4, 1, 9, -1)
    model.gfh_model_cfg_windows(m, 0, 0, 0, OPEN_NS, 0, 20000, 1000)
    model.gfh_model_set_locked(m, 1)
    slot = 40
    model.gfh_model_cons_slot(m, UL, slot)
    for k in range(1, 6):
        arrival = (air(model, slot * 14 + k) - 50000) % PERIOD
        c.eq(f"step window: section of symbol {k}",
             model.gfh_model_section_add(m, UL, 0, slot, k, 1, k, 0, 4, 9, 3, arrival), SECT_ACCEPT)
    model.gfh_model_ul_step(m, 1000)
    outcomes = [model.gfh_model_ul_rx_first(m, 0, slot * 14 + 1 + i, 996 + i) for i in range(5)]
    c.eq("step window: first beats in N - 4 to N", outcomes, [1, 0, 0, 0, 1])
    c.eq("step window: discards", model.gfh_model_counter(m, C_UL_SYM_DISCARD), 3)
    c.eq("step window: packets", model.gfh_model_ul_packets(m, 0), 2)
    c.eq("step window: N - 4 captured before the step", packet_flushed(model, m, 0, 0), 1)
    c.eq("step window: N captured after it", packet_flushed(model, m, 0, 1), 0)
    c.eq("step window: disabled carrier", model.gfh_model_ul_rx_first(m, 1, slot * 14 + 6, 2000), 0)
    model.gfh_model_set_locked(m, 0)
    c.eq("step window: unlocked", model.gfh_model_ul_rx_first(m, 0, slot * 14 + 7, 2001), 0)
    c.eq("step window: every discard counted", model.gfh_model_counter(m, C_UL_SYM_DISCARD), 5)


def check_replay_disabled(model, m, c):
    # A symbol played again after a backward step, with its carrier disabled since, has no packet
    model.gfh_model_reset(m)
    model.gfh_model_cfg_carrier(m, 0, 10, 1, 9, -1)
    model.gfh_model_cfg_windows(m, OPEN_NS, CLOSE_NS, PLAYOUT_NS, OPEN_NS, 0, 20000, 1000)
    model.gfh_model_set_locked(m, 1)
    sym = 50 * 14 + 4
    model.gfh_model_dl_rebase(m, sym)
    c.eq("replay: first play", model.gfh_model_dl_play(m, sym), 240)
    model.gfh_model_cfg_carrier(m, 0, 0, 1, 9, 50)
    model.gfh_model_dl_rebase(m, sym - 10)
    c.eq("replay: disabled", model.gfh_model_dl_play(m, sym), 0)
    data, user, last = (U32 * 4)(), ctypes.c_uint(), INT()
    c.eq("replay: no beat left", model.gfh_model_dl_beat(m, 0, sym, 0, data, ctypes.byref(user), ctypes.byref(last)), 0)


def check_time(model, c):
    c.eq("air time of slot 1 symbol 2", model.gfh_air_time(14 + 2), 307200 + 22240 + 21920)
    c.eq("ToD position", model.gfh_tod_pos(3, 500000000), (300 % 256) * 6144000 + 307200000)
    c.eq("ToD position wraps", model.gfh_tod_pos(2, 999999999), (200 * 6144000 + 999999999 * 384 // 625) % PERIOD)


def check_config(model, c):
    def words(**changes):
        w = list(CW_RESET)
        for name, value in changes.items():
            w[CW.index(name)] = value
        return (U32 * 17)(*w)

    def reason(**changes):
        return model.gfh_cfg_check(words(**changes))

    def load(**changes):
        total, largest = U32(), U32()
        model.gfh_cfg_load(words(**changes), ctypes.byref(total), ctypes.byref(largest))
        return total.value, largest.value

    one = car_word(273, 4, 9)
    # Bring-up figures of the register map
    c.eq("reset configuration", reason(), 0)
    c.eq("bring-up, one carrier", reason(CAR0=one), 0)
    c.eq("load and largest frame, one carrier", load(CAR0=one), (446544, 1514))
    c.eq("load, both carriers", load(CAR0=one, CAR1=one), (893088, 1514))
    c.eq("bring-up, both carriers", reason(CAR0=one, CAR1=one), 0)

    # RANGE, ANTENNAS and the lowest code
    c.eq("prb 274", reason(CAR1=car_word(274, 4, 9)), 1)
    c.eq("layers 0 on a disabled carrier", reason(CAR1=car_word(0, 0, 9)), 1)
    c.eq("mant 17", reason(CAR0=car_word(10, 4, 17)), 1)
    c.eq("mtu 1,501", reason(ETH_MTU=1501), 1)
    c.eq("mtu 9,000 with a tag control word", reason(ETH_MTU=(0x6005 << 16) | 9000), 0)
    c.eq("window 2^24", reason(UL_CLOSE=1 << 24), 1)
    c.eq("window 2^24 - 1 fails its own rule only", reason(UL_CLOSE=(1 << 24) - 1), 12)
    c.eq("bucket 65,536", reason(BUCKET=65536), 1)
    c.eq("rate 0", reason(RATE=0), 1)
    c.eq("ant 4", reason(CAR0=car_word(10, 4, 9, ant=4)), 2)
    c.eq("prb 274 and ant 4", reason(CAR0=car_word(274, 4, 9, ant=4)), 1)

    # DL_LOAD: 764,400 bytes per carrier at width 16 (k 30, F 10)
    wide = car_word(273, 4, 16)
    c.eq("load at width 16", load(CAR0=wide, CAR1=wide)[0], 1528800)
    c.eq("both carriers at width 16", reason(CAR0=wide, CAR1=wide, RATE=25000), 3)
    c.eq("DL_LOAD before RATE_LOW", reason(CAR0=wide, CAR1=wide), 3)
    c.eq("second carrier at 263 PRBs", reason(CAR0=wide, CAR1=car_word(263, 4, 16), RATE=25000), 0)
    c.eq("second carrier at 264 PRBs", reason(CAR0=wide, CAR1=car_word(264, 4, 16), RATE=25000), 3)

    # Jumbo frames with a tag: k 273, F 1, H 58, largest frame 30 + 4 + 7,644
    jumbo = dict(CAR0=one, ETH_TYPE=0x80000000 | 0x88B5, ETH_MTU=9000)
    c.eq("load and largest frame, jumbo and tagged", load(**jumbo), (431648, 7678))
    c.eq("bucket at the largest frame in whole beats", reason(BUCKET=7680, **jumbo), 0)
    c.eq("bucket one below it", reason(BUCKET=7679, **jumbo), 9)
    c.eq("bucket at the largest frame itself", reason(BUCKET=7678, **jumbo), 9)

    # 1,514-byte frames at MTU 1,500 take 190 beats, so 1,520 bytes is the least bucket
    c.eq("largest frame at MTU 1,500", load(CAR0=one)[1], 1514)
    c.eq("bucket 1,520 for 1,514-byte frames", reason(CAR0=one, BUCKET=1520), 0)
    c.eq("bucket 1,519 for 1,514-byte frames", reason(CAR0=one, BUCKET=1519), 9)
    c.eq("bucket 1,514 for 1,514-byte frames", reason(CAR0=one, BUCKET=1514), 9)
    c.eq("bucket 1,520 for tagged 1,518-byte frames", reason(CAR0=one, BUCKET=1520, ETH_TYPE=0x80000000 | 0x88B5), 0)

    # Window limits at the nanosecond that crosses the cycle limit
    c.eq("DL open 209,064 ns (128,448 cycles)", reason(DL_OPEN=209064), 0)
    c.eq("DL open 209,065 ns (128,449 cycles)", reason(DL_OPEN=209065), 5)
    c.eq("close - playout 4,915 cycles", reason(DL_CLOSE=38000, DL_PLAYOUT=30000), 0)
    c.eq("close - playout 4,914 cycles", reason(DL_CLOSE=37999, DL_PLAYOUT=30000), 6)
    c.eq("close below playout", reason(DL_CLOSE=10000, DL_PLAYOUT=30000), 6)
    two = dict(CAR0=one, CAR1=one, DL_CLOSE=40000)
    c.eq("playout 26,433 ns for 546 PRBs", reason(DL_PLAYOUT=26433, **two), 0)
    c.eq("playout 26,432 ns for 546 PRBs", reason(DL_PLAYOUT=26432, **two), 7)
    c.eq("txwin + guard 39,744 cycles", reason(UL_TXWIN=64688, UL_GUARD=0), 0)
    c.eq("txwin + guard 39,745 cycles", reason(UL_TXWIN=64690, UL_GUARD=0), 8)
    c.eq("UL open 463,803 ns (284,960 cycles)", reason(UL_OPEN=463803), 0)
    c.eq("UL open 463,804 ns (284,961 cycles)", reason(UL_OPEN=463804), 12)
    c.eq("UL close equal to open", reason(UL_OPEN=50000, UL_CLOSE=50000), 0)
    c.eq("UL close above open", reason(UL_OPEN=50000, UL_CLOSE=50002), 12)

    # Shaper: 2 x load of two bring-up carriers is 1,786,176, so 14,290 Mb/s is the least
    c.eq("rate 14,290 for both carriers", reason(RATE=14290, **two), 0)
    c.eq("rate 14,289 for both carriers", reason(RATE=14289, **two), 10)
    c.eq("rate 25,001", reason(RATE=25001), 11)
    c.eq("rate above 65,535", reason(RATE=1 << 31), 11)
    c.eq("UL_OPEN last", reason(RATE=25001, UL_OPEN=500000), 11)

    # Registers: staging, persistence and the whole candidate
    regs = CfgRegs()
    model.gfh_cfg_reset(ctypes.byref(regs))
    wr = lambda name, value, locked=0, slot=0: model.gfh_cfg_write(ctypes.byref(regs), CW.index(name), value, locked, slot)
    c.eq("staged word", wr("DL_OPEN", 210000), STAGED)
    c.eq("staged word not active", regs.active[CW.index("DL_OPEN")], 125000)
    c.eq("commit with the staged word", wr("DL_PLAYOUT", 30000), 5)
    c.eq("staged word persists", wr("DL_PLAYOUT", 30000), 5)
    c.eq("rejection in STATUS and IRQ", (model.gfh_cfg_status(ctypes.byref(regs)), regs.irq), (5, 1))
    wr("DL_OPEN", 125000)
    c.eq("commit after the staged word is fixed", wr("DL_PLAYOUT", 31000), 0)
    c.eq("ignored bits dropped", (wr("CAR1", 0xE0F0E000 | car_word(10, 2, 12)), regs.active[1]), (0, car_word(10, 2, 12)))
    model.gfh_cfg_reset(ctypes.byref(regs))
    wr("RATE", 7200)
    c.eq("rate 7,200 for one carrier", (wr("CAR0", one), wr("BUCKET", 18000)), (0, 0))
    c.eq("second carrier over the active shaper", wr("CAR1", one), 10)
    c.eq("other groups keep their staged words", wr("ETH_TYPE", 0xFFFF1234), STAGED)
    c.eq("a CAR_CFG write ignores staged Ethernet words", regs.active[CW.index("ETH_TYPE")], 0x88B5)

    # Carrier changes: pending from slot s_w until the boundary into s_w + 3, modulo 5,120
    model.gfh_cfg_reset(ctypes.byref(regs))
    c.eq("unlocked write is never pending", (wr("CAR0", car_word(8, 1, 9)), model.gfh_cfg_status(ctypes.byref(regs))), (0, 0))
    c.eq("locked write in slot 5,119", wr("CAR0", car_word(9, 1, 9), 1, 5119), 0)
    c.eq("pending bit", model.gfh_cfg_status(ctypes.byref(regs)), 1 << 11)
    c.eq("second write refused unchecked", wr("CAR0", car_word(300, 1, 9), 1, 1), RSN_PENDING)
    c.eq("refusal in STATUS and IRQ", (model.gfh_cfg_status(ctypes.byref(regs)), regs.irq), (14 | 1 << 11, 1 << 10))
    c.eq("refused write changes nothing", regs.active[0], car_word(9, 1, 9))
    c.eq("other carrier goes on", wr("CAR1", car_word(4, 1, 9), 1, 1), 0)
    c.eq("both pending", model.gfh_cfg_status(ctypes.byref(regs)), 3 << 11)
    model.gfh_cfg_slot(ctypes.byref(regs), 2)
    c.eq("clear at slot s_w + 3 only", model.gfh_cfg_status(ctypes.byref(regs)), 2 << 11)
    c.eq("accepted once clear", wr("CAR0", car_word(10, 1, 9), 1, 2), 0)
    c.eq("a rejected write starts nothing", (wr("CAR1", car_word(274, 1, 9), 1, 4), model.gfh_cfg_status(ctypes.byref(regs))), (1, 1 << 11 | 1))
    model.gfh_cfg_slot(ctypes.byref(regs), 1)
    c.eq("step back before s_w", model.gfh_cfg_status(ctypes.byref(regs)) >> 11, 1)
    model.gfh_cfg_slot(ctypes.byref(regs), 100)
    c.eq("step past s_w + 2", model.gfh_cfg_status(ctypes.byref(regs)) >> 11, 0)


# RUN
def main():
    c = Check()
    rng = np.random.default_rng(7)
    with tempfile.TemporaryDirectory() as workdir:
        model = build_model(workdir)
        bind(model)
        m = model.gfh_model_new()
        check_time(model, c)
        check_receive(model, m, c)
        check_sections(model, m, c)
        check_layer_cut(model, m, c)
        check_width_queue(model, m, c)
        check_queue_take(model, c)
        check_ring(model, m, c)
        check_weights(model, m, c)
        check_playout(model, m, c, rng)
        check_accepted_cut(model, m, c)
        check_step_playing(model, m, c)
        check_uplink(model, m, c, rng)
        check_ul_unfit(model, m, c)
        check_ul_bucket(model, m, c, rng)
        check_ul_vlan(model, m, c, rng)
        check_ul_step_window(model, m, c)
        check_ul_late_free(model, m, c, rng)
        check_ul_step_past(model, m, c, rng)
        check_replay_disabled(model, m, c)
        check_config(model, c)
    for text in c.failures:
        print(f"model check failed: {text}")
    print(f"{c.count} model checks, {len(c.failures)} failed")
    print("PASS model" if not c.failures else "FAIL model")
    return 1 if c.failures else 0


if __name__ == "__main__":
    sys.exit(main())
