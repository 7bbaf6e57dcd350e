import cocotb
from cocotb import simulator
from cocotb.triggers import First, RisingEdge, Timer, ValueChange

from .config import CLOCK_PERIOD_PS


class Port:
    """Direct access to a harness signal of at most 32 bits."""

    def __init__(self, handle):
        self.handle = handle
        self.raw = handle._handle
        self.width = len(handle)
        self.mask = (1 << self.width) - 1
        self.last = None

    def get(self):
        return self.raw.get_signal_val_long() & self.mask

    def put(self, value):
        # Writes go straight to the simulator. The harness registers every
        # driven signal on the falling edge, so this is race free.
        if value != self.last:
            self.raw.set_signal_val_int(0, value)
            self.last = value

    def force_put(self, value):
        self.raw.set_signal_val_int(0, value)
        self.last = value


_steps_per_cycle = []


def cycle_now():
    # Raw steps, because cocotb's conversion to picoseconds is slow for a
    # call made every clock.
    if not _steps_per_cycle:
        _steps_per_cycle.append(10 ** (-12 - simulator.get_precision()) * CLOCK_PERIOD_PS)
    high, low = simulator.get_sim_time()
    return ((high << 32) | low) // _steps_per_cycle[0]


class Ticker:
    """One loop that steps every bus model once a clock.

    Each model has step(cycle), busy() and deadline(). While no model is busy
    and the harness shows no request, the loop sleeps until a request appears
    or until the earliest cycle that a model asked for.
    """

    def __init__(self, tb):
        self.tb = tb
        self.clk = tb.clk
        self.wake = tb.tb_wake
        self.wake_port = Port(tb.tb_wake)
        self.models = []
        self.cycle = 0
        self.task = None

    def add(self, model):
        self.models.append(model)

    def start(self):
        if self.task is None:
            self.task = cocotb.start_soon(self.run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def idle_until(self):
        earliest = None
        for model in self.models:
            if model.busy():
                return 0
            deadline = model.deadline()
            if deadline is not None and (earliest is None or deadline < earliest):
                earliest = deadline
        return earliest

    async def run(self):
        edge = RisingEdge(self.clk)
        models = self.models
        half = CLOCK_PERIOD_PS // 2
        while True:
            await edge
            cycle = cycle_now()
            self.cycle = cycle
            for model in models:
                model.step(cycle)
            if self.wake_port.get():
                continue
            until = self.idle_until()
            if until == 0:
                continue
            if until is None:
                await ValueChange(self.wake)
                continue
            wait_cycles = until - cycle
            if wait_cycles <= 1:
                continue
            # Land in the middle of the cycle before the deadline, so the next
            # rising edge is the deadline itself.
            await First(ValueChange(self.wake), Timer((wait_cycles - 1) * CLOCK_PERIOD_PS + half, unit="ps"))
