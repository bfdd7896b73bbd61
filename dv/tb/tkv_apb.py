"""APB4 accesses placed on chosen cycles, and a per-cycle watch of o_irq and o_req_ready."""

from __future__ import annotations

import random
from dataclasses import dataclass
from typing import Optional, Sequence

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tkv_env import Env, TestbenchError


@dataclass
class Transfer:
    address: int
    write: bool = False
    data: int = 0
    strobe: int = 0xF
    # Filled in by the port
    value: int = 0
    error: int = 0
    cycle: int = -1


class RegisterPort:
    """Drives the register port under the environment's APB lock, so it can
    be mixed with the environment's own reads. A transfer's cycle is the
    testbench cycle of its access phase, the one whose closing rising edge
    completes it, in the numbering the scoreboard uses for acceptances."""

    def __init__(self, env: Env, seed: int):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(seed)
        self.irq: dict[int, int] = {}
        self.req_ready: dict[int, int] = {}
        self._watch = cocotb.start_soon(self._sample())

    async def _sample(self) -> None:
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            self.irq[self.env.cycle] = int(dut.o_irq.value)
            self.req_ready[self.env.cycle] = int(dut.o_req_ready.value)

    def _setup(self, transfer: Transfer) -> None:
        dut = self.dut
        dut.i_psel.value = 1
        dut.i_penable.value = 0
        dut.i_pwrite.value = int(transfer.write)
        dut.i_paddr.value = transfer.address
        dut.i_pwdata.value = transfer.data if transfer.write else self.rng.getrandbits(32)
        dut.i_pstrb.value = transfer.strobe if transfer.write else 0
        # PPROT is ignored by the block, so every access drives a random value
        dut.i_pprot.value = self.rng.randrange(8)

    async def run(self, transfers: Sequence[Transfer], at: Optional[int] = None) -> Sequence[Transfer]:
        """Back-to-back transfers, two cycles each. With at, the first access
        phase falls in that cycle."""
        dut = self.dut
        env = self.env
        async with env.apb.lock:
            await env.wait_apb()
            if at is not None:
                while env.cycle < at - 2:
                    await RisingEdge(dut.i_clk)
                    env.raise_error()
                if env.cycle != at - 2:
                    raise TestbenchError(f"an APB access for cycle {at} was asked for at cycle {env.cycle}")
            for transfer in transfers:
                await FallingEdge(dut.i_clk)
                self._setup(transfer)
                await FallingEdge(dut.i_clk)
                dut.i_penable.value = 1
                await ReadOnly()
                transfer.cycle = env.cycle
                if int(dut.o_pready.value) != 1:
                    raise TestbenchError(
                        f"APB {'write' if transfer.write else 'read'} of 0x{transfer.address:03x} saw o_pready low in its access cycle {env.cycle}"
                    )
                transfer.error = int(dut.o_pslverr.value)
                transfer.value = int(dut.o_prdata.value) if not transfer.write else 0
            if at is not None and transfers[0].cycle != at:
                raise TestbenchError(f"APB access meant for cycle {at} ran in cycle {transfers[0].cycle}")
            await FallingEdge(dut.i_clk)
            dut.i_psel.value = 0
            dut.i_penable.value = 0
            dut.i_pwrite.value = 0
            dut.i_pstrb.value = 0
            dut.i_pprot.value = 0
        env.raise_error()
        return transfers

    async def access(self, address: int, write: bool = False, data: int = 0, strobe: int = 0xF, at: Optional[int] = None) -> Transfer:
        transfer = Transfer(address, write, data, strobe)
        await self.run([transfer], at)
        return transfer

    async def read(self, address: int, at: Optional[int] = None) -> int:
        transfer = await self.access(address, at=at)
        if transfer.error:
            raise TestbenchError(f"read of register 0x{address:03x} returned PSLVERR at cycle {transfer.cycle}")
        return transfer.value

    async def write(self, address: int, data: int, strobe: int = 0xF, at: Optional[int] = None) -> Transfer:
        transfer = await self.access(address, write=True, data=data, strobe=strobe, at=at)
        if transfer.error:
            raise TestbenchError(f"write of 0x{data:08x} to register 0x{address:03x} returned PSLVERR at cycle {transfer.cycle}")
        return transfer

    async def read_many(self, addresses: Sequence[int]) -> list[int]:
        transfers = await self.run([Transfer(address) for address in addresses])
        for transfer in transfers:
            if transfer.error:
                raise TestbenchError(f"read of register 0x{transfer.address:03x} returned PSLVERR at cycle {transfer.cycle}")
        return [transfer.value for transfer in transfers]
