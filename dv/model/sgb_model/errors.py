# =============================================================================
# errors.py : fault queue, ECC counters and injected array errors
# =============================================================================

import collections

from . import regs

FAULT_QUEUE_ENTRIES = 64
ARRAYS = 16
PROGRAM_TABLES = (regs.ARR_TYPE, regs.ARR_FIELD, regs.ARR_UPDATE, regs.ARR_FEATURE)
TABLE_ARRAYS = (regs.ARR_FILTER,) + PROGRAM_TABLES
UNINITIALIZED = (regs.ARR_INGRESS_BUF, regs.ARR_SCB, regs.ARR_EVAL_QUEUE, regs.ARR_OUT_FIFO,
                 regs.ARR_FAULT_QUEUE)

# Width of the codeword that holds data bit 0 of an entry, as (inside, beyond): a position
# below inside flips a bit, and one at or above beyond flips nothing. The widths are not
# visible at the ports, so the bounds are the named data plus its SECDED check bits, and a
# position between them is refused. A state row's first codeword holds word 0 with or
# without its valid bit, and a threshold pair may be one codeword or two. None means that
# no bound is known, and positions below 32 are inside every codeword.
CODEWORD_BITS = {
    regs.ARR_INGRESS_BUF: (72, None),
    regs.ARR_FILTER:      (39, 39),
    regs.ARR_STATE:       (39, 40),
    regs.ARR_SCB:         (39, 40),
    regs.ARR_NODE:        (86, 86),
    regs.ARR_LEAF:        (72, 72),
    regs.ARR_THRESHOLD:   (39, 72),
    regs.ARR_OUT_FIFO:    (72, None),
    regs.ARR_FAULT_QUEUE: (72, 72),
}
INSIDE_ANY = 32


class Fault:
    def __init__(self, value, position, bad=None):
        self.value = value
        # faults taken before this one since reset, modulo the queue size
        self.position = position
        # injected error in the stored entry: None, "single" or "double"
        self.bad = bad
        # entries of one order-free group, of which at least one is queued
        self.group = None


class ErrorPaths:
    """Error manager state of the reference model; mixed into Engine."""

    def reset_errors(self):
        self.fault_queue = collections.deque()
        self.fault_queue_position = 0
        self.fault_overflow = False
        self.irq_overflow = False
        self.irq_init_done = True
        self.ecc_corrected = [0] * ARRAYS
        self.ecc_uncorrectable = [0] * ARRAYS
        # events that an order the specification leaves free may add, by (array, double)
        self.ecc_optional = collections.Counter()
        self.fault_groups = 0
        self.inject = None
        self.inject_reg = 0
        # until the host has seen INIT_DONE
        self.initializing = True
        # set by a test that has let the 16 cycles of UPDATE and FIELD initialization pass
        self.type_rows_initialized = False
        # injected words not yet found: (array, key) -> True for a double-bit error
        self.bad_words = {}
        # table words found uncorrectable and not rewritten
        self.corrupt_words = set()
        # MAP words that the scrub found uncorrectable and rewrote as damaged
        self.map_damaged = set()
        self.out_fifo_position = 0
        self.eval_queue_position = 0
        self.buffer_error = None

    # -------------------------------------------------------------------------
    # Fault queue and counters
    # -------------------------------------------------------------------------

    def fault(self, code, array, index, packet_id, group=None):
        """Queues a fault and returns its entry, or None when the full queue drops it.
        An entry of a group may be missing, which leaves the room and the entry that
        takes a FAULT_QUEUE flip undefined, so neither may depend on it."""
        value = (code & 0xFF) | (array & 0xFF) << 8 | (index & 0xFFFF) << 16
        value |= (packet_id & 0xFFFFFFFF) << 32
        grouped = group is not None or any(e.group is not None for e in self.fault_queue)
        if grouped and len(self.fault_queue) >= FAULT_QUEUE_ENTRIES:
            raise ValueError("an order-free fault entry meets a full fault queue")
        if grouped and self.inject is not None and self.inject["array"] == regs.ARR_FAULT_QUEUE:
            raise ValueError("an order-free fault entry meets an armed FAULT_QUEUE flip")
        if len(self.fault_queue) >= FAULT_QUEUE_ENTRIES:
            self.hit("fault_queue_overflow")
            self.fault_overflow = True
            self.irq_overflow = True
            return None
        entry = Fault(value, self.fault_queue_position)
        entry.group = group
        # An entry of a group may be missing, so the positions after it are unknown
        if group is not None or self.fault_queue_position is None:
            self.fault_queue_position = None
        else:
            self.fault_queue_position = (self.fault_queue_position + 1) % FAULT_QUEUE_ENTRIES
        armed = self.take_inject(regs.ARR_FAULT_QUEUE)
        if armed is not None:
            entry.bad = "double" if armed["double"] else "single"
            if armed["double"]:
                entry.value ^= self._flip_mask(armed, 64)
        self.fault_queue.append(entry)
        return entry

    def ecc_event(self, array, double, index, packet_id, fault=True):
        """One codeword read that found an error; fault=False counts it only. Returns
        the queued fault entry, if any."""
        if double:
            self.ecc_uncorrectable[array] = (self.ecc_uncorrectable[array] + 1) & 0xFFFFFFFF
            code = regs.F_TABLE_CORRUPT if array in TABLE_ARRAYS else regs.F_ECC_UNCORRECTED
            self.hit(f"ecc_uncorrectable_array_{array}")
        else:
            self.ecc_corrected[array] = (self.ecc_corrected[array] + 1) & 0xFFFFFFFF
            code = regs.F_ECC_CORRECTED
            self.hit(f"ecc_corrected_array_{array}")
        if fault:
            return self.fault(code, array, index, packet_id)
        return None

    def optional_ecc_event(self, array, double, index, packet_id, other):
        """A read that may or may not find the error before another read of the same
        word, whose fault entry is other. Either read's entry can be the one queued, or
        both, so the two form a group. The count may rise by one more."""
        if other is None or other not in self.fault_queue:
            raise ValueError("the entry of the other read of an order-free pair is gone")
        self.ecc_optional[(array, double)] += 1
        self.fault_groups += 1
        other.group = self.fault_groups
        code = ((regs.F_TABLE_CORRUPT if array in TABLE_ARRAYS else regs.F_ECC_UNCORRECTED)
                if double else regs.F_ECC_CORRECTED)
        self.fault(code, array, index, packet_id, group=self.fault_groups)

    # -------------------------------------------------------------------------
    # Injection
    # -------------------------------------------------------------------------

    def write_inject(self, data):
        self.inject_reg = data & 0x7FFFFF
        if data & 1:
            self.inject = dict(array=(data >> 1) & 0x1F, bit_a=(data >> 6) & 0xFF,
                               bit_b=(data >> 14) & 0xFF, double=bool(data >> 22 & 1))
            self.inject["flips"] = self._flipped_bits(self.inject)
            if self.initializing:
                self.arm_before_init()
        else:
            self.inject = None

    @staticmethod
    def _flipped_bits(armed):
        """The positions of an arming that fall inside the codeword."""
        inside, beyond = CODEWORD_BITS.get(armed["array"], (INSIDE_ANY, None))
        flips = []
        for bit in [armed["bit_a"], armed["bit_b"]] if armed["double"] else [armed["bit_a"]]:
            if bit < inside:
                flips.append(bit)
            elif beyond is None or bit < beyond:
                raise ValueError(f"bit {bit} of array {armed['array']} may or may not lie "
                                 f"inside its codeword")
        # a double arming that names one bit twice flips that bit once
        if len(flips) == 2 and flips[0] == flips[1]:
            return flips[:1]
        return flips

    def take_inject(self, array):
        """A codeword of array is written: disarms, and returns the flip with double set
        when two bits flip, or None when nothing was armed or every position lies beyond
        the codeword."""
        if self.inject is None or self.inject["array"] != array:
            return None
        armed = self.inject
        self.inject = None
        self.inject_reg &= ~1
        if not armed["flips"]:
            self.hit("inject_beyond_codeword")
            return None
        if len(armed["flips"]) < (2 if armed["double"] else 1):
            self.hit("inject_double_one_beyond_codeword")
        return dict(armed, double=len(armed["flips"]) == 2)

    @staticmethod
    def _flip_mask(armed, width):
        mask = 0
        for bit in armed["flips"]:
            if bit < width:
                mask ^= 1 << bit
        return mask

    def write_word(self, array, key):
        """Any write of one word (host, initialization, commit, rewrite or write-back):
        it repairs the word or takes the armed flip."""
        self.bad_words.pop((array, key), None)
        self.corrupt_words.discard((array, key))
        armed = self.take_inject(array)
        if armed is not None:
            self.bad_words[(array, key)] = armed["double"]

    def arm_before_init(self):
        """A flip armed while initialization runs can land in an initialization write,
        whose word depends on the cycle of the arming, so no test may rely on it. TYPE
        and FEATURE get no initialization write, so their flip waits for the next
        writer, and so does a flip of UPDATE or FIELD armed after their 16 cycles."""
        array = self.inject["array"]
        waiting = (regs.ARR_TYPE, regs.ARR_FEATURE) + UNINITIALIZED
        if self.type_rows_initialized:
            waiting += (regs.ARR_UPDATE, regs.ARR_FIELD)
        if array not in waiting:
            raise ValueError(f"a flip armed for array {array} before INIT_DONE can land in an "
                             f"initialization write that the ports do not name")

    def read_words(self, array, keys, index_of, packet_id):
        """Words of one array read in the same cycle; returns the uncorrectable keys."""
        found = self.read_group([(array, key, index_of(key)) for key in keys], packet_id)
        return [key for _, key in found]

    def read_group(self, words, packet_id, write_back=True):
        """Words (array, key, index) that one unit reads in the same cycle, listed in the
        unit's priority order. Every error is counted, and one fault is entered: a newly
        uncorrectable word first, then a correctable one. A table word that is already
        known to be uncorrectable is counted only. Correctable words are written back,
        lowest first within each array, so an armed flip lands in the lowest of them.
        write_back=False is for a read whose word is rewritten at once, which cancels
        the write-back. Returns the uncorrectable (array, key) pairs."""
        found = [(array, key, index, self.bad_words[(array, key)])
                 for array, key, index in words if (array, key) in self.bad_words]
        if not found:
            return []
        if len(found) > 1:
            self.hit("ecc_several_in_one_cycle")
        new = [item for item in found
               if item[3] and (item[0], item[1]) not in self.corrupt_words]
        correctable = [item for item in found if not item[3]]
        first = (new + correctable + [None])[0]
        doubles = []
        for item in found:
            array, key, index, double = item
            self.ecc_event(array, double, index, packet_id, fault=(item is first))
            if double:
                doubles.append((array, key))
                if array in TABLE_ARRAYS:
                    self.corrupt_words.add((array, key))
            elif write_back:
                self.write_word(array, key)
            else:
                del self.bad_words[(array, key)]
        return doubles

    def table_corrupt(self):
        return any(array in PROGRAM_TABLES for array, _ in self.corrupt_words)

    def stale_row(self, effective_epoch):
        """A poisoned version: every word invalid, the reader's epoch complemented."""
        from .engine import InstrumentState
        state = InstrumentState()
        state.epoch = ~effective_epoch & 0xFFFFFFFF
        state.poisoned = True
        return state

    def read_thresholds(self, instrument, packet_id):
        """The pair of an instrument, or None when it was uncorrectable (it is then
        rewritten as +inf and -inf)."""
        if self.read_words(regs.ARR_THRESHOLD, [instrument], lambda key: key, packet_id):
            self.hit("threshold_pair_uncorrectable")
            self.write_word(regs.ARR_THRESHOLD, instrument)
            self.thresholds[instrument] = (0x7F800000, 0xFF800000)
            return None, None
        return self.thresholds.get(instrument, (0x7F800000, 0xFF800000))

    def host_table_read(self, array, key, value, index=None):
        self.read_group([(array, key, key if index is None else index)], 0)
        return value

    def scrub_read(self, array, key, index):
        """The scrub reads one word; a correctable word is written back. An
        uncorrectable MAP word is rewritten as damaged, and an uncorrectable SYMBOL
        entry, THRESHOLD pair or STATE row is rewritten as after any other reader."""
        self.hit(f"scrub_read_array_{array}")
        if not self.read_group([(array, key, index)], 0):
            return
        if array == regs.ARR_MAP:
            self.hit("scrub_map_damaged")
            self.write_word(array, key)
            self.map_damaged.add(key)
        elif array == regs.ARR_SYMBOL:
            self.write_word(array, key)
            self.symbols[key] = (False, 0, 0)
        elif array == regs.ARR_THRESHOLD:
            self.write_word(array, key)
            self.thresholds[key] = (0x7F800000, 0xFF800000)
        elif array == regs.ARR_STATE:
            # a poisoned row reads with the complement of its reader's epoch
            self.write_word(array, key)
            self.state[key] = self.stale_row(0)

    def verify_walk(self, slot_index, slot):
        """The walk reads every word in order, writes corrected words back and stops at
        the first uncorrectable one."""
        from .engine import word_array, word_index, word_order
        words = sorted(slot.bad_words | slot.corrected_words, key=word_order)
        for word in words:
            if word in slot.bad_words:
                self.ecc_event(word_array(word), True, word_index(slot_index, word), 0)
                return
            self.ecc_event(word_array(word), False, word_index(slot_index, word), 0)
            slot.corrected_words.discard(word)
            armed = self.take_inject(word_array(word))
            if armed is not None:
                (slot.bad_words if armed["double"] else slot.corrected_words).add(word)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    def read_error_window(self, addr):
        offset = addr - regs.ERROR_BASE
        if offset in (0x00, 0x04) and any(e.group is not None for e in self.fault_queue):
            raise ValueError("FAULT_COUNT and FAULT_LO depend on an order-free fault entry")
        if 0x40 <= offset < 0xC0 and self.ecc_optional[((offset - 0x40) // 8, bool(offset & 4))]:
            raise ValueError("an ECC counter depends on an order-free event")
        if offset == 0x00:
            return len(self.fault_queue)
        if offset == 0x04:
            return self.fault_queue[0].value & 0xFFFFFFFF if self.fault_queue else 0
        if offset == 0x08:
            if not self.fault_queue:
                return 0
            # The entry is checked as it is removed, so the fault of a corrected entry
            # finds the room that the removal left
            entry = self.fault_queue.popleft()
            if entry.bad is not None and entry.position is None:
                raise ValueError("a FAULT_QUEUE flip follows an order-free fault entry")
            if entry.bad == "double":
                self.ecc_event(regs.ARR_FAULT_QUEUE, True, entry.position, 0, fault=False)
            elif entry.bad == "single":
                self.ecc_event(regs.ARR_FAULT_QUEUE, False, entry.position, 0)
            return entry.value >> 32
        if offset == 0x0C:
            return int(self.fault_overflow)
        if offset == 0x10:
            return self.scrub_interval
        if offset == 0x14:
            return self.inject_reg
        if 0x40 <= offset < 0xC0:
            array = (offset - 0x40) // 8
            return (self.ecc_uncorrectable if offset & 4 else self.ecc_corrected)[array]
        raise ValueError(f"no expected value for register 0x{addr:04x}")

    def irq_error_bits(self):
        return (int(bool(self.fault_queue)) | int(self.irq_overflow) << 1
                | int(self.irq_init_done) << 5)
