"""AXI4 read subordinate and protocol checker on the translation unit's AR and R channels."""

from __future__ import annotations

import random
from collections import deque
from dataclasses import dataclass
from typing import Callable, Optional

from tkv_xlate_model import ErrKind, ModelError, Params, Resp, TableMemory

AXI_ID_COUNT = 16
ARLEN_ONE = 0
ARSIZE_8B = 3
ARBURST_INCR = 1
ARLOCK_NORMAL = 0
# Testbench cycle c ends at edge c, so the cycle that starts at r+1 is r+2
REPRESENT_AFTER_BEAT = 2


class AxiProtocolError(AssertionError):
    pass


@dataclass
class PendingRead:
    arid: int
    address: int
    ar_cycle: int
    due: int
    data: int
    # Forced outcome of the beat, None for OKAY with RLAST high
    fault: Optional[str] = None


@dataclass
class Injection:
    """One fault for the next read that matches, or a stray beat."""

    kind: str  # slverr, decerr, exokay, no_last or bad_id
    address: Optional[int] = None
    used: bool = False


@dataclass
class Beat:
    cycle: int
    rid: int
    data: int
    resp: int
    last: int
    read: Optional[PendingRead]


@dataclass
class SubordinateConfig:
    latency: tuple[int, int] = (2, 12)
    arready_probability: float = 1.0
    # Rates per beat of each fault
    slverr_rate: float = 0.0
    decerr_rate: float = 0.0
    exokay_rate: float = 0.0
    no_last_rate: float = 0.0
    # Rate per cycle of a beat with an RID of no outstanding read
    bad_id_rate: float = 0.0
    # Among due reads, answer a random one rather than the oldest
    out_of_order: bool = True
    # Take the data at the AR handshake, or when the beat is sent
    sample_at_ar: bool = True


@dataclass
class ArState:
    valid: int = 0
    payload: tuple = ()
    present_cycle: Optional[int] = None


class AxiReadSubordinate:
    """Answers every AR with one R beat from the table memory after a random
    latency, out of order across IDs, and checks every AR and R cycle
    against the unit's interface. The environment calls drive after each
    falling edge and sample at the read-only point of the same cycle."""

    def __init__(self, dut, params: Params, memory: TableMemory, rng: random.Random, config: Optional[SubordinateConfig] = None):
        self.dut = dut
        self.params = params
        self.memory = memory
        self.rng = rng
        self.config = config or SubordinateConfig()
        self.reads: dict[int, PendingRead] = {}
        self.injections: deque[Injection] = deque()
        self.beat: Optional[Beat] = None
        self.arready = 0
        self.ar = ArState()
        self.history: list[Beat] = []
        # Edge of the last beat of each ID, which is presented again from
        # the cycle that starts at that edge plus 1
        self.last_beat: dict[int, int] = {}
        self.ar_log: list[tuple[int, int, int]] = []
        # Cycles with AR valid and ready low, and reads waiting for AR
        self.ar_wait_cycles = 0
        self.on_ar: Optional[Callable[[int, int, int, int], None]] = None
        self.on_beat: Optional[Callable[[Beat], None]] = None
        self.check_attributes: Optional[Callable[[int, int, int], None]] = None
        self.held_arready: Optional[int] = None
        # While beats are held, only reads of these addresses and this many
        # more are answered
        self.hold_beats = False
        self.pass_addresses: set[int] = set()
        self.allow_beats = 0
        self._idle_outputs()

    def _idle_outputs(self) -> None:
        dut = self.dut
        dut.i_axi_arready.value = 0
        dut.i_axi_rvalid.value = 0
        dut.i_axi_rid.value = 0
        dut.i_axi_rdata.value = 0
        dut.i_axi_rresp.value = 0
        dut.i_axi_rlast.value = 0

    # Test controls

    def inject(self, kind: str, address: Optional[int] = None) -> Injection:
        if kind not in ("slverr", "decerr", "exokay", "no_last", "bad_id"):
            raise ValueError(f"unknown AXI fault {kind!r}")
        injection = Injection(kind, address)
        self.injections.append(injection)
        return injection

    def hold_arready(self, value: Optional[int]) -> None:
        """Force ARREADY to a value, or None to go back to the random choice."""
        self.held_arready = value

    def outstanding(self) -> int:
        return len(self.reads)

    def reset(self) -> None:
        """The subordinate is reset with the unit, so reads in flight are dropped."""
        self.reads.clear()
        self.last_beat.clear()
        self.beat = None
        self.ar = ArState()
        self.arready = 0
        self._idle_outputs()

    # Per cycle

    def drive(self, cycle: int, in_reset: bool) -> None:
        dut = self.dut
        config = self.config
        if in_reset:
            self._idle_outputs()
            self.beat = None
            return

        if self.held_arready is not None:
            self.arready = self.held_arready
        else:
            self.arready = int(self.rng.random() < config.arready_probability)
        dut.i_axi_arready.value = self.arready

        self.beat = self._choose_beat(cycle)
        if self.beat is None:
            dut.i_axi_rvalid.value = 0
            # Payload is driven with noise while RVALID is low
            dut.i_axi_rid.value = self.rng.randrange(AXI_ID_COUNT)
            dut.i_axi_rdata.value = self.rng.getrandbits(64)
            dut.i_axi_rresp.value = self.rng.randrange(4)
            dut.i_axi_rlast.value = self.rng.randrange(2)
        else:
            beat = self.beat
            dut.i_axi_rvalid.value = 1
            dut.i_axi_rid.value = beat.rid
            dut.i_axi_rdata.value = beat.data
            dut.i_axi_rresp.value = beat.resp
            dut.i_axi_rlast.value = beat.last

    def _take_injection(self, kinds: tuple[str, ...], address: Optional[int]) -> Optional[Injection]:
        for injection in self.injections:
            if injection.kind in kinds and (injection.address is None or injection.address == address):
                self.injections.remove(injection)
                injection.used = True
                return injection
        return None

    def _choose_beat(self, cycle: int) -> Optional[Beat]:
        config = self.config
        stray = self._take_injection(("bad_id",), None)
        if stray is None and config.bad_id_rate and self.rng.random() < config.bad_id_rate:
            stray = Injection("bad_id", used=True)
        if stray is not None:
            free = [rid for rid in range(AXI_ID_COUNT) if rid not in self.reads]
            return Beat(cycle, self.rng.choice(free), self.rng.getrandbits(64), Resp.OKAY, 1, None)

        due = [read for read in self.reads.values() if read.due <= cycle]
        if self.hold_beats:
            passing = [read for read in due if read.address in self.pass_addresses]
            if not passing and due and self.allow_beats:
                self.allow_beats -= 1
                passing = due
            due = passing
        if not due:
            return None
        due.sort(key=lambda read: (read.due, read.ar_cycle))
        read = self.rng.choice(due) if config.out_of_order else due[0]

        fault = read.fault
        if fault is None:
            injection = self._take_injection(("slverr", "decerr", "exokay", "no_last"), read.address)
            if injection is not None:
                fault = injection.kind
        if fault is None:
            draw = self.rng.random()
            for name, rate in (
                ("slverr", config.slverr_rate),
                ("decerr", config.decerr_rate),
                ("exokay", config.exokay_rate),
                ("no_last", config.no_last_rate),
            ):
                if draw < rate:
                    fault = name
                    break
                draw -= rate
        data = read.data if config.sample_at_ar else self.memory.read_pair(read.address)
        resp = {"slverr": Resp.SLVERR, "decerr": Resp.DECERR, "exokay": Resp.EXOKAY}.get(fault, Resp.OKAY)
        if fault == "no_last" and self.rng.random() < 0.5:
            resp = self.rng.choice((Resp.OKAY, Resp.SLVERR))
        last = 0 if fault == "no_last" else 1
        return Beat(cycle, read.arid, data, int(resp), last, read)

    def sample(self, cycle: int, in_reset: bool) -> None:
        """Check the cycle and record its handshakes. Called at the read-only point."""
        dut = self.dut
        params = self.params

        # RREADY is high in every cycle, reset included
        rready = dut.o_axi_rready.value
        if not rready.is_resolvable or int(rready) != 1:
            raise AxiProtocolError(f"o_axi_rready is {rready} in cycle {cycle}, not 1")

        arvalid_value = dut.o_axi_arvalid.value
        if in_reset:
            self.ar = ArState()
            return
        if not arvalid_value.is_resolvable:
            raise AxiProtocolError(f"o_axi_arvalid is unknown in cycle {cycle}")
        arvalid = int(arvalid_value)

        # AR channel
        if self.ar.valid and not arvalid:
            raise AxiProtocolError(f"o_axi_arvalid fell in cycle {cycle} before its AR handshake")
        if arvalid:
            names = ("o_axi_arid", "o_axi_araddr", "o_axi_arlen", "o_axi_arsize", "o_axi_arburst", "o_axi_arlock", "o_axi_arcache", "o_axi_arprot")
            values = []
            for name in names:
                value = getattr(dut, name).value
                if not value.is_resolvable:
                    raise AxiProtocolError(f"{name} is unknown in cycle {cycle} with o_axi_arvalid high")
                values.append(int(value))
            payload = tuple(values)
            arid, address, arlen, arsize, arburst, arlock, arcache, arprot = payload
            if self.ar.valid and payload != self.ar.payload:
                raise AxiProtocolError(f"AR payload changed in cycle {cycle} while o_axi_arvalid waited for ARREADY")
            if not self.ar.valid:
                self.ar = ArState(1, payload, cycle)
                if arlen != ARLEN_ONE or arsize != ARSIZE_8B or arburst != ARBURST_INCR or arlock != ARLOCK_NORMAL:
                    raise AxiProtocolError(
                        f"AR in cycle {cycle} has ARLEN {arlen}, ARSIZE {arsize}, ARBURST {arburst}, ARLOCK {arlock}, "
                        "not one beat of 8 bytes, INCR and normal"
                    )
                if arid >= params.num_mshr:
                    raise AxiProtocolError(f"ARID {arid} in cycle {cycle} is not below NUM_MSHR {params.num_mshr}")
                if arid in self.reads:
                    raise AxiProtocolError(f"ARID {arid} presented in cycle {cycle} while its read of cycle {self.reads[arid].ar_cycle} is outstanding")
                if arid in self.last_beat and cycle < self.last_beat[arid] + REPRESENT_AFTER_BEAT:
                    raise AxiProtocolError(f"ARID {arid} presented in cycle {cycle}, too soon after its beat at edge {self.last_beat[arid]}")
                if address & 7:
                    raise AxiProtocolError(f"AR address 0x{address:x} in cycle {cycle} is not 8-byte aligned")
                if self.check_attributes is not None:
                    try:
                        self.check_attributes(cycle, arcache, arprot)
                    except ModelError as error:
                        raise AxiProtocolError(str(error)) from error
            if self.arready:
                self._accept_ar(cycle, arid, address)
            else:
                self.ar_wait_cycles += 1

        # R channel, taken in the cycle it is shown since RREADY is high
        beat = self.beat
        if beat is not None:
            # A stray beat is drawn before the cycle's AR handshake is seen.
            # One that names the ID handshaken in its own cycle answers that
            # read, because a beat names every MSHR whose AR handshake was at
            # or before its own.
            if beat.read is None and beat.rid in self.reads and self.reads[beat.rid].ar_cycle == cycle:
                beat.read = self.reads[beat.rid]
            if beat.read is not None:
                del self.reads[beat.read.arid]
                self.last_beat[beat.read.arid] = cycle
            self.history.append(beat)
            if self.on_beat is not None:
                self.on_beat(beat)

    def _accept_ar(self, cycle: int, arid: int, address: int) -> None:
        low, high = self.config.latency
        present = self.ar.present_cycle
        self.ar = ArState()
        read = PendingRead(arid, address, cycle, cycle + self.rng.randint(low, high), self.memory.read_pair(address))
        self.reads[arid] = read
        self.ar_log.append((cycle, arid, address))
        if self.on_ar is not None:
            self.on_ar(cycle, arid, address, present)

    def beats_of(self, kind: ErrKind) -> int:
        count = 0
        for beat in self.history:
            if beat.read is None:
                seen = ErrKind.BAD_ID
            elif not beat.last:
                seen = ErrKind.NO_LAST
            else:
                seen = {Resp.SLVERR: ErrKind.SLVERR, Resp.DECERR: ErrKind.DECERR, Resp.EXOKAY: ErrKind.EXOKAY}.get(beat.resp, ErrKind.NONE)
            count += seen == kind
        return count
