# =============================================================================
# engine.py : transaction-level reference model of one instance
# =============================================================================

import collections
import struct
import zlib

from . import errors
from . import fp
from . import regs

TREES = 128
NODES = 63
LEAVES = 64
STATE_WORDS = 16
FEATURES = 64
PARTITIONS = 16
SYMBOLS = 16384
OUT_FIFO_RECORDS = 32

KIND_UNSIGNED = 0
KIND_SIGNED = 1
KIND_FP32 = 2
KIND_SYMBOL = 3

UOP_NONE, UOP_STORE, UOP_MIN, UOP_MAX, UOP_EWMA = range(5)
FOP_OFF, FOP_COPY, FOP_DELTA, FOP_MIN, FOP_MAX, FOP_IMBALANCE = range(6)

# defined bits of the program table registers, the rest read as 0
TYPE_BITS = 0xFF7
FIELD_BITS = 0x1FFFF
UPDATE_BITS = (0xF7, 0xFFFFFFFF)
FEATURE_BITS = 0x3FFF

# write-only registers and unused addresses inside the register windows, which read
# as 0: window base and offset ranges
ZERO_READS = {
    0x0000: [(0x18, 0x18), (0x24, 0xFC)],
    0x0C00: [(0x08, 0x0C), (0x18, 0x3C), (0x80, 0xFC)],
    0x2000: [(0x0C, 0x0C), (0x1C, 0xFC)],
    0x2100: [(0x18, 0xFC)],
    0x2200: [(0x18, 0x1C), (0x24, 0x3C)],
}

REC_SIGNAL = 0x01
REC_CONFIRM = 0x02
REC_RETRACT = 0x03

# -----------------------------------------------------------------------------
# Model image of one slot
# -----------------------------------------------------------------------------


class ModelImage:
    def __init__(self):
        self.threshold = [[0] * NODES for _ in range(TREES)]
        self.ctrl = [[0] * NODES for _ in range(TREES)]
        self.leaf = [[0] * LEAVES for _ in range(TREES)]
        self._dirty = True

    def copy(self):
        other = ModelImage()
        other.threshold = [row[:] for row in self.threshold]
        other.ctrl = [row[:] for row in self.ctrl]
        other.leaf = [row[:] for row in self.leaf]
        return other

    def crc(self):
        data = bytearray()
        for tree in range(TREES):
            for node in range(NODES):
                data += struct.pack("<II", self.threshold[tree][node], self.ctrl[tree][node])
            for leaf in range(LEAVES):
                data += struct.pack("<I", self.leaf[tree][leaf])
        return zlib.crc32(bytes(data)) & 0xFFFFFFFF

    def path_words(self, features, missing):
        words = set()
        for tree in range(TREES):
            node = 0
            for level in range(6):
                position = node - (2**level - 1)
                words.add(("node", tree, level, position >> 1))
                ctrl = self.ctrl[tree][node]
                index = ctrl & 0x3F
                value = features[index]
                if missing[index] or fp.is_nan(value):
                    right = (ctrl >> 8) & 1
                else:
                    right = 0 if fp.lt_total(value, self.threshold[tree][node]) else 1
                node = 2 * node + 1 + right
            words.add(("leaf", tree, (node - NODES) >> 1))
        return words

    def _compiled(self):
        """Per tree: threshold keys, feature indices and default directions."""
        if self._dirty:
            self._cache = [([fp.total_key(t) for t in self.threshold[tree]],
                            [c & 0x3F for c in self.ctrl[tree]],
                            [(c >> 8) & 1 for c in self.ctrl[tree]]) for tree in range(TREES)]
            self._dirty = False
        return self._cache

    def touch(self):
        self._dirty = True

    def score(self, features, missing):
        # a missing or NaN feature takes the default direction
        keys = [None if missing[j] or fp.is_nan(features[j]) else fp.total_key(features[j])
                for j in range(len(features))]
        leaves = []
        for tree, (thresholds, indices, defaults) in enumerate(self._compiled()):
            node = 0
            for _ in range(6):
                key = keys[indices[node]]
                if key is None:
                    right = defaults[node]
                else:
                    right = 0 if key < thresholds[node] else 1
                node = 2 * node + 1 + right
            leaves.append(self.leaf[tree][node - NODES])
        flags = 0
        level = leaves
        while len(level) > 1:
            summed = []
            for i in range(0, len(level), 2):
                value, raised = fp.add(level[i], level[i + 1])
                flags |= raised
                summed.append(value)
            level = summed
        return level[0], flags


class Slot:
    def __init__(self):
        self.image = ModelImage()
        self.verified = False
        self.retired = False
        # (tree, level, pair) words holding an uncorrectable error
        self.bad_words = set()
        # words written with a single-bit error, corrected when first read
        self.corrected_words = set()


# -----------------------------------------------------------------------------
# Instrument state
# -----------------------------------------------------------------------------


class InstrumentState:
    def __init__(self):
        self.valid = [False] * STATE_WORDS
        self.word = [0] * STATE_WORDS
        self.epoch = 0
        # a poisoned row reads with the complement of its reader's epoch
        self.poisoned = False

    def copy(self):
        other = InstrumentState()
        other.valid = self.valid[:]
        other.word = self.word[:]
        other.epoch = self.epoch
        other.poisoned = self.poisoned
        return other


class Record:
    def __init__(self, beat0, beat1, mark=None, group=0, note=""):
        self.beat0 = beat0
        self.beat1 = beat1
        self.mark = mark
        self.group = group
        self.note = note


class Evaluation:
    """Expected evaluation outcome, kept for the test log."""

    def __init__(self, pkt_id, msg_index, instrument, score, flags, outcome):
        self.pkt_id = pkt_id
        self.msg_index = msg_index
        self.instrument = instrument
        self.score = score
        self.flags = flags
        self.outcome = outcome


def word_array(word):
    return regs.ARR_LEAF if word[0] == "leaf" else regs.ARR_NODE


def word_order(word):
    """Order of a model word in the verify walk: tree, its nodes by level, its leaves."""
    if word[0] == "leaf":
        return (word[1], 1, 0, word[2])
    return (word[1], 0, word[2], word[3])


def word_index(slot, word):
    """MODEL_ADDR layout of the first node or leaf of a word of sibling pairs."""
    if word[0] == "leaf":
        return regs.encode_model_addr(slot, word[1], 2 * word[2], True)
    level, pair = word[2], word[3]
    return regs.encode_model_addr(slot, word[1], 2**level - 1 + 2 * pair, False)


# -----------------------------------------------------------------------------
# Engine
# -----------------------------------------------------------------------------


class Engine(errors.ErrorPaths):
    def __init__(self, instruments):
        self.instruments = instruments
        self.reset()

    # -------------------------------------------------------------------------
    # Reset state
    # -------------------------------------------------------------------------

    def reset(self):
        if not hasattr(self, "cover"):
            self.cover = collections.Counter()
        self.enable = False
        # set by a test while it knows a frame or an evaluation to be in the block
        self.busy = False
        self.counters = [0] * len(regs.COUNTER_NAMES)
        self.shadow = [0] * len(regs.COUNTER_NAMES)
        self.irq_enable = 0
        self.command_arg = 0
        self.next_pkt_id = 0

        self.filter_addr = [0] * 16
        self.filter_port = [0] * 16
        self.type_reg = [0] * 16
        self.field_reg = [[0] * 16 for _ in range(16)]
        self.update_reg = [[(0, 0) for _ in range(16)] for _ in range(16)]
        self.feature_reg = [0] * FEATURES
        self.symbol_index = 0
        self.symbols = {}
        self.thr_upper_shadow = fp.POS_INF
        self.thr_lower_shadow = fp.NEG_INF
        self.thresholds = {}
        self.thr_instr = 0

        self.expected = [0] * PARTITIONS
        self.synced = [False] * PARTITIONS
        self.epoch = [0] * PARTITIONS

        self.state = {}
        self.host_result = None
        # flipped entries of the last commit that its drain may not have written yet
        self.undrained = {}

        self.slots = [Slot(), Slot()]
        self.active_slot = 0
        self.previous_slot = None
        self.pending = None
        self.model_addr = 0
        self.model_data0 = 0
        self.model_data1 = 0
        self.model_crc = 0
        self.verify_done = False
        self.verify_pass = False
        self.activate_refused = False
        self.read_ue = False
        self.crc_result = 0
        self.walk_crc = 0

        self.scrub_interval = 64
        # evaluations while the scrub runs, and host reads or write-backs of the
        # active slot's banks, which are what a bubble can wait for
        self.scrub_evaluations = 0
        self.active_bank_access = False
        self.reset_errors()
        self.thr_read = (0, 0)

        self.fifo_stalled = False
        self.fifo_occupancy = 0
        self.fifo_reserved = 0
        self.drop_pending = False

        self.records = []
        self.evaluations = []
        self.irq_gap = False
        self.irq_retired = False
        self.irq_verify_done = False
        self.verify_running = None
        self.verify_result = False
        self.walk_ended_early = False

    def hit(self, name):
        self.cover[name] += 1

    def settle(self):
        """The block has been idle, or reported STATUS.IDLE, so the model takes the
        commit drain as finished."""
        self.undrained = {}

    def count(self, name, amount=1):
        index = regs.COUNTER_ID[name]
        self.counters[index] = (self.counters[index] + amount) & 0xFFFFFFFF

    def instrument_state(self, slot):
        if slot not in self.state:
            self.state[slot] = InstrumentState()
        return self.state[slot]

    # -------------------------------------------------------------------------
    # Register writes: returns the expected response
    # -------------------------------------------------------------------------

    @staticmethod
    def window(addr):
        for base, size in regs.WINDOWS:
            if base <= addr < base + size:
                return base
        return None

    def idle(self):
        return not self.enable and not self.busy

    def write(self, addr, data, strb=0xF):
        base = self.window(addr)
        if base is None:
            return regs.DECERR
        if addr & 3 or strb != 0xF:
            return regs.SLVERR
        table = base in (regs.TYPE_BASE, regs.FIELD_BASE, regs.UPDATE_BASE, regs.FEATURE_BASE)
        if table and not self.idle():
            return regs.SLVERR
        handler = {
            0x0000: self._write_global, 0x0200: self._write_filter,
            0x0400: self._write_type, 0x0800: self._write_field,
            0x0C00: self._write_context, 0x1000: self._write_update,
            0x1800: self._write_feature, 0x2000: self._write_model,
            0x2100: self._write_decision, 0x2200: self._write_error,
        }.get(base)
        if handler is None:
            return regs.SLVERR
        return handler(addr, data)

    def _write_global(self, addr, data):
        if addr == regs.CTRL:
            self.enable = bool(data & 1)
        elif addr == regs.IRQ_ENABLE:
            self.irq_enable = data & 0x3F
        elif addr == regs.IRQ_STATUS:
            if data & regs.IRQ_GAP:
                self.irq_gap = False
            if data & regs.IRQ_RETIRED:
                self.irq_retired = False
            if data & regs.IRQ_VERIFY_DONE:
                self.irq_verify_done = False
            if data & regs.IRQ_OVERFLOW:
                self.irq_overflow = False
            # INIT_DONE is set when initialization ends, so a write of 1 before then
            # finds the bit clear and the event still sets it
            if data & regs.IRQ_INIT_DONE and not self.initializing:
                self.irq_init_done = False
        elif addr == regs.COMMAND_ARG:
            self.command_arg = data
        elif addr == regs.COMMAND:
            code = data & 0xFF
            if code == regs.CMD_STATS_SNAPSHOT:
                self.shadow = self.counters[:]
            elif code == regs.CMD_HOST_CLEAR:
                self.host_clear(self.command_arg)
            elif code == regs.CMD_HOST_READ:
                self.host_read(self.command_arg)
            else:
                return regs.SLVERR
        else:
            return regs.SLVERR
        return regs.OKAY

    def _write_filter(self, addr, data):
        offset = addr - regs.FILTER_BASE
        if offset >= 0x80:
            return regs.SLVERR
        self._table_write(regs.ARR_FILTER, (offset // 8, offset & 4))
        if offset & 4:
            self.filter_port[offset // 8] = data
        else:
            self.filter_addr[offset // 8] = data
        return regs.OKAY

    def _write_type(self, addr, data):
        offset = addr - regs.TYPE_BASE
        if offset >= 0x40:
            return regs.SLVERR
        self._table_write(regs.ARR_TYPE, offset // 4)
        self.type_reg[offset // 4] = data
        return regs.OKAY

    def _write_field(self, addr, data):
        offset = addr - regs.FIELD_BASE
        self._table_write(regs.ARR_FIELD, offset // 4)
        self.field_reg[offset // 64][(offset % 64) // 4] = data
        return regs.OKAY

    def _write_update(self, addr, data):
        offset = addr - regs.UPDATE_BASE
        msg_type, rest = offset // 128, offset % 128
        word, half = rest // 8, (rest % 8) // 4
        self._table_write(regs.ARR_UPDATE, (msg_type, word, half))
        entry = list(self.update_reg[msg_type][word])
        entry[half] = data
        self.update_reg[msg_type][word] = tuple(entry)
        return regs.OKAY

    def _write_feature(self, addr, data):
        offset = addr - regs.FEATURE_BASE
        self._table_write(regs.ARR_FEATURE, offset // 4)
        self.feature_reg[offset // 4] = data
        return regs.OKAY

    def _table_write(self, array, key):
        """A table write either repairs a bad word or takes an armed error."""
        self.write_word(array, key)

    def _write_context(self, addr, data):
        if addr == regs.SYMBOL_INDEX:
            self.symbol_index = data & (SYMBOLS - 1)
        elif addr == regs.SYMBOL_ENTRY:
            entry = (bool(data >> 31 & 1), data & 0x3FF, (data >> 10) & 0xF)
            if entry[0] and entry[1] >= self.instruments:
                return regs.SLVERR
            self.write_word(regs.ARR_SYMBOL, self.symbol_index)
            self.symbols[self.symbol_index] = entry
        else:
            return regs.SLVERR
        return regs.OKAY

    def _write_decision(self, addr, data):
        if addr == regs.THR_UPPER:
            self.thr_upper_shadow = data
        elif addr == regs.THR_LOWER:
            self.thr_lower_shadow = data
        elif addr == regs.THR_INSTR:
            if (data & 0x3FF) >= self.instruments:
                return regs.SLVERR
            self.thr_instr = data & 0x3FF
            if not data >> 31 & 1:
                self.write_word(regs.ARR_THRESHOLD, data & 0x3FF)
                self.thresholds[data & 0x3FF] = (self.thr_upper_shadow, self.thr_lower_shadow)
            else:
                self.thr_read = self.read_thresholds(data & 0x3FF, 0)
        else:
            return regs.SLVERR
        return regs.OKAY

    def _write_error(self, addr, data):
        if addr == regs.SCRUB_INTERVAL:
            self.scrub_interval = data & 0xFFFF
        elif addr == regs.ECC_INJECT:
            if data & 1 and (data >> 1) & 0x1F >= len(regs.ARRAY_NAMES):
                return regs.SLVERR
            self.write_inject(data)
        elif addr == regs.FAULT_FLAGS:
            if data & 1:
                self.fault_overflow = False
        else:
            return regs.SLVERR
        return regs.OKAY

    def _write_model(self, addr, data):
        if addr == regs.MODEL_ADDR:
            self.model_addr = data
        elif addr == regs.MODEL_DATA0:
            self.model_data0 = data
        elif addr == regs.MODEL_DATA1:
            self.model_data1 = data
        elif addr == regs.MODEL_CRC:
            self.model_crc = data
        elif addr == regs.MODEL_CMD:
            return self._model_command(data & 0xFF)
        else:
            return regs.SLVERR
        return regs.OKAY

    def _model_command(self, code):
        inactive = 1 - self.active_slot
        if code == regs.MCMD_WRITE:
            slot_index = (self.model_addr >> 14) & 1
            if slot_index == self.active_slot:
                return regs.SLVERR
            slot = self.slots[slot_index]
            tree = (self.model_addr >> 6) & 0x7F
            index = self.model_addr & 0x3F
            if self.model_addr >> 13 & 1:
                slot.image.leaf[tree][index] = self.model_data0
                word = ("leaf", tree, index >> 1)
                array = regs.ARR_LEAF
            else:
                if index >= NODES:
                    return regs.SLVERR
                slot.image.threshold[tree][index] = self.model_data0
                slot.image.ctrl[tree][index] = self.model_data1 & 0x13F
                slot.image.touch()
                level = (index + 1).bit_length() - 1
                word = ("node", tree, level, (index - (2**level - 1)) >> 1)
                array = regs.ARR_NODE
            slot.verified = False
            slot.retired = False
            if self.verify_running == slot_index:
                self.hit("model_write_during_verify")
                self.end_walk_early()
            if word in slot.bad_words and (word[0] == "leaf" or word[2] > 0):
                # The write reads its pair word first. The error is counted and queued,
                # and the sibling, which cannot be recovered, is stored empty. The root
                # has no sibling and is written without a read.
                self.hit(f"model_write_uncorrectable_{word[0]}")
                self.ecc_event(array, True, word_index(slot_index, word), 0)
                if word[0] == "leaf":
                    slot.image.leaf[tree][index ^ 1] = 0
                else:
                    first = 2**word[2] - 1
                    sibling = first + ((index - first) ^ 1)
                    slot.image.threshold[tree][sibling] = 0
                    slot.image.ctrl[tree][sibling] = 0
                    slot.image.touch()
            elif word in slot.corrected_words and (word[0] == "leaf" or word[2] > 0):
                # the read of the word corrects the sibling, which is stored corrected
                self.ecc_event(array, False, word_index(slot_index, word), 0)
            slot.bad_words.discard(word)
            slot.corrected_words.discard(word)
            armed = self.take_inject(array)
            if armed is not None:
                if armed["double"]:
                    slot.bad_words.add(word)
                else:
                    slot.corrected_words.add(word)
            if self.pending is not None and self.pending[1] == slot_index:
                self.pending = None
                self.activate_refused = True
        elif code == regs.MCMD_VERIFY:
            if self.verify_running is not None or self.pending is not None:
                return regs.SLVERR
            slot = self.slots[inactive]
            slot.verified = False
            # MODEL_CRC_RESULT keeps the last walk's CRC until this walk ends
            self.walk_crc = 0 if slot.bad_words else slot.image.crc()
            passed = self.walk_crc == self.model_crc and not slot.bad_words
            self.verify_running = inactive
            self.verify_result = passed
            self.walk_ended_early = False
            self.verify_done = False
            self.verify_pass = False
        elif code in (regs.MCMD_ACTIVATE, regs.MCMD_REVERT):
            if self.pending is not None:
                return regs.OKAY
            slot = self.slots[inactive]
            if slot.verified and not slot.retired:
                self.pending = ("activate", inactive)
                self.activate_refused = False
            else:
                self.hit("model_activate_refused")
                self.activate_refused = True
        elif code == regs.MCMD_READ:
            return self._model_read()
        else:
            return regs.SLVERR
        return regs.OKAY

    def _model_read(self):
        slot_index = (self.model_addr >> 14) & 1
        slot = self.slots[slot_index]
        tree = (self.model_addr >> 6) & 0x7F
        index = self.model_addr & 0x3F
        if self.model_addr >> 13 & 1:
            word = ("leaf", tree, index >> 1)
        elif index >= NODES:
            return regs.SLVERR
        else:
            level = (index + 1).bit_length() - 1
            word = ("node", tree, level, (index - (2**level - 1)) >> 1)
        self.hit("model_read_active" if slot_index == self.active_slot else "model_read_inactive")
        if slot_index == self.active_slot:
            self.active_bank_access = True
        self.read_ue = word in slot.bad_words
        if self.read_ue:
            # the data read is not defined, so the tests do not compare it
            self.hit("model_read_uncorrectable")
            self.ecc_event(word_array(word), True, word_index(slot_index, word), 0)
            if slot_index == self.active_slot:
                self.fault(regs.F_SLOT_RETIRED, 0, slot_index, 0)
                slot.retired = True
                self.irq_retired = True
            if self.verify_running == slot_index:
                self.hit("model_read_ends_verify")
                self.end_walk_early()
            slot.verified = False
            return regs.OKAY
        if word in slot.corrected_words:
            # the corrected word is written back, and the write-back takes an armed flip
            self.ecc_event(word_array(word), False, word_index(slot_index, word), 0)
            slot.corrected_words.discard(word)
            armed = self.take_inject(word_array(word))
            if armed is not None:
                (slot.bad_words if armed["double"] else slot.corrected_words).add(word)
        if word[0] == "leaf":
            self.model_data0 = slot.image.leaf[tree][index]
            self.model_data1 = 0
        else:
            self.model_data0 = slot.image.threshold[tree][index]
            self.model_data1 = slot.image.ctrl[tree][index]
        return regs.OKAY

    def end_walk_early(self):
        """A write to the slot, or an uncorrectable word of it found by another reader,
        ends the running walk at once. The walk is taken to have read no word in error
        by then, so a test makes that access right after VERIFY, before the walk can
        reach the slot's words in error."""
        self.verify_result = False
        self.crc_result = 0
        self.walk_ended_early = True

    def finish_verify(self):
        """The host saw VERIFY_DONE: the walk's reads are counted and its outcome
        becomes visible."""
        if self.verify_running is None:
            return
        slot = self.slots[self.verify_running]
        if not self.walk_ended_early:
            self.verify_walk(self.verify_running, slot)
            self.crc_result = self.walk_crc
        slot.verified = self.verify_result
        if not self.verify_result:
            self.fault(regs.F_VERIFY_FAILED, 0, self.verify_running, 0)
        self.verify_done = True
        self.verify_pass = self.verify_result
        self.irq_verify_done = True
        self.verify_running = None

    def model_status(self):
        value = self.active_slot
        value |= int(self.slots[0].verified) << 1
        value |= int(self.slots[1].verified) << 2
        value |= int(self.slots[self.active_slot].retired) << 3
        value |= int(self.verify_done) << 5
        value |= int(self.verify_pass) << 6
        value |= int(self.pending is not None) << 7
        value |= int(self.activate_refused) << 8
        value |= int(self.read_ue) << 9
        return value

    # -------------------------------------------------------------------------
    # Host state operations
    # -------------------------------------------------------------------------

    def _resolve_symbol(self, symbol):
        if symbol >= SYMBOLS:
            return None
        valid, slot, partition = self.symbols.get(symbol, (False, 0, 0))
        if not valid:
            return None
        return slot, partition

    def _host_lookup_map(self, slot):
        """A host operation's lookup reads the MAP word and then proceeds normally. A
        corrected word is written back and an uncorrectable one rewritten empty."""
        key = (regs.ARR_MAP, slot)
        if key not in self.bad_words:
            return
        double = self.bad_words[key]
        self.hit("host_lookup_map_error")
        self.ecc_event(regs.ARR_MAP, double, slot, 0,
                       fault=not (double and slot in self.map_damaged))
        if double:
            self.map_damaged.discard(slot)
        self.write_word(regs.ARR_MAP, slot)

    def _host_meets_drain(self, slot):
        if slot in self.undrained:
            raise ValueError(f"a host operation on instrument {slot} may read a flipped "
                             "entry that the commit drain has not written, an order-free case")

    def host_clear(self, symbol):
        self.hit("host_clear")
        self.count("HOST_OPS")
        resolved = self._resolve_symbol(symbol)
        if resolved is None:
            return
        slot, partition = resolved
        self._host_meets_drain(slot)
        if self.instrument_state(slot).epoch != self.epoch[partition]:
            self.hit("host_clear_of_stale_instrument")
        self._host_lookup_map(slot)
        # the lookup reads the row that the clear then replaces, which cancels its
        # write-back
        if self.read_group([(regs.ARR_STATE, slot, slot)], 0, write_back=False):
            self.hit("host_clear_state_row_uncorrectable")
        state = InstrumentState()
        state.epoch = self.epoch[partition]

        # The clear's version passes through the speculative context buffer, and the
        # commit drain reads it there before it writes the row
        armed = self.take_inject(regs.ARR_SCB)
        if armed is not None:
            self.hit("host_clear_scb_" + ("uncorrectable" if armed["double"] else "corrected"))
            self.ecc_event(regs.ARR_SCB, armed["double"], slot, 0)
            if armed["double"]:
                state = self.stale_row(self.epoch[partition])
        self.state[slot] = state
        self.write_word(regs.ARR_STATE, slot)
        self.count("STATE_WRITES")

    def host_read(self, symbol):
        self.hit("host_read")
        self.count("HOST_OPS")
        resolved = self._resolve_symbol(symbol)
        if resolved is None:
            self.host_result = None
            return
        slot, partition = resolved
        self._host_meets_drain(slot)
        self.count("STATE_READS")
        self._host_lookup_map(slot)

        # A read allocates no version, so an SCB flip stays armed for the next writer
        if self.inject is not None and self.inject["array"] == regs.ARR_SCB:
            self.hit("host_read_scb_flip_stays_armed")
        if self.read_words(regs.ARR_STATE, [slot], lambda key: key, 0):
            # the row is rewritten poisoned and the result is not valid
            self.hit("host_read_state_row_uncorrectable")
            self.write_word(regs.ARR_STATE, slot)
            self.state[slot] = self.stale_row(self.epoch[partition])
            self.host_result = None
            return
        state = self.instrument_state(slot).copy()
        if state.poisoned:
            self.hit("host_read_poisoned_row")
            state.epoch = ~self.epoch[partition] & 0xFFFFFFFF
        self.host_result = state

    # -------------------------------------------------------------------------
    # Register reads: expected value for the checks the tests make
    # -------------------------------------------------------------------------

    def read(self, addr):
        base = self.window(addr)
        if base is not None and any(first <= addr - base <= last
                                    for first, last in ZERO_READS.get(base, ())):
            return 0
        if regs.COUNTER_BASE <= addr < regs.COUNTER_BASE + 0x100:
            index = (addr - regs.COUNTER_BASE) // 4
            return self.shadow[index] if index < len(self.shadow) else 0
        if regs.SEQUENCE_BASE <= addr < regs.SEQUENCE_BASE + 0x100:
            partition, offset = (addr - regs.SEQUENCE_BASE) // 16, addr % 16
            return [self.expected[partition] & 0xFFFFFFFF, self.expected[partition] >> 32,
                    self.epoch[partition], int(self.synced[partition])][offset // 4]
        if addr == regs.ID:
            return regs.ID_VALUE
        if addr == regs.VERSION:
            return regs.VERSION_VALUE
        if addr == regs.CTRL:
            return int(self.enable)
        if addr == regs.STATUS:
            # read only while no packet is in flight
            return regs.STATUS_INIT_DONE | (regs.STATUS_RUNNING if self.enable else regs.STATUS_IDLE)
        if addr == regs.THR_UPPER:
            return self.thr_upper_shadow
        if addr == regs.THR_LOWER:
            return self.thr_lower_shadow
        if addr == regs.COMMAND_STATUS:
            return 0
        if addr == regs.COMMAND_ARG:
            return self.command_arg
        if addr == regs.IRQ_ENABLE:
            return self.irq_enable
        if addr == regs.IRQ_STATUS:
            return (int(self.irq_gap) << 2 | int(self.irq_retired) << 3
                    | int(self.irq_verify_done) << 4 | self.irq_error_bits())
        if addr == regs.THR_INSTR:
            self.thr_read = self.read_thresholds(self.thr_instr, 0)
            return self.thr_instr
        if addr == regs.OUT_STATUS:
            # follows the FIFO only while the sink is stalled, and 0 once it has drained
            return self.fifo_occupancy | self.fifo_reserved << 8
        if addr in (regs.THR_READ_UPPER, regs.THR_READ_LOWER):
            return self.thr_read[(addr - regs.THR_READ_UPPER) // 4]
        if regs.ERROR_BASE + 0x10 < addr < regs.ERROR_BASE + 0x100 or addr in (
                regs.FAULT_COUNT, regs.FAULT_LO, regs.FAULT_HI, regs.FAULT_FLAGS):
            return self.read_error_window(addr)
        if regs.TYPE_BASE + 0x40 <= addr < regs.TYPE_BASE + 0x100:
            return 0
        if regs.TYPE_BASE <= addr < regs.TYPE_BASE + 0x40:
            return self.host_table_read(regs.ARR_TYPE, (addr - regs.TYPE_BASE) // 4,
                                        self.type_reg[(addr - regs.TYPE_BASE) // 4] & TYPE_BITS)
        if regs.UPDATE_BASE <= addr < regs.UPDATE_BASE + 0x800:
            offset = addr - regs.UPDATE_BASE
            msg_type, word, half = offset // 128, (offset % 128) // 8, (offset % 8) // 4
            return self.host_table_read(regs.ARR_UPDATE, (msg_type, word, half),
                                        self.update_reg[msg_type][word][half] & UPDATE_BITS[half],
                                        index=16 * msg_type + word)
        if regs.FEATURE_BASE <= addr < regs.FEATURE_BASE + 4 * FEATURES:
            j = (addr - regs.FEATURE_BASE) // 4
            return self.host_table_read(regs.ARR_FEATURE, j, self.feature_reg[j] & FEATURE_BITS)
        if regs.FIELD_BASE <= addr < regs.FIELD_BASE + 0x400:
            offset = addr - regs.FIELD_BASE
            return self.host_table_read(regs.ARR_FIELD, offset // 4,
                                        self.field_reg[offset // 64][(offset % 64) // 4]
                                        & FIELD_BITS)
        if addr == regs.MODEL_STATUS:
            return self.model_status()
        if addr == regs.MODEL_CRC_RESULT:
            return self.crc_result
        if addr == regs.STATE_VALID:
            if self.host_result is None:
                return 0
            bits = sum(1 << w for w in range(STATE_WORDS) if self.host_result.valid[w])
            return bits | 1 << 31
        if addr == regs.STATE_EPOCH:
            return 0 if self.host_result is None else self.host_result.epoch
        if regs.STATE_WORD <= addr < regs.STATE_WORD + 64:
            word = (addr - regs.STATE_WORD) // 4
            if self.host_result is None or not self.host_result.valid[word]:
                return 0
            return self.host_result.word[word]
        if addr == regs.SYMBOL_ENTRY:
            # the entry as stored, so an invalid entry keeps the SLOT and PARTITION written
            valid, slot, partition = self.symbols.get(self.symbol_index, (False, 0, 0))
            if self.bad_words.get((regs.ARR_SYMBOL, self.symbol_index)):
                raise ValueError("a host read of an uncorrectable symbol entry returns a value "
                                 "that the specification does not give")
            return self.host_table_read(regs.ARR_SYMBOL, self.symbol_index,
                                        regs.encode_symbol(valid, slot, partition))
        if addr == regs.SCRUB_INTERVAL:
            return self.scrub_interval
        if addr == regs.SYMBOL_INDEX:
            return self.symbol_index
        if addr == regs.MODEL_ADDR:
            return self.model_addr & 0x7FFF
        if addr == regs.MODEL_DATA0:
            return self.model_data0
        if addr == regs.MODEL_DATA1:
            return self.model_data1 & 0x13F
        if addr == regs.MODEL_CRC:
            return self.model_crc
        if regs.FILTER_BASE + 0x80 <= addr < regs.FILTER_BASE + 0x100:
            return 0
        if regs.FILTER_BASE <= addr < regs.FILTER_BASE + 0x80:
            entry, port = (addr - regs.FILTER_BASE) // 8, addr & 4
            value = self.filter_port[entry] & 0x8000FFFF if port else self.filter_addr[entry]
            return self.host_table_read(regs.ARR_FILTER, (entry, port), value, index=entry)
        raise ValueError(f"no expected value for register 0x{addr:04x}")

    # -------------------------------------------------------------------------
    # Output FIFO and records
    # -------------------------------------------------------------------------

    def set_sink_stalled(self, stalled):
        self.fifo_stalled = stalled
        if not stalled:
            self.fifo_occupancy = 0

    def _queue(self, record):
        if self.drop_pending:
            self.hit("record_dropped_flag")
            record.beat0 |= 1 << 8
            self.drop_pending = False
        if self.fifo_stalled:
            self.fifo_occupancy += 1
        assert self.fifo_occupancy + self.fifo_reserved <= OUT_FIFO_RECORDS
        position = self.out_fifo_position
        self.out_fifo_position = (position + 1) % OUT_FIFO_RECORDS
        armed = self.take_inject(regs.ARR_OUT_FIFO)
        if armed is not None:
            # the record is sent as read
            if armed["double"]:
                record.beat0 ^= self._flip_mask(armed, 64)
            self.ecc_event(regs.ARR_OUT_FIFO, armed["double"], position, record.beat0 >> 32)
        self.records.append(record)

    def _admit_signal(self, first):
        free = OUT_FIFO_RECORDS - self.fifo_occupancy
        need = 2 if first else 1
        return free - self.fifo_reserved >= need

    # -------------------------------------------------------------------------
    # Frames
    # -------------------------------------------------------------------------

    def frame_start(self):
        if self.pending is not None:
            kind, target = self.pending
            self.pending = None
            if self.slots[target].verified:
                self.hit("model_swap")
                self.previous_slot = self.active_slot
                self.active_slot = target
                self.slots[target].retired = False
            else:
                self.activate_refused = True

    def process_frame(self, frame):
        self.frame_start()
        self.count("FRAMES")
        data = frame.data
        reason = self._acceptance(data)
        if reason is not None:
            self.count(reason)
            self.hit(f"frame_{reason.lower()}")
            return
        self.count("PACKETS")
        if frame.payload_offset == 46:
            self.hit("frame_vlan_packet")
        if frame.mode:
            self.hit("frame_burst")
        total_length = struct.unpack(">H", data[frame.payload_offset - 26:
                                                frame.payload_offset - 24])[0]
        if len(data) > frame.payload_offset - 28 + total_length:
            self.hit("frame_padding_after_total_length")
        pkt_id = self.next_pkt_id
        self.next_pkt_id = (self.next_pkt_id + 1) & 0xFFFFFFFF
        l2 = frame.payload_offset - 28
        total = struct.unpack(">H", data[l2 + 2:l2 + 4])[0]
        end = l2 + total
        length_error = len(data) < end
        payload = data[frame.payload_offset:min(end, len(data))]
        declared = total - 28
        armed = self.take_inject(regs.ARR_INGRESS_BUF)
        self.buffer_error = None if armed is None else armed["double"]
        self._packet(frame, pkt_id, payload, declared, length_error, frame.tuser)

    def _acceptance(self, data):
        if not self.enable or self.initializing:
            return "DROP_NOT_READY"
        l2 = 14
        if len(data) >= 14 and data[12:14] == b"\x81\x00":
            l2 = 18
        if len(data) < l2 + 28:
            return "DROP_RUNT"
        if data[l2 - 2:l2] != b"\x08\x00":
            return "DROP_ETHERTYPE"
        ip = data[l2:l2 + 20]
        if ip[0] != 0x45:
            return "DROP_IP_HEADER"
        total = 0
        for i in range(0, 20, 2):
            total += (ip[i] << 8) | ip[i + 1]
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        if total != 0xFFFF:
            return "DROP_IP_CHECKSUM"
        flags_frag = struct.unpack(">H", ip[6:8])[0]
        if flags_frag & 0x2000 or flags_frag & 0x1FFF:
            return "DROP_FRAGMENT"
        if ip[9] != 17:
            return "DROP_PROTOCOL"
        total_length = struct.unpack(">H", ip[2:4])[0]
        udp_length = struct.unpack(">H", data[l2 + 24:l2 + 26])[0]
        if total_length < 44 or total_length > 1500 or udp_length != total_length - 20:
            return "DROP_LENGTH"
        dst = struct.unpack(">I", ip[16:20])[0]
        port = struct.unpack(">H", data[l2 + 22:l2 + 24])[0]
        # Every frame that reaches the filter reads all 32 words. A fault found here
        # carries the ID that the frame takes if accepted, even when it is dropped.
        words = [(regs.ARR_FILTER, (i, half), i) for i in range(16) for half in (0, 4)]
        missing = {key[0] for _, key in self.read_group(words, self.next_pkt_id)}
        for i in range(16):
            entry = self.filter_port[i]
            if (entry >> 31 & 1 and self.filter_addr[i] == dst and (entry & 0xFFFF) == port
                    and i not in missing):
                return None
        return "DROP_FILTER"

    # -------------------------------------------------------------------------
    # Packets: framing, sequence and speculation
    # -------------------------------------------------------------------------

    def _packet(self, frame, pkt_id, payload, declared, length_error, tuser):
        slot = self.active_slot
        packet = dict(id=pkt_id, slot=slot, signals=0, read=set(),
                      spec={}, modified=set(), frame=frame, bad_entries={}, newest={}, entries=[],
                      earlier={}, lookups=0, version_lookup={})
        if self.buffer_error is not None:
            # the first beat written after arming is read back for this packet
            self.ecc_event(regs.ARR_INGRESS_BUF, self.buffer_error, 0, pkt_id)
            packet["buffer_ecc"] = self.buffer_error
            self.buffer_error = None
        format_error = False
        gapped = False
        partition = payload[0] if payload else 0
        if payload:
            packet["partition_byte"] = True

        if len(payload) < 16:
            self._end_packet(packet, partition, False, None, False, tuser, length_error)
            return
        flags = payload[1]
        count = struct.unpack("<H", payload[2:4])[0]
        sequence = struct.unpack("<Q", payload[8:16])[0]

        if partition >= PARTITIONS:
            self._end_packet(packet, partition, False, None, True, tuser, length_error)
            return

        skip = 0
        if count == 0:
            self.hit("packet_heartbeat")
        if flags & 1:
            gapped = True
            self.hit("sequence_reset_flag")
        elif not self.synced[partition]:
            gapped = False
        else:
            distance = (sequence - self.expected[partition]) & (2**64 - 1)
            if distance >= 2**63:
                distance -= 2**64
            if distance > 0:
                gapped = True
                self.hit("sequence_gap")
            elif distance < 0:
                if distance + count <= 0:
                    self.count("PKT_DUPLICATE")
                    self.hit("sequence_duplicate")
                    # the ingress buffer counts its own causes before the packet is
                    # classified, so a duplicate still counts its uncorrectable beat
                    if packet.get("buffer_ecc"):
                        self.count("PKT_BUFFER_ECC")
                    return
                skip = -distance
                self.count("PKT_PARTIAL_DUPLICATE")
                self.hit("sequence_partial_duplicate")
        if sequence + count >= 2**64:
            self.hit("sequence_wrap")
        packet["partition"] = partition
        packet["gapped"] = gapped
        packet["epoch_eff"] = (self.epoch[partition] + int(gapped)) & 0xFFFFFFFF

        position = 16
        index = 0
        writes = getattr(frame, "writes", {})
        while index < count:
            # host writes that the test places between two messages of this packet
            for entry in writes.get(index, []):
                entry["resp"] = self.write(entry["addr"], entry["data"])
            if position >= declared:
                format_error = True
                break
            # a header cut by the end of the payload runs past it, whatever its LENGTH
            if position + 4 > declared:
                self.hit("message_header_past_payload")
                format_error = True
                break
            if position + 4 > len(payload):
                break
            length = struct.unpack("<H", payload[position:position + 2])[0]
            if length < 16 or length > 64 or position + length > declared:
                format_error = True
                break
            if index < skip:
                self.count("MSG_DUPLICATE")
            else:
                self.count("MESSAGES")
                message = payload[position:position + length]
                self._message(packet, index, message, length, frame.payload_offset + position)
            position += length
            index += 1
            if position > len(payload):
                break
        else:
            if position < declared and not length_error:
                format_error = True
        self._end_packet(packet, partition, gapped, (sequence + count) & (2**64 - 1),
                         format_error, tuser, length_error)

    def _end_packet(self, packet, partition, gapped, next_expected, format_error, tuser,
                    length_error):
        # only the first lookups of the packet after a commit can meet its drain
        self.undrained = {}

        # the last message's version is written at the end, committing or not
        if self._write_version(packet):
            self.hit("scb_flip_at_packet_end")

        table_bad = self.table_corrupt()
        buffer_ecc = bool(packet.get("buffer_ecc"))
        sequence_commit = not (tuser or length_error or format_error or buffer_ecc)
        commit = sequence_commit and not table_bad
        if buffer_ecc:
            self.count("PKT_BUFFER_ECC")
            self.hit("abort_buffer_ecc")
        if format_error or length_error:
            self.fault(regs.F_FORMAT, 0, partition if "partition_byte" in packet else 0,
                       packet["id"])
            self.count("PKT_FORMAT_ERROR")
            self.hit("abort_length_error" if length_error else "abort_format_error")
        if tuser:
            self.count("PKT_TUSER_ERROR")
            self.hit("abort_tuser")
            if packet.get("handover_last_beat"):
                self.hit("handover_in_last_beat_with_tuser")
        if table_bad:
            self.hit("abort_corrupt_table")
        if not commit and packet["modified"]:
            self.hit("abort_discards_updates")
        if commit:
            self.count("PKT_COMMITTED")
            for instrument, state in packet["spec"].items():
                self.state[instrument] = state
            # The drain writes the entries in commit order, which is the order of their
            # allocation, so a version opened on a lost MAP word follows the others. An
            # earlier version counts only if it was modified before the loss.
            drained = [instrument for instrument, lost in packet["entries"]
                       if lost or packet["earlier"].get(instrument,
                                                        instrument in packet["modified"])]
            self.count("STATE_WRITES", len(drained))
            if len(drained) > len(set(drained)):
                self.hit("drain_rewrites_lost_instrument")
            for instrument in drained:
                self.write_word(regs.ARR_STATE, instrument)
            # the drain reads every entry, and finds the flips that no later write replaced
            for entry, double in sorted(packet["bad_entries"].items()):
                instrument = packet["entries"][entry][0]
                found = self.ecc_event(regs.ARR_SCB, double, instrument, packet["id"])
                if double:
                    self.state[instrument] = self.stale_row(packet["epoch_eff"])
                self.undrained[instrument] = (double, found)
        else:
            self.count("PKT_ABORTED")
        # a corrupt table aborts the state but the sequence rules still commit
        if sequence_commit:
            self.expected[partition] = next_expected
            self.synced[partition] = True
            if gapped or table_bad:
                # a table-corrupt abort declares a gap on its partition
                if table_bad:
                    self.hit("abort_corrupt_table_gap" if not gapped
                             else "abort_corrupt_table_gapped")
                self.epoch[partition] = (self.epoch[partition] + 1) & 0xFFFFFFFF
                self.count("GAPS")
                self.irq_gap = True
                self.fault(regs.F_GAP, 0, partition, packet["id"])
        if packet["signals"]:
            self.hit("record_confirm" if commit else "record_retract")
            kind = REC_CONFIRM if commit else REC_RETRACT
            self.count("CONFIRMS" if commit else "RETRACTS")
            beat0 = kind | packet["id"] << 32
            self.fifo_reserved -= 1
            self._queue(Record(beat0, packet["signals"] & 0xFF, group=packet["frame"].group,
                               note=f"{'confirm' if commit else 'retract'} packet {packet['id']}"))

    # -------------------------------------------------------------------------
    # Messages: extraction, context, update and features
    # -------------------------------------------------------------------------

    def _field_value(self, message, reg):
        offset = (reg >> 1) & 0x3F
        size = 8 if reg >> 7 & 1 else 4
        kind = (reg >> 8) & 3
        big_endian = reg >> 10 & 1
        frac = (reg >> 11) & 0x3F
        raw = int.from_bytes(message[offset:offset + size], "big" if big_endian else "little")
        if kind == KIND_FP32:
            return raw
        if kind == KIND_SYMBOL:
            return fp.from_fixed(raw, False, False, frac)
        return fp.from_fixed(raw, kind == KIND_SIGNED, size == 8, frac)

    @staticmethod
    def _usable(reg):
        kind = (reg >> 8) & 3
        return (reg & 1 and ((reg >> 1) & 0x3F) >= 4
                and not (kind in (KIND_FP32, KIND_SYMBOL) and reg >> 7 & 1))

    def _message(self, packet, index, message, length, frame_offset):
        msg_type = message[2]
        if msg_type < 16:
            # the type word and the 16 field words of the type, enabled or not
            self.read_group([(regs.ARR_TYPE, msg_type, msg_type)]
                            + [(regs.ARR_FIELD, 16 * msg_type + f, 16 * msg_type + f)
                               for f in range(16)], packet["id"])
        type_reg = self.type_reg[msg_type] if msg_type < 16 else 0
        self.hit(f"message_start_lane_{frame_offset % 8}")
        if not type_reg & 1:
            self.count("MSG_UNKNOWN_TYPE")
            self.hit("message_unknown_type")
            return
        evaluate = bool(type_reg >> 1 & 1)
        snapshot = bool(type_reg >> 2 & 1)
        symbol_field = (type_reg >> 4) & 0xF
        marker_field = (type_reg >> 8) & 0xF
        fields = self.field_reg[msg_type]

        def end_of(reg):
            return ((reg >> 1) & 0x3F) + (8 if reg >> 7 & 1 else 4)

        symbol_reg = fields[symbol_field]
        marker_reg = fields[marker_field]
        if (not self._usable(symbol_reg) or not self._usable(marker_reg)
                or (symbol_reg >> 8) & 3 != KIND_SYMBOL):
            self.count("MSG_FORMAT")
            return
        handover = max(end_of(symbol_reg), end_of(marker_reg))
        if handover > length:
            self.count("MSG_FORMAT")
            self.hit("message_handover_beyond_length")
            return
        if end_of(symbol_reg) > len(message):
            # the frame ended before the symbol field: no lookup
            return
        # A frame that ended after the symbol field and before byte H - 1 leaves a lookup
        # that counts and reports its ECC events as any lookup does. The message is never
        # handed to the model, so it updates nothing and evaluates nothing.
        cut = handover > len(message)

        present = [False] * 16
        value = [0] * 16
        for f in range(16):
            reg = fields[f]
            if cut or not self._usable(reg) or end_of(reg) > handover:
                continue
            present[f] = True
            value[f] = self._field_value(message, reg)
        symbol_offset = (symbol_reg >> 1) & 0x3F
        order = "big" if symbol_reg >> 10 & 1 else "little"
        symbol = int.from_bytes(message[symbol_offset:symbol_offset + 4], order)
        value[symbol_field] = fp.from_fixed(symbol, False, False, (symbol_reg >> 11) & 0x3F)

        # every message from here on makes a lookup, resolved or skipped
        packet["lookups"] += 1
        lookup = packet["lookups"]

        if symbol < SYMBOLS and self.read_words(regs.ARR_SYMBOL, [symbol], lambda key: key,
                                                packet["id"]):
            # the uncorrectable entry is rewritten invalid
            self.write_word(regs.ARR_SYMBOL, symbol)
            self.symbols.pop(symbol, None)
        if symbol >= SYMBOLS or not self.symbols.get(symbol, (False,))[0]:
            self.count("MSG_UNKNOWN_SYMBOL")
            self.hit("message_unknown_symbol")
            return
        _, instrument, partition = self.symbols[symbol]
        if partition != packet["partition"]:
            self.count("MSG_PARTITION_MISMATCH")
            self.hit("message_partition_mismatch")
            return
        last_byte = frame_offset + handover - 1
        if not cut and last_byte // 8 == (len(packet["frame"].data) - 1) // 8:
            packet["handover_last_beat"] = True
            self.hit("handover_in_last_beat")
        history = packet.setdefault("history", [])
        if history and history[-1] == instrument:
            self.hit("instrument_back_to_back")
        elif instrument in history:
            previous = len(history) - 1 - history[::-1].index(instrument)
            between = len(set(history[previous + 1:]))
            self.hit("instrument_return_after_1" if between == 1
                     else "instrument_return_after_2_or_more")
        history.append(instrument)

        was_active = packet.get("active") == instrument
        lookups_between = lookup - packet["version_lookup"].get(instrument, lookup) - 1
        packet["version_lookup"][instrument] = lookup
        self._write_version(packet)
        packet["active"] = instrument
        if self._lookup_map(packet, instrument):
            # a lost word opens a poisoned version, which makes no update, and its lookup
            # waits for the drain
            self.undrained.pop(instrument, None)
            self.hit("map_word_lost")
            self.count("STATE_READS")
            if instrument in packet["read"]:
                packet["earlier"].setdefault(instrument, instrument in packet["modified"])
            packet["read"].add(instrument)
            packet["newest"][instrument] = len(packet["entries"])
            packet["entries"].append((instrument, True))
            packet["spec"][instrument] = self.stale_row(packet["epoch_eff"])
            self._read_programs(packet, msg_type)
            if evaluate and not cut:
                self.count("EVAL_SUPPRESSED")
                self.evaluations.append(Evaluation(packet["id"], index, instrument, None, 0,
                                                   "suppressed, MAP word"))
            return
        if instrument not in packet["read"]:
            packet["read"].add(instrument)
            packet["newest"][instrument] = len(packet["entries"])
            packet["entries"].append((instrument, False))
            self.count("STATE_READS")
            pending = self.undrained.pop(instrument, None)
            if pending is not None:
                self._lookup_meets_drain(packet, instrument, pending, evaluate, snapshot)
            if (instrument not in packet["spec"]
                    and self.read_words(regs.ARR_STATE, [instrument], lambda key: key,
                                        packet["id"])):
                # the row is rewritten stale, and the message has no further effect
                self.write_word(regs.ARR_STATE, instrument)
                self.state[instrument] = self.stale_row(packet["epoch_eff"])
                self.hit("state_row_uncorrectable")
                self._read_programs(packet, msg_type)
                if evaluate and not cut:
                    self.count("EVAL_SUPPRESSED")
                    self.evaluations.append(Evaluation(packet["id"], index, instrument, None, 0,
                                                       "suppressed, state row"))
                return
        elif packet["newest"][instrument] in packet["bad_entries"] and was_active:
            # the active context serves the message, and its own version replaces the entry
            self.hit("scb_flip_behind_active_context")
        elif packet["newest"][instrument] in packet["bad_entries"]:
            # With one lookup between, the version may still be in flight, and whether the
            # flip is found depends on timing
            if lookups_between < 2:
                raise ValueError(f"packet {packet['id']}: a flipped buffer entry of instrument "
                                 f"{instrument} meets a lookup with one lookup between, an "
                                 "order-free case")
            if lookups_between == 2:
                self.hit("scb_lookup_at_bound")
            # The lookup reads the instrument's newest version from the buffer, and the
            # entry is written back corrected, or as an unreadable version
            double = packet["bad_entries"].pop(packet["newest"][instrument])
            self.ecc_event(regs.ARR_SCB, double, instrument, packet["id"])
            if double:
                self.hit("scb_lookup_uncorrectable")
                packet["spec"][instrument] = self.stale_row(packet["epoch_eff"])
                self._read_programs(packet, msg_type)
                if evaluate and not cut:
                    self.count("EVAL_SUPPRESSED")
                    self.evaluations.append(Evaluation(packet["id"], index, instrument, None, 0,
                                                       "suppressed, SCB entry"))
                return
            self.hit("scb_lookup_corrected")
        if instrument in packet["spec"]:
            state = packet["spec"][instrument]
        else:
            state = self.instrument_state(instrument).copy()
        if state.poisoned:
            state.epoch = ~packet["epoch_eff"] & 0xFFFFFFFF
        stale = state.epoch != packet["epoch_eff"]
        self._read_programs(packet, msg_type)
        if cut:
            # the version stays as it was, and it is the packet's last
            return
        if stale:
            self.hit("message_stale_instrument")
        if snapshot:
            self.hit("message_snapshot_in_gapped_packet" if packet["gapped"]
                     else "message_snapshot")

        before_valid = [False] * 16 if (stale or snapshot) else state.valid[:]
        before_word = state.word[:]
        modified = False
        if snapshot:
            state = InstrumentState()
            state.epoch = packet["epoch_eff"]
            modified = True
        if snapshot or not stale:
            modified |= self._update(msg_type, state, present, value, before_valid, before_word)
            packet["spec"][instrument] = state
            after_valid = state.valid[:]
        else:
            after_valid = [False] * 16
        if modified:
            packet["modified"].add(instrument)

        features, missing = self._features(present, value, before_valid, before_word,
                                           after_valid, state.word)
        if evaluate:
            self._evaluate(packet, index, instrument, symbol, features, missing,
                           frame_offset + handover - 1)

    def _read_programs(self, packet, msg_type):
        """Every message that resolves reads the 32 update words of its type and the 64
        feature words, a cut one and one whose version is unreadable included
        (Interface Specification, sections 7.3 and 14.4)."""
        self.read_group([(regs.ARR_UPDATE, (msg_type, w, half), 16 * msg_type + w)
                         for w in range(16) for half in (0, 1)]
                        + [(regs.ARR_FEATURE, j, j) for j in range(FEATURES)], packet["id"])

    def _lookup_meets_drain(self, packet, instrument, pending, evaluate, snapshot):
        """The first lookup of instrument in the packet after a commit can read the
        committed entry that holds a flip before the commit drain has written it. It then
        finds the flip as a lookup of an SCB entry, and the drain finds it again
        (Interface Specification, sections 14.4 and 14.5). The specification does not
        order the two, so the lookup's event and fault entry are optional. A double flip
        then also leaves the message no update and no evaluation, while a drain that came
        first leaves it a stale instrument, so the model refuses an evaluating message or
        a snapshot there."""
        double, drain_fault = pending
        if (regs.ARR_STATE, instrument) in self.bad_words:
            raise ValueError(f"packet {packet['id']}: instrument {instrument} has a flipped "
                             "state row and an undrained flipped entry")
        if double and (evaluate or snapshot):
            raise ValueError(f"packet {packet['id']}: the first message of instrument "
                             f"{instrument} evaluates or is a snapshot while a double flip "
                             "of its committed entry may wait for the drain, an order-free "
                             "case")
        self.hit("scb_lookup_meets_drain")
        self.optional_ecc_event(regs.ARR_SCB, double, instrument, packet["id"], drain_fault)

    def _write_version(self, packet):
        """The version of the packet's last resolved message is written into its
        instrument's newest buffer entry, before the next message's lookup or at the
        packet end. The write takes an armed SCB flip, and a clean write replaces an
        entry that an earlier message of the same instrument flipped. Returns True when
        it took a flip."""
        instrument = packet.get("active")
        if instrument is None:
            return False
        entry = packet["newest"][instrument]
        armed = self.take_inject(regs.ARR_SCB)
        if armed is not None:
            packet["bad_entries"][entry] = armed["double"]
            return True
        if packet["bad_entries"].pop(entry, None) is not None:
            self.hit("scb_flipped_entry_rewritten")
        return False

    def _lookup_map(self, packet, instrument):
        """The lookup reads the instrument's MAP word and returns True when the word is
        lost (uncorrectable, or marked damaged by the scrub); a lost word is rewritten
        empty. The first lookup of a packet then writes the word with its allocation,
        which cancels the write-back of a corrected word."""
        key = (regs.ARR_MAP, instrument)
        first = instrument not in packet["read"]
        lost = instrument in self.map_damaged
        if key in self.bad_words:
            double = self.bad_words[key]
            if first:
                self.hit("map_error_first_lookup")
            # a damaged word enters no second fault
            self.ecc_event(regs.ARR_MAP, double, instrument, packet["id"],
                           fault=not (lost and double))
            lost = lost or double
            if not lost and not first:
                self.write_word(regs.ARR_MAP, instrument)
        if lost:
            self.hit("map_rewrite_empty")
            self.map_damaged.discard(instrument)
            self.write_word(regs.ARR_MAP, instrument)
            return True
        if first:
            self.write_word(regs.ARR_MAP, instrument)
        return False

    def _update(self, msg_type, state, present, value, before_valid, before_word):
        modified = False
        for w in range(STATE_WORDS):
            word0, word1 = self.update_reg[msg_type][w]
            op = word0 & 7
            source = (word0 >> 4) & 0xF
            if op == UOP_NONE or op > UOP_EWMA or not present[source]:
                continue
            x = value[source]
            s = before_word[w]
            self.hit(f"update_op_{op}")
            if not before_valid[w]:
                self.hit("update_from_missing")
                result = x
            elif op == UOP_STORE:
                result = x
            elif op == UOP_MIN:
                result = x if fp.lt_total(x, s) else s
            elif op == UOP_MAX:
                result = x if fp.lt_total(s, x) else s
            else:
                alpha = fp.bf16_to_f32(word1 & 0xFFFF)
                beta = fp.bf16_to_f32(word1 >> 16)
                product, _ = fp.mul(alpha, x)
                result, _ = fp.mul_add(beta, s, product)
            state.word[w] = result
            state.valid[w] = True
            modified = True
        return modified

    def _features(self, present, value, before_valid, before_word, after_valid, after_word):
        def operand(code):
            if code < 16:
                return present[code], value[code]
            if code < 32:
                return before_valid[code - 16], before_word[code - 16]
            if code < 48:
                return after_valid[code - 32], after_word[code - 32]
            return False, 0

        features = [0] * FEATURES
        missing = [True] * FEATURES
        for j in range(FEATURES):
            reg = self.feature_reg[j]
            op = reg & 7
            a_code = (reg >> 3) & 0x3F
            b_code = (reg >> 9) & 0x1F
            if op == FOP_OFF or op > FOP_IMBALANCE:
                continue
            a_ok, a = operand(a_code)
            if op == FOP_COPY:
                if a_ok:
                    features[j], missing[j] = a, False
                continue
            if a_code >= 32:
                continue
            b_ok, b = operand(b_code)
            if not (a_ok and b_ok):
                continue
            if op == FOP_DELTA:
                result, _ = fp.sub(a, b)
            elif op == FOP_MIN:
                result = a if fp.lt_total(a, b) else b
            elif op == FOP_MAX:
                result = a if fp.lt_total(b, a) else b
            else:
                difference, _ = fp.sub(a, b)
                total, _ = fp.add(a, b)
                e = fp.exponent(total)
                if e == 0 or e == 255:
                    self.hit("feature_imbalance_missing")
                    continue
                power = (254 - e) << 23 if e <= 253 else 0x00400000
                result, _ = fp.mul(difference, power)
            features[j], missing[j] = result, False
        return features, missing

    # -------------------------------------------------------------------------
    # Evaluation and decision
    # -------------------------------------------------------------------------

    def _evaluation_writebacks(self, packet, slot, features, missing):
        """Correctable words on the evaluation's path are corrected for it and written
        back, and a write-back takes an armed flip of its array. The write-back waits
        for free cycles of the active slot's banks, so a test must let it land before the
        next read of the word. Which of several correctable words of one bank kind an
        evaluation writes back depends on bank occupancy, so a test places at most one."""
        path = slot.image.path_words(features, missing)
        found = sorted(slot.corrected_words & path, key=word_order)
        if not found:
            return
        kinds = [word[0] for word in found]
        if len(kinds) != len(set(kinds)):
            raise ValueError("an evaluation path holds two correctable words of one bank kind")
        for word in found:
            array = word_array(word)
            self.hit(f"evaluation_writeback_{word[0]}")
            self.ecc_event(array, False, word_index(packet["slot"], word), packet["id"])
            slot.corrected_words.discard(word)
            armed = self.take_inject(array)
            if armed is not None:
                self.hit(f"evaluation_writeback_flip_{word[0]}")
                (slot.bad_words if armed["double"] else slot.corrected_words).add(word)

    def _swapped_before_read(self, packet, index):
        """The model takes a packet's evaluations before the next frame start. A test
        names in frame.reads_after_swap the messages whose evaluations reach the node and
        leaf banks only after the frame that follows at once has started, and for them a
        pending activation that will succeed has already moved the active slot."""
        if index not in getattr(packet["frame"], "reads_after_swap", ()):
            return False
        if self.pending is None or not self.slots[self.pending[1]].verified:
            raise ValueError(f"packet {packet['id']} message {index}: no swap is due at "
                             "the next frame start")
        return True

    def _evaluate(self, packet, index, instrument, symbol, features, missing, handover_byte):
        frame = packet["frame"]
        if self.table_corrupt():
            self.hit("evaluation_suppressed_table")
            self.count("EVAL_SUPPRESSED")
            self.evaluations.append(Evaluation(packet["id"], index, instrument, None, 0,
                                               "suppressed, corrupt table"))
            return
        self.count("EVALUATIONS")
        if self.scrub_interval:
            self.scrub_evaluations += 1
        if self.slots[packet["slot"]].corrected_words:
            self.active_bank_access = True
        armed = self.take_inject(regs.ARR_EVAL_QUEUE)
        position = self.eval_queue_position
        self.eval_queue_position = (position + 1) % 4
        if armed is not None:
            self.ecc_event(regs.ARR_EVAL_QUEUE, armed["double"], position, packet["id"])
            if armed["double"]:
                self.count("EVAL_SUPPRESSED_MODEL")
                self.evaluations.append(Evaluation(packet["id"], index, instrument, None, 0,
                                                   "suppressed, evaluation queue entry"))
                return
        slot = self.slots[packet["slot"]]
        if not slot.verified or slot.retired:
            self.hit("evaluation_suppressed_slot")
            self.count("EVAL_SUPPRESSED_MODEL")
            self.evaluations.append(Evaluation(packet["id"], index, instrument, None, 0,
                                               "suppressed"))
            return
        if slot.bad_words and slot.bad_words & slot.image.path_words(features, missing):
            if slot.corrected_words & slot.image.path_words(features, missing):
                raise ValueError("an evaluation path holds correctable and uncorrectable words")
            for word in sorted(slot.bad_words & slot.image.path_words(features, missing),
                               key=word_order):
                self.ecc_event(word_array(word), True, word_index(packet["slot"], word),
                               packet["id"])
                break
            slot.verified = False
            self.count("EVAL_SUPPRESSED_ECC")
            if self._swapped_before_read(packet, index):
                # only the active slot is retired
                self.hit("model_word_after_swap")
                self.evaluations.append(Evaluation(packet["id"], index, instrument, None, 0,
                                                   "suppressed, slot inactive"))
                return
            self.hit("model_slot_retired")
            self.fault(regs.F_SLOT_RETIRED, 0, packet["slot"], packet["id"])
            slot.retired = True
            self.irq_retired = True
            self.evaluations.append(Evaluation(packet["id"], index, instrument, None, 0,
                                               "suppressed, slot retired"))
            return
        if slot.corrected_words:
            self._evaluation_writebacks(packet, slot, features, missing)
        score, flags = slot.image.score(features, missing)
        for bit, name in enumerate(["inexact", "underflow", "overflow", "infinite", "invalid"]):
            if flags >> bit & 1:
                self.hit(f"score_flag_{name}")
        if (score & 0x7FFFFFFF) == 0x7F800000:
            self.hit("score_infinite")
        upper, lower = self.read_thresholds(instrument, packet["id"])
        if upper is None:
            self.count("EVAL_SUPPRESSED_ECC")
            self.evaluations.append(Evaluation(packet["id"], index, instrument, score, flags,
                                               "suppressed, threshold pair"))
            return
        if fp.is_nan(upper) or fp.is_nan(lower):
            self.hit("threshold_nan")
        if fp.is_nan(score):
            self.count("NAN_SCORES")
            self.hit("score_nan")
            self.evaluations.append(Evaluation(packet["id"], index, instrument, score, flags,
                                               "nan"))
            return
        if fp.lt_quiet(upper, score):
            side = 0
            self.hit("signal_high")
        elif fp.lt_quiet(score, lower):
            side = 1
            self.hit("signal_low")
        else:
            self.evaluations.append(Evaluation(packet["id"], index, instrument, score, flags,
                                               "no signal"))
            return
        first = packet["signals"] == 0
        if not self._admit_signal(first):
            self.hit("signal_dropped_first" if first else "signal_dropped_later")
            self.count("RECORDS_DROPPED")
            self.fault(regs.F_OUTPUT_FULL, 0, instrument, packet["id"])
            self.drop_pending = True
            self.evaluations.append(Evaluation(packet["id"], index, instrument, score, flags,
                                               "signal dropped"))
            return
        if first:
            self.fifo_reserved += 1
        packet["signals"] += 1
        self.count("SIGNALS")
        beat0 = (REC_SIGNAL | side << 9 | packet["slot"] << 10 | flags << 11
                 | (index & 0xFF) << 16 | packet["id"] << 32)
        beat1 = score | (symbol & 0x3FFF) << 32 | (instrument & 0x3FF) << 48
        mark = (frame.index, handover_byte // 8)
        self._queue(Record(beat0, beat1, mark=mark, group=frame.group,
                           note=f"signal packet {packet['id']} message {index}"))
        self.evaluations.append(Evaluation(packet["id"], index, instrument, score, flags,
                                           f"signal side {side}"))
