from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import Event


@dataclass
class ApbTransfer:
    write: bool
    address: int
    data: int = 0
    strobe: int = 0xF
    error: bool = False
    read_data: int = 0
    edge: int = 0
    done: Event = field(default_factory=Event)


class ApbDriver:

    IDLE, SETUP, ACCESS = range(3)

    def __init__(self):
        self.queue = deque()
        self.state = self.IDLE
        self.current = None
        self.first_access = False
        self.signals = (0, 0, 0, 0, 0, 0)

    async def write(self, address: int, data: int, strobe: int = 0xF) -> bool:
        transfer = ApbTransfer(True, address, data & 0xFFFFFFFF, strobe)
        self.queue.append(transfer)
        await transfer.done.wait()
        return transfer.error

    async def read(self, address: int) -> tuple[int, bool]:
        transfer = await self.read_transfer(address)
        return transfer.read_data, transfer.error

    async def read_transfer(self, address: int) -> ApbTransfer:
        transfer = ApbTransfer(False, address)
        self.queue.append(transfer)
        await transfer.done.wait()
        return transfer

    @property
    def busy(self) -> bool:
        return self.state != self.IDLE or bool(self.queue)

    # the outputs are those seen before this edge, while the signals of the previous call
    # still apply, so a transfer completes here when PREADY is already high
    def step(self, edge: int, ready: int, read_data: int, error: int):
        finished = None
        self.first_access = False
        if self.state == self.ACCESS and ready:
            finished = self.current
            finished.error = bool(error)
            finished.read_data = read_data
            finished.edge = edge
            self.state = self.IDLE
            self.current = None
            return finished, self.signals
        if self.state == self.SETUP:
            self.state = self.ACCESS
            self.first_access = True
            psel, _, write, address, data, strobe = self.signals
            self.signals = (psel, 1, write, address, data, strobe)
        elif self.state == self.IDLE:
            if self.queue:
                transfer = self.queue.popleft()
                self.current = transfer
                self.state = self.SETUP
                strobe = transfer.strobe if transfer.write else 0
                self.signals = (1, 0, int(transfer.write), transfer.address, transfer.data, strobe)
            else:
                psel, _, write, address, data, strobe = self.signals
                self.signals = (0, 0, write, address, data, strobe)
        return None, self.signals
