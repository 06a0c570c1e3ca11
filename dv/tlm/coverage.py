# Cover counts from bound checker signals

from collections import Counter

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge


def find_scope(root, names, depth=8):
    """The first scope below root, breadth first, that holds every signal in names, or None."""
    level = [root]
    for _ in range(depth):
        following = []
        for handle in level:
            try:
                keys = {str(key) for key in handle._keys()}
            except (AttributeError, TypeError):
                continue
            if all(name in keys for name in names):
                return handle
            for key in keys:
                try:
                    child = handle._get(key)
                except (AttributeError, KeyError, TypeError, ValueError):
                    continue
                if child is not None and hasattr(child, "_keys"):
                    following.append(child)
        level = following
    return None


class CoverProbe:
    """Counts the cycles in which each named vector of a checker scope is not zero, and its peak value."""

    def __init__(self, clk, scopes, names):
        self.clk = clk
        self.scopes = scopes
        self.names = names
        self.cycles = Counter()
        self.first = {}
        self.peak = Counter()
        self.task = None

    def start(self, edge_now):
        self.task = cocotb.start_soon(self._run(edge_now))

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self, edge_now):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            for label, scope in self.scopes.items():
                for name in self.names:
                    value = int(getattr(scope, name).value)
                    if value:
                        self.cycles[(label, name)] += 1
                        self.first.setdefault((label, name), edge_now())
                        self.peak[(label, name)] = max(self.peak[(label, name)], value)


def socket_probe(bench, socket, names, what):
    """Start a CoverProbe of names in the first checker scope below the bridge of socket.

    A missing scope fails the case at once, because what it should count cannot be shown.
    """
    scope = find_scope(getattr(bench.dut, f"u_socket{socket}"), names)
    if scope is None:
        bench.fail(f"no checker with {names} below socket {socket}, so {what} cannot be shown")
        bench.check("checker probe")
    probe = CoverProbe(bench.clk, {socket: scope}, names)
    probe.start(bench.edge_now)
    return probe
