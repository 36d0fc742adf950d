# -----------------------------------------------------------------------------
# apb.py : APB4 register master and transfer monitor
# -----------------------------------------------------------------------------

import logging

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster

from model import registers as regs

from . import coverage


class ApbTransfer:
    def __init__(self, cycle, write, addr, wdata, strobe, rdata, error, unknown):
        self.cycle = cycle
        self.write = write
        self.addr = addr
        self.wdata = wdata
        self.strobe = strobe
        self.rdata = rdata
        self.error = error
        self.unknown = unknown

    def __repr__(self):
        kind = f"write {self.wdata:#010x}" if self.write else f"read {self.rdata:#010x}"
        return f"{kind} at {self.addr:#06x}{' PSLVERR' if self.error else ''}"


class ApbRegisters:
    """Register accesses through the cocotbext-apb master. PSLVERR is left
    out of the master's bus, so it never raises in its own task; the monitor
    reads PSLVERR and PRDATA in the cycle each transfer completes, and every
    access is checked against the error the caller expects."""

    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        bus = Apb4Bus.from_prefix(dut, "apb", optional_signals=["penable", "pstrb", "pprot"])
        self.master = ApbMaster(bus, dut.clk, timeout_max=2000)
        self.master.log.setLevel(logging.WARNING)
        self.transfers = []
        self.ready_in_reset = []
        self.reset_rise_cycle = None
        self.reset_fall_cycle = None
        self.last_rst_n = None
        self.pending = None
        self.running = True
        cocotb.start_soon(self._monitor())

    # -------------------------------------------------------------------------
    # Monitor
    # -------------------------------------------------------------------------
    @staticmethod
    def _value(handle):
        value = handle.value
        try:
            return int(value), 0
        except ValueError:
            text = str(value)
            known = int("".join(c if c in "01" else "0" for c in text), 2)
            unknown = int("".join("0" if c in "01" else "1" for c in text), 2)
            return known, unknown

    async def _monitor(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            psel, _ = self._value(dut.apb_psel)
            ready, ready_x = self._value(dut.apb_pready)
            rst_n, _ = self._value(dut.rst_n)
            if rst_n and self.last_rst_n == 0:
                self.reset_rise_cycle = self.bench.cycle
            if rst_n == 0 and self.last_rst_n != 0:
                self.reset_fall_cycle = self.bench.cycle
            self.last_rst_n = rst_n
            # the internal reset takes effect at the second edge after rst_n falls
            # (specification, reset section), so pready is judged from then on
            settled = self.reset_fall_cycle is None or self.bench.cycle - self.reset_fall_cycle >= 2
            if rst_n == 0 and settled and (ready or ready_x):
                self.ready_in_reset.append(self.bench.cycle)
            if not psel:
                continue
            enable, _ = self._value(dut.apb_penable)
            if not (enable and ready):
                continue
            write, _ = self._value(dut.apb_pwrite)
            addr, _ = self._value(dut.apb_paddr)
            wdata, _ = self._value(dut.apb_pwdata)
            strobe, _ = self._value(dut.apb_pstrb)
            rdata, rdata_x = self._value(dut.apb_prdata)
            error, error_x = self._value(dut.apb_pslverr)
            unknown = (0 if write else rdata_x) | (error_x << 32)
            self.transfers.append(ApbTransfer(self.bench.cycle, write, addr, wdata, strobe,
                                              rdata, error, unknown))
            if not write and not rdata_x and getattr(self.bench, "coverage_on", False):
                self._sample_error_code(addr, rdata)

    @staticmethod
    def _sample_error_code(addr, rdata):
        """An error code is covered when its counter reads non-zero or the log
        shows it."""
        offset = addr - regs.ERR_COUNT_BASE
        if 0 <= offset < 4 * (regs.NUM_CODES + 1) and offset % 4 == 0 and rdata:
            code = offset // 4
            if code:
                coverage.sample_error_code(code)
        elif addr == regs.ERR_LOG_CODE and rdata >> 31:
            coverage.sample_error_code(rdata & 0x1F)

    # -------------------------------------------------------------------------
    # Accesses
    # -------------------------------------------------------------------------
    def _last(self, write, addr):
        if not self.transfers:
            self.bench.fail(f"APB {'write' if write else 'read'} of {addr:#06x} completed "
                            f"without a transfer seen on the bus")
        transfer = self.transfers[-1]
        if transfer.write != write or transfer.addr != addr:
            self.bench.fail(f"APB monitor saw {transfer}, expected the "
                            f"{'write' if write else 'read'} of {addr:#06x}")
        if transfer.unknown:
            self.bench.fail(f"APB {transfer} has unknown bits {transfer.unknown:#x}")
        return transfer

    def _check_error(self, transfer, error):
        if transfer.error != int(error):
            self.bench.fail(f"APB {transfer}: PSLVERR {transfer.error}, expected {int(error)}")

    async def write(self, addr, value, strobe=0xF, error=False):
        count = len(self.transfers)
        await self.master.write(addr, value & 0xFFFF_FFFF, strb=strobe)
        await self._settle(count)
        transfer = self._last(True, addr)
        self._check_error(transfer, error)
        return transfer

    async def read(self, addr, error=False):
        count = len(self.transfers)
        await self.master.read(addr)
        await self._settle(count)
        transfer = self._last(False, addr)
        self._check_error(transfer, error)
        if error and transfer.rdata != 0:
            self.bench.fail(f"APB {transfer}: a read answered PSLVERR must read zero")
        return transfer.rdata

    async def _settle(self, count):
        # the master returns in the read-only phase of the completing cycle,
        # so the monitor may not have logged it yet
        for _ in range(3):
            if len(self.transfers) > count:
                return
            await RisingEdge(self.dut.clk)
        self.bench.fail(f"APB access returned, but no completed transfer was seen "
                        f"({len(self.transfers) - count} new)")

    def stop(self):
        self.running = False
